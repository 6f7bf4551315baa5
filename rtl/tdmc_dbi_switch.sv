// ============================================================================
// tdmc_dbi_switch.sv : run-time write and read DBI switch
// ============================================================================
module tdmc_dbi_switch
  import tdmc_pkg::*;
#(
    parameter int unsigned SETTLE = 4
) (
    input logic clk,
    input logic rst_n,

    // Programmed enables and the MR sources
    input logic                           wr_dbi_prog,
    input logic                           rd_dbi_prog,
    input mr_entry_t [MR_TABLE_DEPTH-1:0] mr_table,
    input logic      [               5:0] base_cl,
    input logic      [     MAX_RANKS-1:0] rank_cfg,
    input logic                           init_done,
    input logic                           init_busy,

    // Drain and rank state
    input logic [MAX_RANKS-1:0] rank_pending,
    input logic                 bus_idle,
    input logic                 rd_idle,
    input logic [MAX_RANKS-1:0] rank_sref,
    input logic [MAX_RANKS-1:0] rank_pdown,
    input logic [MAX_RANKS-1:0] closed,
    input logic [MAX_RANKS-1:0] ref_forced,
    input logic                 phy_master,

    // Run-time MR path
    input  logic                  mr_busy,
    input  logic                  mr_fw_go,
    output logic                  mr_go,
    output logic [ MAX_RANKS-1:0] mr_rank_mask,
    output logic [           2:0] mr_num,
    output logic [MR_VALUE_W-1:0] mr_value,

    // Controller side
    output logic [MAX_RANKS-1:0] close,
    output logic                 admit_hold,
    output logic                 lp_suspend,
    output logic                 wr_dbi_active,
    output logic                 rd_dbi_active,
    output logic                 busy
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned STABLE = 4;
  localparam int unsigned DRAIN_SETTLE = 8;
  localparam logic [2:0] MR_CL = 3'd0;
  localparam logic [2:0] MR_DBI = 3'd5;

  // The MR wait of each entry belongs to the replay only
  logic unused_waits;
  always_comb begin
    unused_waits = 1'b0;
    for (int e = 0; e < MR_TABLE_DEPTH; e++) begin
      unused_waits = unused_waits ^ (^mr_table[e].wait_cycles);
    end
  end

  typedef enum logic [2:0] {
    S_IDLE,
    S_DRAIN,
    S_CLOSE,
    S_MR_LOOKUP,
    S_MR_GO,
    S_MR_WAIT,
    S_YIELD,
    S_SETTLE
  } state_e;

  // DDR4 MR0 CL code, 5'h1f where the CL has none
  function automatic logic [4:0] cl_code(logic [5:0] cl);
    unique case (cl)
      6'd9:    cl_code = 5'd0;
      6'd10:   cl_code = 5'd1;
      6'd11:   cl_code = 5'd2;
      6'd12:   cl_code = 5'd3;
      6'd13:   cl_code = 5'd4;
      6'd14:   cl_code = 5'd5;
      6'd15:   cl_code = 5'd6;
      6'd16:   cl_code = 5'd7;
      6'd18:   cl_code = 5'd8;
      6'd20:   cl_code = 5'd9;
      6'd22:   cl_code = 5'd10;
      6'd24:   cl_code = 5'd11;
      6'd23:   cl_code = 5'd12;
      6'd17:   cl_code = 5'd13;
      6'd19:   cl_code = 5'd14;
      6'd21:   cl_code = 5'd15;
      6'd25:   cl_code = 5'd16;
      6'd26:   cl_code = 5'd17;
      6'd27:   cl_code = 5'd18;
      6'd28:   cl_code = 5'd19;
      6'd29:   cl_code = 5'd20;
      6'd30:   cl_code = 5'd21;
      6'd31:   cl_code = 5'd22;
      6'd32:   cl_code = 5'd23;
      default: cl_code = 5'h1f;
    endcase
  endfunction

  state_e                  state_q;
  state_e                  state_d;
  logic   [   COUNT_W-1:0] count_q;
  logic                    count_clear;
  logic                    wr_target_q;
  logic                    rd_target_q;
  logic   [    RANK_W-1:0] rank_q;
  logic   [    RANK_W-1:0] rank_d;
  logic   [           2:0] mr_q;
  logic   [           2:0] mr_d;
  logic   [MR_VALUE_W-1:0] value_q;
  logic                    differ;
  logic                    start;
  logic                    drained;
  logic                    ranks_ready;
  logic   [ MAX_RANKS-1:0] rank_low_power;
  logic                    next_rank_valid;
  logic   [    RANK_W-1:0] next_rank;
  logic   [    RANK_W-1:0] first_rank;
  logic                    yield;
  logic                    resume_q;
  logic                    resume_d;
  logic                    mr_handed_q;
  logic                    mr_handed_d;

  assign differ = (wr_dbi_prog != wr_dbi_active) || (rd_dbi_prog != rd_dbi_active);
  assign start = init_done && differ;
  assign rank_low_power = rank_sref | rank_pdown;
  assign drained = (count_q >= COUNT_W'(DRAIN_SETTLE)) && ((rank_pending & rank_cfg) == '0) &&
                   bus_idle && rd_idle;
  assign ranks_ready = ((rank_cfg & (rank_low_power | ~closed)) == '0);

  // A forced refresh or a PHY mastership goes between the steps, never
  // behind them, because the preparation of a mastership issues refreshes
  assign yield = ((ref_forced & rank_cfg) != '0) || phy_master;

  always_comb begin
    first_rank      = '0;
    next_rank       = '0;
    next_rank_valid = 1'b0;
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (rank_cfg[r]) begin
        first_rank = RANK_W'(r);
        if (r > int'(rank_q)) begin
          next_rank       = RANK_W'(r);
          next_rank_valid = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always_comb begin
    state_d     = state_q;
    rank_d      = rank_q;
    mr_d        = mr_q;
    count_clear = 1'b0;
    resume_d    = resume_q;
    mr_handed_d = mr_handed_q;
    unique case (state_q)
      S_IDLE: begin
        if (start) begin
          state_d     = S_DRAIN;
          count_clear = 1'b1;
        end
      end
      S_DRAIN: begin
        if (drained) begin
          state_d     = S_CLOSE;
          count_clear = 1'b1;
        end
      end
      S_CLOSE: begin
        // A power command granted just before the close shows up in the rank
        // state two cycles later, so the ranks must stay ready a few cycles
        if (yield) begin
          state_d = S_YIELD;
        end else if (!ranks_ready) begin
          count_clear = 1'b1;
        end else if (count_q >= COUNT_W'(STABLE)) begin
          state_d = mr_handed_q ? S_MR_WAIT : S_MR_LOOKUP;
          mr_handed_d = 1'b0;
          if (!resume_q) begin
            rank_d = first_rank;
            mr_d   = MR_CL;
          end
        end
      end
      S_MR_LOOKUP: begin
        if (yield) begin
          state_d  = S_YIELD;
          resume_d = 1'b1;
        end else begin
          state_d = S_MR_GO;
        end
      end
      S_MR_GO: begin
        if (mr_go) begin
          state_d = S_MR_WAIT;
        end else if (yield) begin
          state_d  = S_YIELD;
          resume_d = 1'b1;
        end
      end
      S_YIELD: begin
        // The rank's own close precharges it for the REF
        if (!yield) begin
          state_d     = S_CLOSE;
          count_clear = 1'b1;
        end
      end
      // A write already in the MR path waits there for the mastership to end,
      // while the ranks are released for its preparation
      S_MR_WAIT: begin
        if (mr_busy && phy_master) begin
          state_d     = S_YIELD;
          resume_d    = 1'b1;
          mr_handed_d = 1'b1;
        end else if (!mr_busy) begin
          if (mr_q == MR_CL) begin
            state_d = S_MR_LOOKUP;
            mr_d    = MR_DBI;
          end else if (next_rank_valid) begin
            state_d = S_MR_LOOKUP;
            rank_d  = next_rank;
            mr_d    = MR_CL;
          end else begin
            state_d     = S_SETTLE;
            count_clear = 1'b1;
            resume_d    = 1'b0;
          end
        end
      end
      S_SETTLE: begin
        if (count_q >= COUNT_W'(SETTLE - 1)) begin
          state_d     = differ ? S_DRAIN : S_IDLE;
          count_clear = 1'b1;
        end
      end
      default: state_d = S_IDLE;
    endcase

    // A new initialization abandons the switch
    if (!init_done) begin
      state_d     = S_IDLE;
      resume_d    = 1'b0;
      mr_handed_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      rank_q      <= '0;
      mr_q        <= MR_CL;
      count_q     <= '0;
      resume_q    <= 1'b0;
      mr_handed_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      resume_q    <= resume_d;
      mr_handed_q <= mr_handed_d;
      rank_q      <= rank_d;
      mr_q        <= mr_d;
      if (count_clear) begin
        count_q <= '0;
      end else if (count_q != '1) begin
        count_q <= count_q + COUNT_W'(1);
      end
    end
  end

  // ==========================================================================
  // Target and active enables
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_target_q   <= 1'b0;
      rd_target_q   <= 1'b0;
      wr_dbi_active <= 1'b0;
      rd_dbi_active <= 1'b0;
    end else begin
      if ((state_q == S_IDLE || state_q == S_SETTLE) && state_d == S_DRAIN) begin
        wr_target_q <= wr_dbi_prog;
        rd_target_q <= rd_dbi_prog;
      end

      if (!init_done && !init_busy) begin
        wr_dbi_active <= wr_dbi_prog;
        rd_dbi_active <= rd_dbi_prog;
      end else if ((state_q == S_MR_WAIT) && (state_d == S_SETTLE)) begin
        wr_dbi_active <= wr_target_q;
        rd_dbi_active <= rd_target_q;
      end
    end
  end

  // ==========================================================================
  // MR values
  // ==========================================================================
  // The last matching table entry is the one the replay left in the device
  always_ff @(posedge clk) begin
    logic [MR_VALUE_W-1:0] value;
    logic [           4:0] code;

    value = '0;
    for (int e = 0; e < MR_TABLE_DEPTH; e++) begin
      if (mr_table[e].valid && (mr_table[e].mr == mr_q) && mr_table[e].rank_mask[rank_q]) begin
        value = mr_table[e].value;
      end
    end

    code = cl_code(base_cl);
    if (mr_q == MR_CL) begin
      if (code != 5'h1f) begin
        value[12]  = code[4];
        value[6:4] = code[3:1];
        value[2]   = code[0];
      end
      value[8] = 1'b0;
    end else begin
      value[11] = wr_target_q;
      value[12] = rd_target_q;
    end

    value_q <= value;
  end

  assign mr_go        = (state_q == S_MR_GO) && init_done && !mr_busy && !mr_fw_go && !yield;
  assign mr_rank_mask = MAX_RANKS'(1) << rank_q;
  assign mr_num       = mr_q;
  assign mr_value     = value_q;

  // ==========================================================================
  // Controller side
  // ==========================================================================
  // A rank in power-down or self-refresh is left open so that its exit
  // command is not held behind the close
  always_comb begin
    close = '0;
    if (((state_q == S_CLOSE) || (state_q == S_MR_LOOKUP) || (state_q == S_MR_GO) ||
         (state_q == S_MR_WAIT)) && !phy_master) begin
      close = rank_cfg & ~rank_low_power;
    end
  end

  assign admit_hold = start || (state_q != S_IDLE);
  assign lp_suspend = admit_hold;
  assign busy       = admit_hold;

endmodule
