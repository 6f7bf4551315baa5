// ============================================================================
// tdmc_ddr4_records.sv : records shared by the PHY and rank models
// ============================================================================

typedef enum int {
  DRAM_ACT,
  DRAM_PRE,
  DRAM_PREA,
  DRAM_RD,
  DRAM_RDA,
  DRAM_WR,
  DRAM_WRA,
  DRAM_REF,
  DRAM_MRS,
  DRAM_ZQCS,
  DRAM_ZQCL,
  DRAM_SRE,
  DRAM_SRX,
  DRAM_PDE,
  DRAM_PDX,
  DRAM_RFU
} tdmc_dram_cmd_e;

localparam int TDMC_DRAM_CMD_KINDS = 16;

// ============================================================================
// One decoded command
// ============================================================================
class tdmc_dram_cmd;
  int         nck;
  int             rank;
  tdmc_dram_cmd_e kind;
  int             bg;
  int             ba;
  int             row;
  int             col;
  int             mr;
  int             value;

  function new();
  endfunction

  function string sprint();
    case (kind)
      DRAM_ACT: return $sformatf("nCK %0d rank %0d ACT bank %0d.%0d row 0x%0h", nck, rank, bg, ba, row);
      DRAM_PRE: return $sformatf("nCK %0d rank %0d PRE bank %0d.%0d", nck, rank, bg, ba);
      DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA:
        return $sformatf("nCK %0d rank %0d %s bank %0d.%0d row 0x%0h col 0x%0h", nck, rank,
                         kind.name(), bg, ba, row, col);
      DRAM_MRS: return $sformatf("nCK %0d rank %0d MRS MR%0d 0x%04h", nck, rank, mr, value);
      default:  return $sformatf("nCK %0d rank %0d %s", nck, rank, kind.name());
    endcase
  endfunction
endclass

// ============================================================================
// One BL8 burst at the DRAM pins
// ============================================================================
class tdmc_dram_burst;
  bit          write;
  int      nck;
  int          rank;
  int          bg;
  int          ba;
  int          row;
  int          col;
  bit          dbi_enable;
  bit          has_data;
  logic [71:0] beat[8];
  logic [8:0]  dbi_n[8];

  function new();
    for (int i = 0; i < 8; i++) begin
      beat[i]  = '0;
      dbi_n[i] = '1;
    end
  endfunction
endclass

// ============================================================================
// One bit flip applied to the array
// ============================================================================
class tdmc_dram_flip;
  int nck;
  int     rank;
  int     bg;
  int     ba;
  int     row;
  int     col;
  int     bit_index;
  bit     from_value;
  string  cause;

  function new();
  endfunction
endclass

// ============================================================================
// Cell that loses its charge past its retention time
// ============================================================================
class tdmc_weak_cell;
  int     rank;
  int     bg;
  int     ba;
  int     row;
  int     col;
  int     bit_index;
  int retention;
  int last_restore;
  int     losses;

  function new();
  endfunction
endclass

// ============================================================================
// One reported timing or legality violation
// ============================================================================
class tdmc_dram_violation;
  int nck;
  int     rank;
  int     bank;
  string  name;
  string  detail;

  function new();
  endfunction
endclass

// ============================================================================
// Observer of DRAM activity
// ============================================================================
// Extend and register with the rank model to see every command and burst, for
// example to account flips against regions or to time refreshes.
class tdmc_dram_observer;

  function new();
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
  endfunction

  virtual function void write_burst(tdmc_dram_burst burst);
  endfunction

  virtual function void read_burst(tdmc_dram_burst burst);
  endfunction

  virtual function void flip(tdmc_dram_flip event_record);
  endfunction

endclass
