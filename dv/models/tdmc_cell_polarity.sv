// ============================================================================
// tdmc_cell_polarity.sv : true-cell or anti-cell answer per DRAM bit
// ============================================================================

// A test extends this class and overrides anti_cell, or anti_mask where whole
// words are cheaper to answer. A true cell holds charge for a stored 1, an
// anti cell for a stored 0.
class tdmc_cell_polarity;

  function new();
  endfunction

  virtual function bit anti_cell(int rank, int bg, int ba, int row, int col, int bit_index);
    return 1'b0;
  endfunction

  virtual function logic [71:0] anti_mask(int rank, int bg, int ba, int row, int col);
    logic [71:0] mask = '0;
    for (int i = 0; i < 72; i++) mask[i] = anti_cell(rank, bg, ba, row, col, i);
    return mask;
  endfunction

endclass
