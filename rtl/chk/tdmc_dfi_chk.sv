// ============================================================================
// tdmc_dfi_chk.sv : DFI command phase assertions
// ============================================================================
module tdmc_dfi_chk
  import tdmc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic [DFI_PHASES*DFI_ADDR_W-1:0] dfi_address,
    input logic [           DFI_PHASES-1:0] dfi_act_n,
    input logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cs_n,
    input logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cke,
    input logic [           DFI_PHASES-1:0] dfi_reset_n
);
  localparam int unsigned ADDR_WE_N = 14;

  logic [DFI_PHASES-1:0][MAX_RANKS-1:0] cs;
  logic [DFI_PHASES-1:0][MAX_RANKS-1:0] cke;
  logic [DFI_PHASES-1:0][          2:0] rcw;

  always_comb begin
    for (int p = 0; p < DFI_PHASES; p++) begin
      cs[p]  = ~dfi_cs_n[p*MAX_RANKS+:MAX_RANKS];
      cke[p] = dfi_cke[p*MAX_RANKS+:MAX_RANKS];
      rcw[p] = dfi_address[p*DFI_ADDR_W+ADDR_WE_N+:3];
    end
  end

  // ==========================================================================
  // Command slots
  // ==========================================================================
  for (genvar p = 0; p < DFI_PHASES; p++) begin : g_phase
    if (p != PHASE_MNT) begin : g_single
      a_one_rank :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cs[p]))
      else $error("more than one rank selected in phase %0d", p);
    end

    a_cs_with_command :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cs[p] != '0) |-> !dfi_act_n[p] || (rcw[p] != 3'b111))
    else $error("chip select without a command in phase %0d", p);

    if (p == PHASE_ACT) begin : g_act
      a_act_selects :
      assert property (@(posedge clk) disable iff (!rst_n) !dfi_act_n[p] |-> (cs[p] != '0))
      else $error("ACT_n low without a chip select");
    end else begin : g_no_act
      a_act_slot :
      assert property (@(posedge clk) disable iff (!rst_n) dfi_act_n[p])
      else $error("ACT_n low outside the ACT slot in phase %0d", p);
    end

    if (p == PHASE_MNT) begin : g_sre
      a_cke_low_sre :
      assert property (@(posedge clk) disable iff (!rst_n)
        ((cs[p] & ~cke[p]) != '0) |-> (rcw[p] == 3'b001))
      else $error("command other than SRE to a rank with CKE low");
    end else begin : g_cke_on
      a_cke_low_idle :
      assert property (@(posedge clk) disable iff (!rst_n) (cs[p] & ~cke[p]) == '0)
      else $error("command to a rank with CKE low in phase %0d", p);
    end
  end

  a_pre_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cs[PHASE_PRE] != '0) |-> (rcw[PHASE_PRE] == 3'b010))
  else $error("non-precharge command in the PRE slot");

  a_cas_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cs[PHASE_CAS] != '0) |-> (rcw[PHASE_CAS][2:1] == 2'b10))
  else $error("non-CAS command in the CAS slot");

  a_mnt_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cs[PHASE_MNT] != '0) |-> rcw[PHASE_MNT] inside {3'b001, 3'b000, 3'b110})
  else $error("unexpected command in the maintenance slot");

  // ==========================================================================
  // CKE and reset
  // ==========================================================================
  a_cke_steady :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_reset_n[0] && $past(
      rst_n
  ) |-> (cke[0] == $past(
      cke[PHASE_MNT]
  )) && (cke[1] == cke[0]) && (cke[2] == cke[0]))
  else $error("CKE changed outside the maintenance slot");

  a_reset_cke_low :
  assert property (@(posedge clk) disable iff (!rst_n) !dfi_reset_n[0] |-> (dfi_cke == '0))
  else $error("CKE high during DRAM reset");

  a_reset_phases :
  assert property (@(posedge clk) disable iff (!rst_n) (dfi_reset_n == '0) || (dfi_reset_n == '1))
  else $error("DRAM reset differs between phases");

endmodule
