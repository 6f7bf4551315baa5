// ============================================================================
// tdmc_port_rob.sv : read buffer and per-ID ordered R return
// ============================================================================
module tdmc_port_rob
  import tdmc_pkg::*;
#(
    parameter  int unsigned TXN_W      = 4,
    parameter  int unsigned LINES      = PORT_LINES,
    localparam int unsigned LINE_IDX_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    // Transaction registration
    input  logic                 ar_accept,
    input  logic [    TXN_W-1:0] ar_txn,
    input  logic [ AXI_ID_W-1:0] ar_id,
    input  logic [         11:0] ar_addr,
    input  logic [AXI_LEN_W-1:0] ar_len,
    input  logic [          2:0] ar_size,
    input  logic [          1:0] ar_burst,
    input  logic                 ar_excl,
    input  logic                 ar_illegal,
    output logic                 txn_done,
    output logic [    TXN_W-1:0] txn_done_idx,

    // Slot allocation and release
    input  logic                  slot_alloc,
    input  logic [     TXN_W-1:0] slot_alloc_txn,
    input  logic [LINE_IDX_W-1:0] slot_alloc_idx,
    output logic                  slot_release,
    output logic [LINE_IDX_W-1:0] slot_release_idx,

    // Line results
    input logic                       fill_valid,
    input logic      [LINE_IDX_W-1:0] fill_slot,
    input logic                       fill_error,
    input logic      [    LINE_W-1:0] fill_data,
    input logic                       drop_valid,
    input logic      [LINE_IDX_W-1:0] drop_slot,
    input axi_resp_e                  drop_code,

    // R channel
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int unsigned TXNS = 1 << TXN_W;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned HALF_W = LINE_W / 2;

  function automatic logic [TXN_W-1:0] first_txn(logic [TXNS-1:0] mask);
    first_txn = '0;
    for (int i = TXNS - 1; i >= 0; i--) begin
      if (mask[i]) first_txn = TXN_W'(i);
    end
  endfunction

  // ==========================================================================
  // Transaction table
  // ==========================================================================
  logic [      TXNS-1:0]                 txn_valid;
  logic [      TXNS-1:0]                 txn_tail;
  logic [      TXNS-1:0]                 txn_has_pred;
  logic [      TXNS-1:0]                 txn_succ_valid;
  logic [      TXNS-1:0][     TXN_W-1:0] txn_succ;
  logic [      TXNS-1:0][  AXI_ID_W-1:0] txn_id;
  logic [      TXNS-1:0][          11:0] txn_addr;
  logic [      TXNS-1:0][           8:0] txn_left;
  logic [      TXNS-1:0][ AXI_LEN_W-1:0] txn_len;
  logic [      TXNS-1:0][           2:0] txn_size;
  logic [      TXNS-1:0][           1:0] txn_burst;
  logic [      TXNS-1:0]                 txn_excl;
  logic [      TXNS-1:0]                 txn_illegal;
  logic [      TXNS-1:0]                 txn_cur_valid;
  logic [      TXNS-1:0][LINE_IDX_W-1:0] txn_cur_slot;
  logic [      TXNS-1:0][LINE_IDX_W-1:0] txn_last_slot;

  // ==========================================================================
  // Slot state
  // ==========================================================================
  logic [     LINES-1:0]                 slot_ready;
  logic [     LINES-1:0][           1:0] slot_resp;
  logic [     LINES-1:0][LINE_IDX_W-1:0] slot_next;

  // ==========================================================================
  // Beat sequencer state
  // ==========================================================================
  logic                                  seq_active;
  logic [     TXN_W-1:0]                 seq_txn;
  logic [          11:0]                 seq_addr;
  logic [           8:0]                 seq_left;
  logic [ AXI_LEN_W-1:0]                 seq_len;
  logic [           2:0]                 seq_size;
  logic [           1:0]                 seq_burst;
  logic                                  seq_excl;
  logic                                  seq_illegal;
  logic [  AXI_ID_W-1:0]                 seq_id;
  logic [LINE_IDX_W-1:0]                 seq_slot;
  logic [           1:0]                 seq_slot_resp;

  logic [          11:0]                 seq_next_addr;
  logic                                  seq_new_line;
  logic                                  beat_issue;
  logic                                  beat_last;
  logic                                  line_end;
  logic                                  line_consume;
  logic                                  seq_free;
  logic                                  credit;

  tdmc_port_step u_step (
      .addr     (seq_addr),
      .len      (seq_len),
      .size     (seq_size),
      .burst    (seq_burst),
      .next_addr(seq_next_addr),
      .new_line (seq_new_line)
  );

  assign beat_issue       = seq_active && credit;
  assign beat_last        = seq_left == 9'd1;
  assign line_end         = beat_last || (!seq_illegal && seq_new_line);
  assign line_consume     = beat_issue && line_end && !seq_illegal;
  assign seq_free         = !seq_active || (beat_issue && line_end);

  assign txn_done         = beat_issue && beat_last;
  assign txn_done_idx     = seq_txn;
  assign slot_release     = line_consume;
  assign slot_release_idx = seq_slot;

  // ==========================================================================
  // Next line selection
  // ==========================================================================
  logic [      TXNS-1:0] head_ready;
  logic [      TXNS-1:0] base_ok;
  logic [      TXNS-1:0] eligible;
  logic [      TXNS-1:0] eligible_upper;
  logic [     TXN_W-1:0] rr_ptr;
  logic                  pick_valid;
  logic [     TXN_W-1:0] pick_txn;
  logic                  cont_ok;
  logic                  succ_ok;
  logic [     TXN_W-1:0] succ_txn;
  logic                  load_table;
  logic                  load_cont;
  logic [     TXN_W-1:0] load_txn;
  logic [LINE_IDX_W-1:0] cont_slot;
  logic                  load_any;
  logic [LINE_IDX_W-1:0] load_slot;
  logic                  load_hit;
  logic                  load_illegal;

  // A line is ready in the cycle its result arrives, so the sequencer can
  // take it straight from the result instead of the buffer
  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      head_ready[t]     = txn_cur_valid[t] && (slot_ready[txn_cur_slot[t]] ||
                                               (fill_valid && (fill_slot == txn_cur_slot[t])));
      base_ok[t] = txn_valid[t] && (txn_illegal[t] || head_ready[t]);
      eligible[t] = base_ok[t] && !txn_has_pred[t] && !(seq_active && (seq_txn == TXN_W'(t)));
      eligible_upper[t] = eligible[t] && (TXN_W'(t) >= rr_ptr);
    end

    pick_valid = eligible != '0;
    pick_txn = (eligible_upper != '0) ? first_txn(eligible_upper) : first_txn(eligible);

    cont_slot = slot_next[seq_slot];
    cont_ok = !seq_illegal && (seq_slot != txn_last_slot[seq_txn]) &&
              (slot_ready[cont_slot] || (fill_valid && (fill_slot == cont_slot)));
    succ_txn = txn_succ[seq_txn];
    succ_ok = txn_succ_valid[seq_txn] && base_ok[succ_txn];

    load_table = 1'b0;
    load_cont = 1'b0;
    load_txn = pick_txn;
    if (seq_free) begin
      if (pick_valid) begin
        load_table = 1'b1;
      end else if (seq_active && !beat_last && cont_ok) begin
        load_cont = 1'b1;
      end else if (seq_active && beat_last && succ_ok) begin
        load_table = 1'b1;
        load_txn   = succ_txn;
      end
    end

    load_any     = load_table || load_cont;
    load_slot    = load_table ? txn_cur_slot[load_txn] : cont_slot;
    load_hit     = fill_valid && (fill_slot == load_slot);
    load_illegal = load_table && txn_illegal[load_txn];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_ptr <= '0;
    end else if (load_table && pick_valid) begin
      rr_ptr <= pick_txn + 1'b1;
    end
  end

  logic [1:0] load_resp;

  assign load_resp = load_hit ? (fill_error ? RESP_SLVERR : RESP_OKAY) : slot_resp[load_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_active    <= 1'b0;
      seq_txn       <= '0;
      seq_addr      <= '0;
      seq_left      <= '0;
      seq_len       <= '0;
      seq_size      <= '0;
      seq_burst     <= '0;
      seq_excl      <= 1'b0;
      seq_illegal   <= 1'b0;
      seq_id        <= '0;
      seq_slot      <= '0;
      seq_slot_resp <= '0;
    end else begin
      if (beat_issue) begin
        seq_addr <= seq_next_addr;
        seq_left <= seq_left - 9'd1;
      end

      if (load_table) begin
        seq_active    <= 1'b1;
        seq_txn       <= load_txn;
        seq_addr      <= txn_addr[load_txn];
        seq_left      <= txn_left[load_txn];
        seq_len       <= txn_len[load_txn];
        seq_size      <= txn_size[load_txn];
        seq_burst     <= txn_burst[load_txn];
        seq_excl      <= txn_excl[load_txn];
        seq_illegal   <= txn_illegal[load_txn];
        seq_id        <= txn_id[load_txn];
        seq_slot      <= load_slot;
        seq_slot_resp <= load_resp;
      end else if (load_cont) begin
        seq_slot      <= load_slot;
        seq_slot_resp <= load_resp;
      end else if (seq_free) begin
        seq_active <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Transaction table update
  // ==========================================================================
  logic [TXNS-1:0] chain_match;
  logic            chain_found;
  logic            consume_has_next;
  logic            link_write;

  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      chain_match[t] = txn_valid[t] && txn_tail[t] && (txn_id[t] == ar_id)
                    && !(txn_done && (seq_txn == TXN_W'(t)));
    end
    chain_found = chain_match != '0;
    consume_has_next = seq_slot != txn_last_slot[seq_txn];
    link_write       = slot_alloc && txn_cur_valid[slot_alloc_txn]
                    && !(line_consume && (seq_txn == slot_alloc_txn) && !consume_has_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      txn_valid      <= '0;
      txn_tail       <= '0;
      txn_has_pred   <= '0;
      txn_succ_valid <= '0;
      txn_cur_valid  <= '0;
    end else begin
      // Line written back when the sequencer leaves it
      if (beat_issue && line_end && !beat_last) begin
        txn_addr[seq_txn] <= seq_next_addr;
        txn_left[seq_txn] <= seq_left - 9'd1;
      end

      // Consumed line
      if (line_consume) begin
        if (consume_has_next) begin
          txn_cur_slot[seq_txn] <= slot_next[seq_slot];
        end else begin
          txn_cur_valid[seq_txn] <= 1'b0;
        end
      end

      // New line of a transaction
      if (slot_alloc) begin
        txn_last_slot[slot_alloc_txn] <= slot_alloc_idx;
        if (!link_write) begin
          txn_cur_valid[slot_alloc_txn] <= 1'b1;
          txn_cur_slot[slot_alloc_txn]  <= slot_alloc_idx;
        end
      end

      // Completed transaction releases its successor
      if (txn_done) begin
        txn_valid[seq_txn] <= 1'b0;
        txn_tail[seq_txn]  <= 1'b0;
        if (txn_succ_valid[seq_txn]) begin
          txn_has_pred[txn_succ[seq_txn]] <= 1'b0;
        end
      end

      // New transaction joins its ID chain
      if (ar_accept) begin
        for (int t = 0; t < TXNS; t++) begin
          if (chain_match[t]) begin
            txn_tail[t]       <= 1'b0;
            txn_succ_valid[t] <= 1'b1;
            txn_succ[t]       <= ar_txn;
          end
        end
        txn_valid[ar_txn]      <= 1'b1;
        txn_tail[ar_txn]       <= 1'b1;
        txn_has_pred[ar_txn]   <= chain_found;
        txn_succ_valid[ar_txn] <= 1'b0;
        txn_cur_valid[ar_txn]  <= 1'b0;
        txn_id[ar_txn]         <= ar_id;
        txn_addr[ar_txn]       <= ar_addr;
        txn_left[ar_txn]       <= 9'(ar_len) + 9'd1;
        txn_len[ar_txn]        <= ar_len;
        txn_size[ar_txn]       <= ar_size;
        txn_burst[ar_txn]      <= ar_burst;
        txn_excl[ar_txn]       <= ar_excl;
        txn_illegal[ar_txn]    <= ar_illegal;
      end
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_ready <= '0;
      slot_resp  <= '0;
    end else begin
      if (slot_alloc) begin
        slot_ready[slot_alloc_idx] <= 1'b0;
      end
      if (fill_valid) begin
        slot_ready[fill_slot] <= 1'b1;
        slot_resp[fill_slot]  <= fill_error ? RESP_SLVERR : RESP_OKAY;
      end
      if (drop_valid) begin
        slot_ready[drop_slot] <= 1'b1;
        slot_resp[drop_slot]  <= drop_code;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_write) begin
      slot_next[txn_last_slot[slot_alloc_txn]] <= slot_alloc_idx;
    end
  end

  // ==========================================================================
  // Read buffer
  // ==========================================================================
  // Both halves of a line are read when the sequencer loads it and stay on
  // the RAM outputs for its beats. A line loaded in the cycle its result
  // arrives comes from a bypass register, because the RAM write is not yet
  // readable.
  logic [HALF_W-1:0] even_rdata;
  logic [HALF_W-1:0] odd_rdata;
  logic              buf_read;
  logic [LINE_W-1:0] bypass_data;
  logic              line_bypass;

  assign buf_read = load_any && !load_illegal;

  tdmc_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(HALF_W)
  ) u_even (
      .clk  (clk),
      .we   (fill_valid),
      .waddr(fill_slot),
      .wdata(fill_data[HALF_W-1:0]),
      .wmask('1),
      .re   (buf_read),
      .raddr(load_slot),
      .rdata(even_rdata)
  );

  tdmc_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(HALF_W)
  ) u_odd (
      .clk  (clk),
      .we   (fill_valid),
      .waddr(fill_slot),
      .wdata(fill_data[LINE_W-1:HALF_W]),
      .wmask('1),
      .re   (buf_read),
      .raddr(load_slot),
      .rdata(odd_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_bypass <= 1'b0;
    end else if (load_any) begin
      line_bypass <= load_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (load_any && load_hit) begin
      bypass_data <= fill_data;
    end
  end

  // ==========================================================================
  // R output queue
  // ==========================================================================
  logic [AXI_DATA_W-1:0]                 beat_data;
  logic [           1:0]                 beat_resp;
  logic                                  out_push;

  logic [ OUT_DEPTH-1:0][AXI_DATA_W-1:0] out_data;
  logic [ OUT_DEPTH-1:0][  AXI_ID_W-1:0] out_id;
  logic [ OUT_DEPTH-1:0][           1:0] out_resp;
  logic [ OUT_DEPTH-1:0]                 out_last;
  logic [     OUT_W-1:0]                 out_head;
  logic [     OUT_W-1:0]                 out_tail;
  logic [   COUNT_W-1:0]                 out_count;
  logic                                  out_pop;

  // Credit from the registered count only, so RREADY reaches no RAM pin
  assign credit   = out_count < COUNT_W'(OUT_DEPTH);
  assign out_push = beat_issue;
  assign out_pop  = rvalid && rready;

  always_comb begin
    if (seq_illegal) begin
      beat_resp = RESP_SLVERR;
    end else if (seq_slot_resp != RESP_OKAY) begin
      beat_resp = seq_slot_resp;
    end else begin
      beat_resp = seq_excl ? RESP_EXOKAY : RESP_OKAY;
    end

    if (seq_illegal) begin
      beat_data = '0;
    end else if (seq_addr[5]) begin
      beat_data = line_bypass ? bypass_data[LINE_W-1:HALF_W] : odd_rdata;
    end else begin
      beat_data = line_bypass ? bypass_data[HALF_W-1:0] : even_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_data[out_tail] <= beat_data;
      out_id[out_tail]   <= seq_id;
      out_resp[out_tail] <= beat_resp;
      out_last[out_tail] <= beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head  <= '0;
      out_tail  <= '0;
      out_count <= '0;
    end else begin
      if (out_push) out_tail <= (out_tail == OUT_W'(OUT_DEPTH - 1)) ? '0 : out_tail + OUT_W'(1);
      if (out_pop) out_head <= (out_head == OUT_W'(OUT_DEPTH - 1)) ? '0 : out_head + OUT_W'(1);
      out_count <= out_count + COUNT_W'(out_push) - COUNT_W'(out_pop);
    end
  end

  assign rvalid = out_count != '0;
  assign rid    = out_id[out_head];
  assign rdata  = out_data[out_head];
  assign rresp  = out_resp[out_head];
  assign rlast  = out_last[out_head];

endmodule
