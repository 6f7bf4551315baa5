// ============================================================================
// tdmc_map_decode.sv : line address to DRAM coordinates
// ============================================================================
module tdmc_map_decode
  import tdmc_pkg::*;
(
    input  logic       [LINE_ADDR_W-1:0] line_addr,
    // The width fields of geom serve the capacity check, not the map
    /* verilator lint_off UNUSEDSIGNAL */
    input  geom_cfg_t                    geom,
    /* verilator lint_on UNUSEDSIGNAL */
    output dram_addr_t                   dram
);

  function automatic logic pick(logic [LINE_ADDR_W-1:0] addr, logic [MAP_SEL_W-1:0] sel);
    return map_pick(addr, map_select(sel));
  endfunction

  logic [BG_W-1:0] bg_plain;
  logic [BA_W-1:0] ba_plain;

  always_comb begin
    dram.rank = map_rank(line_addr, map_select(geom.map_rank));
    for (int unsigned k = 0; k < BG_W; k++) begin
      bg_plain[k] = pick(line_addr, geom.map_bg[k]);
    end
    for (int unsigned k = 0; k < BA_W; k++) begin
      ba_plain[k] = pick(line_addr, geom.map_ba[k]);
    end
    for (int unsigned k = 0; k < ROW_W; k++) begin
      dram.row[k] = pick(line_addr, geom.map_row[k]);
    end
    for (int unsigned k = 0; k < LCOL_W; k++) begin
      dram.col[k] = pick(line_addr, geom.map_col[k]);
    end

    // Bank hash
    dram.bg = bg_plain;
    dram.ba = ba_plain;
    if (geom.bank_hash) begin
      dram.bg = bg_plain ^ dram.row[BG_W-1:0];
      dram.ba = ba_plain ^ dram.row[BG_W+BA_W-1:BG_W];
    end
  end

endmodule
