// ============================================================================
// tdmc_phy_hs.sv : PHY master, PHY update, controller update, MR write
// ============================================================================
module tdmc_phy_hs
  import tdmc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 enable,
    input logic                 quiesce,
    input logic [MAX_RANKS-1:0] rank_cfg,
    input logic                 phymstr_en,
    input logic                 ctrlupd_en,
    input logic [          7:0] ctrlupd_min,
    input logic [         11:0] ctrlupd_max,
    input logic [         15:0] phymstr_resp,

    // Refresh state that bounds a controller update
    input logic upd_defer,
    input logic upd_stop,

    // Run-time MR write
    input  logic                  mr_go,
    input  logic [ MAX_RANKS-1:0] mr_rank_mask,
    input  logic [           2:0] mr_num,
    input  logic [MR_VALUE_W-1:0] mr_value,
    output logic                  mr_busy,

    input  logic                     zq_done,
    input  logic     [MAX_RANKS-1:0] closed,
    input  logic                     bus_idle,
    input  logic                     gnt,
    output logic                     req,
    output mnt_cmd_t                 req_cmd,
    output logic     [MAX_RANKS-1:0] block,
    output logic     [MAX_RANKS-1:0] close,
    output logic                     hold,

    // PHY mastership toward the refresh unit
    output logic                 mstr_active,
    output logic                 mstr_prep,
    output logic [MAX_RANKS-1:0] mstr_sr,
    output logic [          1:0] mstr_type,
    input  logic                 mstr_ready,
    output logic                 busy,
    output logic                 mstr_late,

    input  logic                 dfi_phymstr_req,
    input  logic [MAX_RANKS-1:0] dfi_phymstr_cs_state,
    input  logic                 dfi_phymstr_state_sel,
    input  logic [          1:0] dfi_phymstr_type,
    output logic                 dfi_phymstr_ack,
    input  logic                 dfi_phyupd_req,
    output logic                 dfi_phyupd_ack,
    output logic                 ctrlupd_req,
    input  logic                 dfi_ctrlupd_ack,
    output logic                 phymstr_active
);

  // ==========================================================================
  // States
  // ==========================================================================
  localparam int unsigned CTRL_W = 12;
  localparam int unsigned RESP_W = 16;

  // Cycles from the start of a hold until no command picked before it can
  // still reach the DFI: the pick register and the DFI output register
  localparam int unsigned DRAIN = 2;
  localparam int unsigned DRAIN_W = 2;

  // The controller update request waits one cycle more, so that the DFI is
  // quiet for two cycles before dfi_ctrlupd_req rises
  localparam int unsigned CTRL_DRAIN = DRAIN + 1;

  typedef enum logic [3:0] {
    H_IDLE,
    H_UPD_WAIT,
    H_UPD_ACK,
    H_MSTR_PREP,
    H_MSTR_WAIT,
    H_MSTR_ACK,
    H_CTRL_WAIT,
    H_CTRL_HOLD,
    H_CTRL_REQ,
    H_CTRL_END,
    H_MRW_CLOSE,
    H_MRW_ISSUE
  } state_e;

  state_e                  state_q;
  state_e                  state_d;
  logic   [    CTRL_W-1:0] ctrl_count_q;
  logic                    ctrl_pending_q;
  logic                    mr_pending_q;
  logic   [ MAX_RANKS-1:0] mr_ranks_q;
  logic   [           2:0] mr_num_q;
  logic   [MR_VALUE_W-1:0] mr_value_q;
  logic                    all_closed;
  logic                    mr_closed;
  logic                    ctrl_timeout;
  logic                    ctrl_min_met;
  logic   [    CTRL_W-1:0] ctrl_min;
  logic   [    CTRL_W-1:0] ctrl_max;
  logic   [ MAX_RANKS-1:0] mstr_cs_q;
  logic                    mstr_sel_q;
  logic   [           1:0] mstr_type_q;
  logic   [   DRAIN_W-1:0] drain_q;
  logic                    drained;
  logic                    ctrl_drained;
  logic                    ctrl_busy;
  logic                    upd_want;
  logic                    upd_seen_q;
  logic                    mstr_want;
  logic                    mstr_taken_q;
  logic                    mstr_waiting;
  logic                    mr_issue_q;
  logic                    ctrl_requesting;
  logic   [    RESP_W-1:0] resp_count_q;

  assign all_closed = &(closed | ~rank_cfg);
  assign mr_closed  = &(closed | ~mr_ranks_q);

  // The request is held for at least MIN cycles and given up after MAX
  always_comb begin
    ctrl_min = (ctrlupd_min == '0) ? CTRL_W'(1) : CTRL_W'(ctrlupd_min);
    ctrl_max = (ctrlupd_max < ctrl_min) ? ctrl_min : ctrlupd_max;
  end

  assign ctrl_min_met = (ctrl_count_q + CTRL_W'(1) >= ctrl_min);
  assign ctrl_timeout = (ctrl_count_q + CTRL_W'(1) >= ctrl_max);
  assign drained = (drain_q >= DRAIN_W'(DRAIN));
  assign ctrl_drained = (drain_q >= DRAIN_W'(CTRL_DRAIN));

  // A PHY update request is served from any state. One that arrives during
  // a controller update joins it, so a held initialization start waits for
  // both. Once seen, the request holds every command until it drops.
  assign ctrl_busy = (state_q == H_CTRL_WAIT) || (state_q == H_CTRL_HOLD) ||
                     (state_q == H_CTRL_REQ) || (state_q == H_CTRL_END);
  assign upd_want = dfi_phyupd_req && (upd_seen_q || ctrl_busy || !quiesce);

  // A mastership taken once is resumed after a PHY update that cut its
  // preparation short
  assign mstr_want = dfi_phymstr_req && ((phymstr_en && !quiesce) || mstr_taken_q);

  // ==========================================================================
  // Handshake sequencing
  // ==========================================================================
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      H_IDLE: begin
        // A held initialization start lets no new handshake begin
        if (upd_want) begin
          state_d = H_UPD_WAIT;
        end else if (mstr_want) begin
          state_d = H_MSTR_PREP;
        end else if (mr_issue_q) begin
          state_d = H_MRW_ISSUE;
        end else if (mr_pending_q) begin
          state_d = H_MRW_CLOSE;
        end else if (ctrl_pending_q && ctrlupd_en && !quiesce) begin
          state_d = H_CTRL_WAIT;
        end
      end
      H_UPD_WAIT: begin
        if (!dfi_phyupd_req) begin
          state_d = H_IDLE;
        end else if (bus_idle && drained) begin
          state_d = H_UPD_ACK;
        end
      end
      H_UPD_ACK: begin
        if (!dfi_phyupd_req) begin
          state_d = H_IDLE;
        end
      end
      // A PHY update ends the preparation, which starts again after it. An
      // MR write already requested is issued before the mastership.
      H_MSTR_PREP: begin
        if (upd_want) begin
          state_d = H_UPD_WAIT;
        end else if (!dfi_phymstr_req) begin
          state_d = H_IDLE;
        end else if (mstr_ready && !mr_issue_q) begin
          state_d = H_MSTR_WAIT;
        end
      end
      H_MSTR_WAIT: begin
        if (upd_want) begin
          state_d = H_UPD_WAIT;
        end else if (!dfi_phymstr_req) begin
          state_d = H_IDLE;
        end else if (all_closed && bus_idle) begin
          state_d = H_MSTR_ACK;
        end
      end
      H_MSTR_ACK: begin
        if (!dfi_phymstr_req) begin
          state_d = upd_want ? H_UPD_WAIT : H_IDLE;
        end
      end
      H_CTRL_WAIT: begin
        // An open forced-refresh window is served before the update starts.
        // A PHY update request already holds its REF, so the update starts
        // without waiting for the window.
        if (!ctrlupd_en) begin
          state_d = upd_want ? H_UPD_WAIT : H_IDLE;
        end else if (bus_idle && (!upd_defer || upd_seen_q)) begin
          state_d = H_CTRL_HOLD;
        end
      end
      H_CTRL_HOLD: begin
        if (ctrl_drained) begin
          state_d = H_CTRL_REQ;
        end
      end
      H_CTRL_REQ: begin
        if ((ctrl_min_met && (!dfi_ctrlupd_ack || upd_stop)) || ctrl_timeout) begin
          state_d = H_CTRL_END;
        end
      end
      H_CTRL_END: begin
        if (!dfi_ctrlupd_ack) begin
          state_d = upd_want ? H_UPD_WAIT : H_IDLE;
        end
      end

      // An MR write not yet requested waits for a PHY update or mastership.
      // One already requested stays on the interface, held through a PHY
      // update, because a request is never withdrawn before its grant.
      H_MRW_CLOSE: begin
        if (upd_want) begin
          state_d = H_UPD_WAIT;
        end else if (mstr_want) begin
          state_d = H_MSTR_PREP;
        end else if (mr_closed) begin
          state_d = H_MRW_ISSUE;
        end
      end
      H_MRW_ISSUE: begin
        if (upd_want) begin
          state_d = H_UPD_WAIT;
        end else if (gnt || !mr_issue_q) begin
          state_d = H_IDLE;
        end
      end
      default: state_d = H_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state_q        <= H_IDLE;
      ctrl_count_q   <= '0;
      ctrl_pending_q <= 1'b0;
      drain_q        <= '0;
      upd_seen_q     <= 1'b0;
      mstr_taken_q   <= 1'b0;
      mr_issue_q     <= 1'b0;
    end else begin
      state_q      <= state_d;
      upd_seen_q   <= upd_want;
      mstr_taken_q <= dfi_phymstr_req && (mstr_taken_q || (state_d == H_MSTR_PREP));
      if (mr_issue_q) begin
        mr_issue_q <= !gnt;
      end else begin
        mr_issue_q <= (state_q == H_MRW_CLOSE) && (state_d == H_MRW_ISSUE);
      end
      if (ctrl_requesting) begin
        ctrl_count_q <= ctrl_count_q + CTRL_W'(1);
      end else begin
        ctrl_count_q <= '0;
      end
      if (!hold) begin
        drain_q <= '0;
      end else if (!ctrl_drained) begin
        drain_q <= drain_q + DRAIN_W'(1);
      end
      if (zq_done && ctrlupd_en) begin
        ctrl_pending_q <= 1'b1;
      end else if (((state_q == H_IDLE) && (state_d == H_CTRL_WAIT)) || !ctrlupd_en) begin
        ctrl_pending_q <= 1'b0;
      end
    end
  end

  // Rank state and type asked for, taken with the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mstr_cs_q   <= '0;
      mstr_sel_q  <= 1'b0;
      mstr_type_q <= '0;
    end else if ((state_q != H_MSTR_PREP) && (state_d == H_MSTR_PREP)) begin
      mstr_cs_q   <= dfi_phymstr_cs_state;
      mstr_sel_q  <= dfi_phymstr_state_sel;
      mstr_type_q <= dfi_phymstr_type;
    end
  end

  // ==========================================================================
  // PHY master response time
  // ==========================================================================
  // Counts from the request to the acknowledge, across a PHY update that
  // interrupts the preparation. A preparation that runs past PHYMSTR_RESP is
  // flagged once and still completes.
  assign mstr_waiting = (state_q == H_MSTR_PREP) || (state_q == H_MSTR_WAIT) ||
                        (mstr_taken_q && (state_q != H_MSTR_ACK));

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      resp_count_q <= '0;
    end else if (mstr_waiting) begin
      if (resp_count_q != '1) begin
        resp_count_q <= resp_count_q + RESP_W'(1);
      end
    end else begin
      resp_count_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mstr_late <= 1'b0;
    end else if ((state_q != H_MSTR_PREP) && (state_d == H_MSTR_PREP) && !mstr_taken_q) begin
      mstr_late <= 1'b0;
    end else if (mstr_waiting && (resp_count_q + RESP_W'(1) == phymstr_resp)) begin
      mstr_late <= 1'b1;
    end
  end

  // ==========================================================================
  // MR write command register
  // ==========================================================================
  // A request taken while the controller is not initialized waits for
  // initialization to finish.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mr_pending_q <= 1'b0;
      mr_ranks_q   <= '0;
      mr_num_q     <= '0;
      mr_value_q   <= '0;
    end else if (mr_go && !mr_pending_q) begin
      mr_pending_q <= ((mr_rank_mask & rank_cfg) != '0);
      mr_ranks_q   <= mr_rank_mask & rank_cfg;
      mr_num_q     <= mr_num;
      mr_value_q   <= mr_value;
    end else if (enable && mr_issue_q && gnt) begin
      mr_pending_q <= 1'b0;
    end
  end

  assign mr_busy = mr_pending_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    req_cmd = '0;
    if (mr_issue_q) begin
      req_cmd.op        = MNT_MRS;
      req_cmd.rank_mask = mr_ranks_q;
      req_cmd.mr        = mr_num_q;
      req_cmd.value     = mr_value_q;
    end
    req           = mr_issue_q && !gnt;
    req_cmd.valid = req;
  end

  always_comb begin
    block = '0;
    close = '0;
    unique case (state_q)
      H_UPD_WAIT, H_UPD_ACK, H_MSTR_PREP, H_CTRL_HOLD, H_CTRL_REQ, H_CTRL_END: begin
        block = rank_cfg;
      end
      // Traffic runs on while an open refresh window defers the update, so
      // that the forced REF is not held to its last moment by a full queue
      H_CTRL_WAIT: begin
        block = upd_defer ? '0 : rank_cfg;
      end
      H_MSTR_WAIT, H_MSTR_ACK: begin
        block = rank_cfg;
        close = rank_cfg;
      end
      H_MRW_CLOSE, H_MRW_ISSUE: begin
        block = mr_ranks_q;
        close = mr_ranks_q;
      end
      default: ;
    endcase
    if (mr_issue_q) begin
      block = block | mr_ranks_q;
      close = close | mr_ranks_q;
    end
    if (upd_seen_q) begin
      block = rank_cfg;
    end
  end

  // Every command is held from the hold state until the acknowledge falls,
  // and from the cycle after a PHY update request is seen until it drops
  assign hold = (state_q == H_UPD_WAIT) || (state_q == H_UPD_ACK) || (state_q == H_CTRL_HOLD) ||
                (state_q == H_CTRL_REQ) || (state_q == H_CTRL_END) || upd_seen_q;

  assign dfi_phyupd_ack = (state_q == H_UPD_ACK);
  assign dfi_phymstr_ack = (state_q == H_MSTR_ACK);
  // The DFI unit registers the request with the commands
  assign ctrl_requesting = (state_q == H_CTRL_REQ);
  assign ctrlupd_req = enable && (state_d == H_CTRL_REQ);
  assign phymstr_active = (state_q == H_MSTR_ACK);

  assign mstr_prep = (state_q == H_MSTR_PREP);
  assign mstr_active = (state_q == H_MSTR_PREP) || (state_q == H_MSTR_WAIT) ||
                       (state_q == H_MSTR_ACK);
  assign mstr_sr = (mstr_active && mstr_sel_q) ? (mstr_cs_q & rank_cfg) : '0;
  assign mstr_type = mstr_type_q;

  // Handshakes that an initialization start must not cut short
  assign busy = ((state_q != H_IDLE) && (state_q != H_MRW_CLOSE) && (state_q != H_MRW_ISSUE)) ||
                upd_seen_q || mstr_taken_q;

endmodule
