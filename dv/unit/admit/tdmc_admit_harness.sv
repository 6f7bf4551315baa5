// ============================================================================
// tdmc_admit_harness.sv : admission and address map with flat ports
// ============================================================================
module tdmc_admit_harness
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned NUM_REQ = 2 * NUM_PORTS + 2
) (
    input logic        clk,
    input logic        rst_n,
    input cfg_t        cfg,
    input batch_hint_t batch_hint,

    input  logic      [NUM_REQ-1:0]                  req_valid,
    input  line_req_t [NUM_REQ-1:0]                  req_line,
    input  logic      [NUM_REQ-1:0]                  req_excl_ok,
    output logic      [NUM_REQ-1:0]                  req_ready,
    output logic      [NUM_REQ-1:0]                  resp_valid,
    output logic      [NUM_REQ-1:0]                  resp_write,
    output logic      [NUM_REQ-1:0][      BUF_W-1:0] resp_buf_idx,
    output axi_resp_e [NUM_REQ-1:0]                  resp_code,
    output logic      [NUM_REQ-1:0]                  snoop_valid,
    output logic      [NUM_REQ-1:0][LINE_ADDR_W-1:0] snoop_line_addr,

    input  logic [NUM_PORTS-1:0][BUF_W:0] req_backlog,
    output logic [NUM_PORTS-1:0][BUF_W:0] wr_held,

    output logic                              insert_valid,
    output logic   [ENTRY_W-1:0]              insert_idx,
    output entry_t                            insert_entry,
    input  logic   [        1:0]              retire_valid,
    input  logic   [        1:0][ENTRY_W-1:0] retire_idx
);

  tdmc_cfg_if csr_bus ();
  tdmc_line_req_if port_rd_req[NUM_PORTS] ();
  tdmc_line_req_if port_wr_req[NUM_PORTS] ();
  tdmc_line_req_if scrub_req ();
  tdmc_line_req_if prof_req ();
  tdmc_admit_if grant ();
  tdmc_queue_if queue ();

  assign csr_bus.cfg = cfg;
  assign csr_bus.cmd = '0;

  // ==========================================================================
  // Requester ports
  // ==========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int unsigned RD = p;
    localparam int unsigned WR = NUM_PORTS + p;

    assign port_rd_req[p].valid   = req_valid[RD];
    assign port_rd_req[p].req     = req_line[RD];
    assign port_rd_req[p].excl_ok = req_excl_ok[RD];
    assign req_ready[RD]          = port_rd_req[p].ready;
    assign resp_valid[RD]         = port_rd_req[p].resp_valid;
    assign resp_write[RD]         = port_rd_req[p].resp_write;
    assign resp_buf_idx[RD]       = port_rd_req[p].resp_buf_idx;
    assign resp_code[RD]          = port_rd_req[p].resp_code;
    assign snoop_valid[RD]        = port_rd_req[p].snoop_valid;
    assign snoop_line_addr[RD]    = port_rd_req[p].snoop_line_addr;

    assign port_rd_req[p].backlog = '0;
    assign port_wr_req[p].backlog = req_backlog[p];

    assign port_wr_req[p].valid   = req_valid[WR];
    assign port_wr_req[p].req     = req_line[WR];
    assign port_wr_req[p].excl_ok = req_excl_ok[WR];
    assign req_ready[WR]          = port_wr_req[p].ready;
    assign resp_valid[WR]         = port_wr_req[p].resp_valid;
    assign resp_write[WR]         = port_wr_req[p].resp_write;
    assign resp_buf_idx[WR]       = port_wr_req[p].resp_buf_idx;
    assign resp_code[WR]          = port_wr_req[p].resp_code;
    assign snoop_valid[WR]        = port_wr_req[p].snoop_valid;
    assign snoop_line_addr[WR]    = port_wr_req[p].snoop_line_addr;
  end

  localparam int unsigned SCRUB = 2 * NUM_PORTS;
  localparam int unsigned PROF = 2 * NUM_PORTS + 1;

  assign scrub_req.backlog      = '0;
  assign prof_req.backlog       = '0;

  assign scrub_req.valid        = req_valid[SCRUB];
  assign scrub_req.req          = req_line[SCRUB];
  assign scrub_req.excl_ok      = req_excl_ok[SCRUB];
  assign req_ready[SCRUB]       = scrub_req.ready;
  assign resp_valid[SCRUB]      = scrub_req.resp_valid;
  assign resp_write[SCRUB]      = scrub_req.resp_write;
  assign resp_buf_idx[SCRUB]    = scrub_req.resp_buf_idx;
  assign resp_code[SCRUB]       = scrub_req.resp_code;
  assign snoop_valid[SCRUB]     = scrub_req.snoop_valid;
  assign snoop_line_addr[SCRUB] = scrub_req.snoop_line_addr;

  assign prof_req.valid         = req_valid[PROF];
  assign prof_req.req           = req_line[PROF];
  assign prof_req.excl_ok       = req_excl_ok[PROF];
  assign req_ready[PROF]        = prof_req.ready;
  assign resp_valid[PROF]       = prof_req.resp_valid;
  assign resp_write[PROF]       = prof_req.resp_write;
  assign resp_buf_idx[PROF]     = prof_req.resp_buf_idx;
  assign resp_code[PROF]        = prof_req.resp_code;
  assign snoop_valid[PROF]      = prof_req.snoop_valid;
  assign snoop_line_addr[PROF]  = prof_req.snoop_line_addr;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  tdmc_admit #(
      .ENTRIES(ENTRIES)
  ) u_admit (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (1'b0),
      .batch_hint(batch_hint),
      .wr_held   (wr_held),
      .csr       (csr_bus.unit),
      .port_rd   (port_rd_req),
      .port_wr   (port_wr_req),
      .scrub     (scrub_req.admit),
      .prof      (prof_req.admit),
      .grant     (grant.admit)
  );

  tdmc_addr_map #(
      .ENTRIES(ENTRIES)
  ) u_addr_map (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_bus.unit),
      .grant(grant.map),
      .queue(queue.admit)
  );

  assign insert_valid       = queue.insert_valid;
  assign insert_idx         = queue.insert_idx;
  assign insert_entry       = queue.insert_entry;
  assign queue.retire_valid = retire_valid;
  assign queue.retire_idx   = retire_idx;

endmodule
