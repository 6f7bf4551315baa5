// ============================================================================
// tdmc_port_bresp.sv : write line completion and per-ID B return
// ============================================================================
module tdmc_port_bresp
  import tdmc_pkg::*;
#(
    parameter  int unsigned TXN_W       = 4,
    parameter  int unsigned LINES       = PORT_LINES,
    parameter  int unsigned DROP_WINDOW = 8,
    localparam int unsigned LINE_IDX_W  = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    // Transactions
    input  logic                aw_accept,
    input  logic [   TXN_W-1:0] aw_txn,
    input  logic [AXI_ID_W-1:0] aw_id,
    input  logic                aw_illegal,
    input  logic                aw_excl,
    input  logic                w_done,
    input  logic [   TXN_W-1:0] w_done_txn,
    output logic                txn_done,
    output logic [   TXN_W-1:0] txn_done_idx,

    // Buffer lines
    output logic                  line_free_any,
    output logic [LINE_IDX_W-1:0] line_free_idx,
    input  logic                  line_open,
    input  logic [LINE_IDX_W-1:0] line_open_idx,
    input  logic                  line_close,
    input  logic [LINE_IDX_W-1:0] line_close_idx,
    input  logic [     TXN_W-1:0] line_close_txn,
    input  logic                  line_close_req,
    input  logic                  line_close_full,

    // Line events
    input logic                       req_fire,
    input logic      [LINE_IDX_W-1:0] req_fire_line,
    input logic                       req_fire_excl,
    input logic                       req_fire_fail,
    input logic                       drop_valid,
    input logic      [LINE_IDX_W-1:0] drop_line,
    input axi_resp_e                  drop_code,
    input logic                       merge_en,
    input logic      [LINE_IDX_W-1:0] merge_line,
    input logic                       cancel_en,
    input logic      [LINE_IDX_W-1:0] cancel_line,
    input logic                       release_en,
    input logic      [LINE_IDX_W-1:0] release_line,

    // B channel
    output logic [AXI_ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready
);

  localparam int unsigned TXNS = 1 << TXN_W;

  function automatic logic [TXN_W-1:0] first_txn(logic [TXNS-1:0] mask);
    first_txn = '0;
    for (int i = TXNS - 1; i >= 0; i--) begin
      if (mask[i]) first_txn = TXN_W'(i);
    end
  endfunction

  function automatic logic [LINE_IDX_W-1:0] first_line(logic [LINES-1:0] mask);
    first_line = '0;
    for (int i = LINES - 1; i >= 0; i--) begin
      if (mask[i]) first_line = LINE_IDX_W'(i);
    end
  endfunction

  // ==========================================================================
  // Line state
  // ==========================================================================
  logic [LINES-1:0]            line_alloc;
  logic [LINES-1:0][TXN_W-1:0] line_txn;
  logic [LINES-1:0]            line_full;
  logic [LINES-1:0]            line_window;
  logic [LINES-1:0]            line_dropped;
  logic [LINES-1:0][      1:0] line_code;
  logic [LINES-1:0]            line_done;
  logic [LINES-1:0]            line_consumed;

  assign line_free_any = line_alloc != '1;
  assign line_free_idx = first_line(~line_alloc);

  // ==========================================================================
  // Drop window
  // ==========================================================================
  // A granted line can still be answered by admission for a few cycles, so a
  // full line completes only when it leaves this window.
  logic [DROP_WINDOW-1:0]                 win_valid;
  logic [DROP_WINDOW-1:0][LINE_IDX_W-1:0] win_line;
  logic                                   exit_valid;
  logic [ LINE_IDX_W-1:0]                 exit_line;
  logic                                   exit_dropped;
  logic [            1:0]                 exit_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid <= '0;
    end else begin
      win_valid <= {win_valid[DROP_WINDOW-2:0], req_fire};
    end
  end

  always_ff @(posedge clk) begin
    win_line <= {win_line[DROP_WINDOW-2:0], req_fire_line};
  end

  assign exit_valid = win_valid[DROP_WINDOW-1];
  assign exit_line  = win_line[DROP_WINDOW-1];

  always_comb begin
    exit_dropped = line_dropped[exit_line];
    exit_code    = line_code[exit_line];
    if (drop_valid && (drop_line == exit_line)) begin
      exit_dropped = 1'b1;
      exit_code    = drop_code;
    end
  end

  // ==========================================================================
  // Line completions
  // ==========================================================================
  logic             done_exit;
  logic             done_merge;
  logic             done_cancel;
  logic [      1:0] done_exit_code;
  logic [TXN_W-1:0] done_exit_txn;
  logic [TXN_W-1:0] done_merge_txn;
  logic [TXN_W-1:0] done_cancel_txn;

  always_comb begin
    done_exit       = exit_valid && (exit_dropped || line_full[exit_line]);
    done_exit_code  = exit_dropped ? exit_code : RESP_OKAY;
    done_exit_txn   = line_txn[exit_line];
    done_merge      = merge_en && !line_done[merge_line];
    done_merge_txn  = line_txn[merge_line];
    done_cancel     = cancel_en && !line_done[cancel_line];
    done_cancel_txn = line_txn[cancel_line];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_alloc    <= '0;
      line_window   <= '0;
      line_dropped  <= '0;
      line_done     <= '0;
      line_consumed <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) begin
        if (line_open && (line_open_idx == LINE_IDX_W'(i))) begin
          line_alloc[i]    <= 1'b1;
          line_window[i]   <= 1'b0;
          line_dropped[i]  <= 1'b0;
          line_done[i]     <= 1'b0;
          line_consumed[i] <= 1'b0;
        end

        if (line_close && (line_close_idx == LINE_IDX_W'(i))) begin
          line_txn[i]  <= line_close_txn;
          line_full[i] <= line_close_full;
          if (!line_close_req) line_alloc[i] <= 1'b0;
        end

        if (req_fire && (req_fire_line == LINE_IDX_W'(i))) begin
          line_window[i] <= 1'b1;
          if (req_fire_fail) begin
            line_dropped[i]  <= 1'b1;
            line_code[i]     <= RESP_OKAY;
            line_consumed[i] <= 1'b1;
          end
        end

        if (drop_valid && (drop_line == LINE_IDX_W'(i))) begin
          line_dropped[i]  <= 1'b1;
          line_code[i]     <= drop_code;
          line_consumed[i] <= 1'b1;
        end

        if (merge_en && (merge_line == LINE_IDX_W'(i))) begin
          line_done[i] <= 1'b1;
        end

        if (cancel_en && (cancel_line == LINE_IDX_W'(i))) begin
          line_done[i]     <= 1'b1;
          line_consumed[i] <= 1'b1;
        end

        if (release_en && (release_line == LINE_IDX_W'(i))) begin
          line_consumed[i] <= 1'b1;
        end

        if (exit_valid && (exit_line == LINE_IDX_W'(i))) begin
          line_window[i] <= 1'b0;
          if (done_exit) line_done[i] <= 1'b1;
        end

        if (line_alloc[i] && !line_window[i] && line_done[i] && line_consumed[i]) begin
          line_alloc[i] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Transaction table
  // ==========================================================================
  logic [ TXNS-1:0]               txn_valid;
  logic [ TXNS-1:0]               txn_tail;
  logic [ TXNS-1:0]               txn_has_pred;
  logic [ TXNS-1:0]               txn_succ_valid;
  logic [ TXNS-1:0][   TXN_W-1:0] txn_succ;
  logic [ TXNS-1:0][AXI_ID_W-1:0] txn_id;
  logic [ TXNS-1:0][         8:0] txn_pending;
  logic [ TXNS-1:0]               txn_wdone;
  logic [ TXNS-1:0][         1:0] txn_resp;
  logic [ TXNS-1:0]               txn_excl;
  logic [ TXNS-1:0]               txn_checked;
  logic [ TXNS-1:0]               txn_fail;

  logic [ TXNS-1:0]               chain_match;
  logic                           b_load;
  logic [TXN_W-1:0]               b_txn;
  logic [ TXNS-1:0]               b_ready_mask;
  logic [ TXNS-1:0]               b_upper_mask;
  logic [TXN_W-1:0]               rr_ptr;
  logic [      1:0]               b_code;

  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      b_ready_mask[t] = txn_valid[t] && txn_wdone[t] && (txn_pending[t] == 9'd0)
                     && !txn_has_pred[t];
      b_upper_mask[t] = b_ready_mask[t] && (TXN_W'(t) >= rr_ptr);
    end
    b_txn  = (b_upper_mask != '0) ? first_txn(b_upper_mask) : first_txn(b_ready_mask);
    b_load = (b_ready_mask != '0) && (!bvalid || bready);

    if (txn_resp[b_txn] != RESP_OKAY) begin
      b_code = txn_resp[b_txn];
    end else if (txn_excl[b_txn] && txn_checked[b_txn] && !txn_fail[b_txn]) begin
      b_code = RESP_EXOKAY;
    end else begin
      b_code = RESP_OKAY;
    end
  end

  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      chain_match[t] = txn_valid[t] && txn_tail[t] && (txn_id[t] == aw_id)
                    && !(b_load && (b_txn == TXN_W'(t)));
    end
  end

  assign txn_done     = b_load;
  assign txn_done_idx = b_txn;

  // Response codes are OKAY, SLVERR or DECERR here, where OR gives the worst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      txn_valid      <= '0;
      txn_tail       <= '0;
      txn_has_pred   <= '0;
      txn_succ_valid <= '0;
      txn_wdone      <= '0;
      txn_pending    <= '0;
      txn_resp       <= '0;
      txn_excl       <= '0;
      txn_checked    <= '0;
      txn_fail       <= '0;
      rr_ptr         <= '0;
    end else begin
      for (int t = 0; t < TXNS; t++) begin
        logic [1:0] dec;
        logic [1:0] code;
        dec  = 2'd0;
        code = txn_resp[t];
        if (done_exit && (done_exit_txn == TXN_W'(t))) begin
          dec  = dec + 2'd1;
          code = code | done_exit_code;
        end
        if (done_merge && (done_merge_txn == TXN_W'(t))) begin
          dec = dec + 2'd1;
        end
        if (done_cancel && (done_cancel_txn == TXN_W'(t))) begin
          dec  = dec + 2'd1;
          code = code | RESP_SLVERR;
        end
        txn_pending[t] <= txn_pending[t]
                        + 9'(line_close && line_close_req && (line_close_txn == TXN_W'(t)))
                        - 9'(dec);
        txn_resp[t] <= code;

        if (req_fire && req_fire_excl && (line_txn[req_fire_line] == TXN_W'(t))) begin
          txn_checked[t] <= 1'b1;
          if (req_fire_fail) txn_fail[t] <= 1'b1;
        end

        if (chain_match[t] && aw_accept) begin
          txn_tail[t]       <= 1'b0;
          txn_succ_valid[t] <= 1'b1;
          txn_succ[t]       <= aw_txn;
        end
      end

      if (w_done) txn_wdone[w_done_txn] <= 1'b1;

      if (b_load) begin
        txn_valid[b_txn] <= 1'b0;
        txn_tail[b_txn]  <= 1'b0;
        if (txn_succ_valid[b_txn]) txn_has_pred[txn_succ[b_txn]] <= 1'b0;
        rr_ptr <= b_txn + 1'b1;
      end

      if (aw_accept) begin
        txn_valid[aw_txn]      <= 1'b1;
        txn_tail[aw_txn]       <= 1'b1;
        txn_has_pred[aw_txn]   <= chain_match != '0;
        txn_succ_valid[aw_txn] <= 1'b0;
        txn_id[aw_txn]         <= aw_id;
        txn_pending[aw_txn]    <= '0;
        txn_wdone[aw_txn]      <= 1'b0;
        txn_resp[aw_txn]       <= aw_illegal ? RESP_SLVERR : RESP_OKAY;
        txn_excl[aw_txn]       <= aw_excl;
        txn_checked[aw_txn]    <= 1'b0;
        txn_fail[aw_txn]       <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // B register
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bid    <= '0;
      bresp  <= '0;
    end else if (b_load) begin
      bvalid <= 1'b1;
      bid    <= txn_id[b_txn];
      bresp  <= b_code;
    end else if (bready) begin
      bvalid <= 1'b0;
    end
  end

endmodule
