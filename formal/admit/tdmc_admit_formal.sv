// ============================================================================
// tdmc_admit_formal.sv : admission free entry and grant proof harness
// ============================================================================
module tdmc_admit_formal
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input logic clk,

    // Requesters: ports read 0-3, ports write 4-7, scrubber, profiler
    input logic      [2*NUM_PORTS+1:0] req_valid,
    input line_req_t [2*NUM_PORTS+1:0] req_line,
    input logic      [  NUM_PORTS-1:0] excl_ok,
    input logic                        hold,
    input batch_hint_t                 batch_hint,

    // Address map and scheduler answers
    input logic                  drop_in,
    input axi_resp_e             drop_code,
    input logic [1:0]            free_in,
    input logic [1:0][SRC_W-1:0] free_src,
    input logic [1:0]            free_write,

    // Configuration, chosen in reset and fixed after it
    input port_qos_cfg_t [NUM_PORTS-1:0]      port_qos_in,
    input logic          [15:0][CLASS_W-1:0] qos_map_in,
    input logic          [5:0]               prof_quota_in
);

  localparam int unsigned NUM_REQ = 2 * NUM_PORTS + 2;
  localparam int unsigned REQ_WR = NUM_PORTS;
  localparam int unsigned REQ_SCRUB = 2 * NUM_PORTS;
  localparam int unsigned REQ_PROF = 2 * NUM_PORTS + 1;
  localparam int unsigned CNT_W = 7;

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  port_qos_cfg_t [NUM_PORTS-1:0]      port_qos_q;
  logic          [15:0][CLASS_W-1:0] qos_map_q;
  logic          [5:0]               prof_quota_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_qos_q   <= port_qos_in;
      qos_map_q    <= qos_map_in;
      prof_quota_q <= prof_quota_in;
    end
  end

  tdmc_cfg_if cfg_bus ();

  always_comb begin
    cfg_bus.cfg                 = '0;
    cfg_bus.cfg.port_qos        = rst_n ? port_qos_q : port_qos_in;
    cfg_bus.cfg.qos_map         = rst_n ? qos_map_q : qos_map_in;
    cfg_bus.cfg.misc.prof_quota = rst_n ? prof_quota_q : prof_quota_in;
    cfg_bus.cmd                 = '0;
  end

  // ==========================================================================
  // Admission
  // ==========================================================================
  tdmc_line_req_if port_rd[NUM_PORTS] ();
  tdmc_line_req_if port_wr[NUM_PORTS] ();
  tdmc_line_req_if scrub ();
  tdmc_line_req_if prof ();
  tdmc_admit_if    grant ();

  logic [NUM_REQ-1:0] ready;
  logic [NUM_PORTS-1:0][BUF_W:0] wr_held;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_rd[p].valid   = req_valid[p];
    assign port_rd[p].req     = req_line[p];
    assign port_rd[p].backlog = '0;
    assign port_rd[p].excl_ok = 1'b0;
    assign port_wr[p].valid   = req_valid[REQ_WR+p];
    assign port_wr[p].req     = req_line[REQ_WR+p];
    assign port_wr[p].backlog = '0;
    assign port_wr[p].excl_ok = excl_ok[p];
    assign ready[p]           = port_rd[p].ready;
    assign ready[REQ_WR+p]    = port_wr[p].ready;
  end

  assign scrub.valid       = req_valid[REQ_SCRUB];
  assign scrub.req         = req_line[REQ_SCRUB];
  assign scrub.backlog     = '0;
  assign scrub.excl_ok     = 1'b0;
  assign prof.valid        = req_valid[REQ_PROF];
  assign prof.req          = req_line[REQ_PROF];
  assign prof.backlog      = '0;
  assign prof.excl_ok      = 1'b0;
  assign ready[REQ_SCRUB]  = scrub.ready;
  assign ready[REQ_PROF]   = prof.ready;

  tdmc_admit #(
      .ENTRIES(ENTRIES)
  ) u_admit (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (hold),
      .batch_hint(batch_hint),
      .wr_held   (wr_held),
      .csr       (cfg_bus),
      .port_rd   (port_rd),
      .port_wr   (port_wr),
      .scrub     (scrub),
      .prof      (prof),
      .grant     (grant)
  );

  // ==========================================================================
  // Handshakes, each owed one grant in the next cycle
  // ==========================================================================
  function automatic logic [SRC_W-1:0] source_of(int unsigned id);
    if (id == REQ_SCRUB) return SRC_W'(SRC_SCRUB);
    if (id == REQ_PROF) return SRC_W'(SRC_PROF);
    return SRC_W'(id % NUM_PORTS);
  endfunction

  function automatic int unsigned stream_of(logic [SRC_W-1:0] src, logic write);
    if (src == SRC_W'(SRC_SCRUB)) return REQ_SCRUB;
    if (src == SRC_W'(SRC_PROF)) return REQ_PROF;
    return int'(src) + (write ? REQ_WR : 0);
  endfunction

  logic [NUM_REQ-1:0] fire;
  logic [NUM_REQ-1:0] taken;
  logic               took;
  line_req_t          took_line;
  logic [SRC_W-1:0]   took_src;
  int unsigned        took_stream;

  always_comb begin
    fire        = req_valid & ready & {NUM_REQ{rst_n}};
    taken       = fire;
    took        = 1'b0;
    took_line   = '0;
    took_src    = '0;
    took_stream = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_line[REQ_WR+p].excl && !excl_ok[p]) taken[REQ_WR+p] = 1'b0;
    end
    for (int id = 0; id < NUM_REQ; id++) begin
      if (taken[id]) begin
        took        = 1'b1;
        took_line   = req_line[id];
        took_src    = source_of(id);
        took_stream = id;
      end
    end
  end

  logic                  granted_q;
  line_req_t             granted_line;
  logic [SRC_W-1:0]      granted_src;
  logic                  granted_write;
  logic                  granted_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q      <= 1'b0;
      granted_live_q <= 1'b0;
    end else begin
      granted_q      <= took;
      granted_live_q <= granted_q;
    end
    granted_line  <= took_line;
    granted_src   <= took_src;
    granted_write <= (took_line.op == OP_WRITE) || (took_line.op == OP_PWRITE) ||
                     (took_line.op == OP_FILL);
  end

  // ==========================================================================
  // Address map and scheduler rules
  // ==========================================================================
  // A grant is dropped one cycle after it, or inserted. An inserted entry
  // is freed once by the scheduler, at most two in a cycle.
  logic                             drop_now;
  logic [NUM_REQ-1:0][CNT_W-1:0]    used;
  logic [NUM_REQ-1:0][CNT_W-1:0]    queued;
  logic [1:0]                       free_now;
  logic                             grant_live;
  logic [SRC_W-1:0]                 grant_src;
  logic                             grant_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_live <= 1'b0;
    end else begin
      grant_live <= grant.valid;
    end
    grant_src   <= grant.src;
    grant_write <= (grant.req.op == OP_WRITE) || (grant.req.op == OP_PWRITE) ||
                   (grant.req.op == OP_FILL);
  end

  assign drop_now = rst_n && drop_in && grant_live;
  assign free_now = free_in & {2{rst_n}};

  assign grant.drop_valid   = drop_now;
  assign grant.drop_src     = grant_src;
  assign grant.drop_write   = grant_write;
  assign grant.drop_buf_idx = '0;
  assign grant.drop_code    = drop_code;
  assign grant.free_valid   = free_now;
  assign grant.free_src     = free_src;
  assign grant.free_write   = free_write;

  // Each requester offers the operations of its stream
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (req_line[p].op == OP_READ);
      assume ((req_line[REQ_WR+p].op == OP_WRITE) || (req_line[REQ_WR+p].op == OP_PWRITE));
    end
    assume (req_line[REQ_SCRUB].op == OP_SCRUB);
    assume ((req_line[REQ_PROF].op == OP_FILL) || (req_line[REQ_PROF].op == OP_COMPARE));
  end

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < 2; i++) begin
        if (free_in[i]) begin
          assume (free_src[i] < SRC_W'(NUM_SRC));
          assume (queued[stream_of(free_src[i], free_write[i])] >
                  CNT_W'(free_in[0] && free_in[1] && (i == 1) &&
                         (stream_of(free_src[0], free_write[0]) ==
                          stream_of(free_src[1], free_write[1]))));
        end
      end
    end
  end

  // Entries held by each stream: grants not yet dropped or freed, and
  // inserted entries not yet freed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used   <= '0;
      queued <= '0;
    end else begin
      for (int s = 0; s < NUM_REQ; s++) begin
        logic [CNT_W-1:0] freed;
        freed = CNT_W'(free_now[0] && (stream_of(free_src[0], free_write[0]) == s)) +
                CNT_W'(free_now[1] && (stream_of(free_src[1], free_write[1]) == s));
        used[s] <= used[s] + CNT_W'(took && (took_stream == s))
                 - CNT_W'(drop_now && (stream_of(grant_src, grant_write) == s)) - freed;
        queued[s] <= queued[s] - freed
                   + CNT_W'(grant_live && !drop_now && (stream_of(grant_src, grant_write) == s));
      end
    end
  end

  logic [CNT_W+3:0] used_total;

  always_comb begin
    used_total = '0;
    for (int s = 0; s < NUM_REQ; s++) used_total = used_total + (CNT_W + 4)'(used[s]);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // One handshake a cycle, only with a request
      a_one_ready: assert ((ready & (ready - 1'b1)) == '0);
      a_ready_valid: assert ((ready & ~req_valid) == '0);

      // Each handshake not discarded is granted once, in the next cycle
      a_grant_once: assert (grant.valid == granted_q);
      a_grant_payload: assert (!grant.valid ||
                               ((grant.req == granted_line) && (grant.src == granted_src)));

      // Grants in flight and queued entries never exceed the queue
      a_inv_live: assert (grant_live == granted_live_q);
      a_free_entry: assert (used_total <= (CNT_W + 4)'(ENTRIES));
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  for (genvar s = 0; s < NUM_REQ; s++) begin : g_stream
    always_comb begin
      if (rst_n) begin
        a_inv_used: assert ((CNT_W'(u_admit.u_quota.used_q[s]) == used[s]) &&
                            ((CNT_W + 1)'(used[s]) ==
                             (CNT_W + 1)'(queued[s]) +
                             (CNT_W + 1)'(granted_q && (stream_of(granted_src, granted_write) == s)) +
                             (CNT_W + 1)'(grant_live && (stream_of(grant_src, grant_write) == s))));
      end
    end
  end

endmodule
