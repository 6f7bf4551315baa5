// ============================================================================
// tdmc_init_seq.sv : DRAM reset, CKE, MR table and ZQCL sequence
// ============================================================================
module tdmc_init_seq
  import tdmc_pkg::*;
#(
    parameter int unsigned TIMEOUT_W = 20
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      start,
    input init_cfg_t                 init_cfg,
    input logic      [         10:0] t_xpr,
    input logic      [         10:0] t_zqinit,
    input logic      [MAX_RANKS-1:0] rank_cfg,

    input  logic     [MAX_RANKS-1:0] closed,
    input  logic                     bus_idle,
    input  logic                     gnt,
    output logic                     req,
    output mnt_cmd_t                 req_cmd,
    output logic     [MAX_RANKS-1:0] block,
    output logic     [MAX_RANKS-1:0] close,

    output logic dram_reset_n,
    output logic dfi_init_start,
    input  logic dfi_init_complete,

    output logic busy,
    output logic done,
    output logic done_pulse,
    output logic error
);

  // ==========================================================================
  // States and counters
  // ==========================================================================
  localparam int unsigned WAIT_W = 20;
  localparam int unsigned DRAIN_MAX = 1023;
  localparam int unsigned MR_IDX_W = $clog2(MR_TABLE_DEPTH);

  typedef enum logic [3:0] {
    S_IDLE,
    S_DRAIN,
    S_RESET,
    S_CKE_WAIT,
    S_CKE,
    S_XPR,
    S_MR_SCAN,
    S_MR_ISSUE,
    S_MR_WAIT,
    S_ZQ_ISSUE,
    S_ZQ_WAIT,
    S_DFI_INIT,
    S_DONE,
    S_ERROR
  } state_e;

  state_e                    state_q;
  state_e                    state_d;
  logic      [   WAIT_W-1:0] wait_q;
  logic                      wait_clear;
  logic      [ MR_IDX_W-1:0] mr_idx_q;
  logic      [ MR_IDX_W-1:0] mr_idx_d;
  logic      [   RANK_W-1:0] zq_rank_q;
  logic      [   RANK_W-1:0] zq_rank_d;
  logic      [TIMEOUT_W-1:0] timeout_q;
  mr_entry_t                 entry;
  logic      [MAX_RANKS-1:0] entry_ranks;
  logic      [   WAIT_W-1:0] xpr_cycles;
  logic      [   WAIT_W-1:0] zqinit_cycles;
  logic                      last_zq_rank;
  logic                      drained;

  assign entry         = init_cfg.mr_table[mr_idx_q];
  assign entry_ranks   = entry.rank_mask & rank_cfg;
  assign xpr_cycles    = (WAIT_W'(t_xpr) + WAIT_W'(3)) >> 2;
  assign zqinit_cycles = (WAIT_W'(t_zqinit) + WAIT_W'(3)) >> 2;
  assign drained       = (&(closed | ~rank_cfg) && bus_idle) || (wait_q >= WAIT_W'(DRAIN_MAX));

  always_comb begin
    last_zq_rank = 1'b1;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (r > int'(zq_rank_q) && rank_cfg[r]) begin
        last_zq_rank = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always_comb begin
    state_d    = state_q;
    mr_idx_d   = mr_idx_q;
    zq_rank_d  = zq_rank_q;
    wait_clear = 1'b0;
    unique case (state_q)
      S_IDLE, S_DONE, S_ERROR: ;
      S_DRAIN: begin
        if (drained) begin
          state_d    = S_RESET;
          wait_clear = 1'b1;
        end
      end
      S_RESET: begin
        if (wait_q >= init_cfg.reset_cycles) begin
          state_d    = S_CKE_WAIT;
          wait_clear = 1'b1;
        end
      end
      S_CKE_WAIT: begin
        if (wait_q >= init_cfg.cke_cycles) begin
          state_d = S_CKE;
        end
      end
      S_CKE: begin
        if (gnt) begin
          state_d    = S_XPR;
          wait_clear = 1'b1;
        end
      end
      S_XPR: begin
        if (wait_q >= xpr_cycles) begin
          state_d  = S_MR_SCAN;
          mr_idx_d = '0;
        end
      end
      S_MR_SCAN: begin
        if (entry.valid && (entry_ranks != '0)) begin
          state_d = S_MR_ISSUE;
        end else if (mr_idx_q == MR_IDX_W'(MR_TABLE_DEPTH - 1)) begin
          state_d   = S_ZQ_ISSUE;
          zq_rank_d = '0;
        end else begin
          mr_idx_d = mr_idx_q + MR_IDX_W'(1);
        end
      end
      S_MR_ISSUE: begin
        if (gnt) begin
          state_d    = S_MR_WAIT;
          wait_clear = 1'b1;
        end
      end
      S_MR_WAIT: begin
        if (wait_q >= WAIT_W'(entry.wait_cycles)) begin
          if (mr_idx_q == MR_IDX_W'(MR_TABLE_DEPTH - 1)) begin
            state_d   = S_ZQ_ISSUE;
            zq_rank_d = '0;
          end else begin
            state_d  = S_MR_SCAN;
            mr_idx_d = mr_idx_q + MR_IDX_W'(1);
          end
        end
      end
      S_ZQ_ISSUE: begin
        if (gnt) begin
          state_d    = S_ZQ_WAIT;
          wait_clear = 1'b1;
        end
      end
      S_ZQ_WAIT: begin
        if (wait_q >= zqinit_cycles) begin
          if (last_zq_rank) begin
            state_d    = S_DFI_INIT;
            wait_clear = 1'b1;
          end else begin
            state_d   = S_ZQ_ISSUE;
            zq_rank_d = zq_rank_q + RANK_W'(1);
          end
        end
      end
      S_DFI_INIT: begin
        if (dfi_init_complete && (timeout_q != '0)) begin
          state_d = S_DONE;
        end else if (timeout_q == '1) begin
          state_d = S_ERROR;
        end
      end
      default: state_d = S_IDLE;
    endcase

    // Every start runs the whole sequence again
    if (start) begin
      state_d    = S_DRAIN;
      wait_clear = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= S_IDLE;
      mr_idx_q  <= '0;
      zq_rank_q <= '0;
      wait_q    <= '0;
      timeout_q <= '0;
      done_pulse <= 1'b0;
    end else begin
      state_q   <= state_d;
      mr_idx_q  <= mr_idx_d;
      zq_rank_q <= zq_rank_d;
      if (wait_clear) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + WAIT_W'(1);
      end
      if (state_q == S_DFI_INIT) begin
        timeout_q <= timeout_q + TIMEOUT_W'(1);
      end else begin
        timeout_q <= '0;
      end
      done_pulse <= (state_q != S_DONE) && (state_d == S_DONE);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    req_cmd = '0;
    unique case (state_q)
      S_CKE: begin
        req_cmd.op        = MNT_CKE;
        req_cmd.rank_mask = rank_cfg;
      end
      S_MR_ISSUE: begin
        req_cmd.op        = MNT_MRS;
        req_cmd.rank_mask = entry_ranks;
        req_cmd.mr        = entry.mr;
        req_cmd.value     = entry.value;
      end
      S_ZQ_ISSUE: begin
        req_cmd.op        = MNT_ZQCL;
        req_cmd.rank_mask = MAX_RANKS'(1) << zq_rank_q;
      end
      default: ;
    endcase
    req = ((state_q == S_CKE) || (state_q == S_MR_ISSUE) || (state_q == S_ZQ_ISSUE)) && !gnt;
    req_cmd.valid = req;
  end

  assign busy = !((state_q == S_IDLE) || (state_q == S_DONE) || (state_q == S_ERROR));
  assign block = busy ? rank_cfg : '0;
  assign close          = ((state_q == S_DRAIN) || (state_q == S_MR_SCAN) ||
                           (state_q == S_MR_ISSUE) || (state_q == S_MR_WAIT) ||
                           (state_q == S_ZQ_ISSUE) || (state_q == S_ZQ_WAIT)) ? rank_cfg : '0;
  assign dram_reset_n = !((state_q == S_RESET) || (state_q == S_IDLE));
  assign dfi_init_start = (state_q == S_DFI_INIT);
  assign done = (state_q == S_DONE);
  assign error = (state_q == S_ERROR);

endmodule
