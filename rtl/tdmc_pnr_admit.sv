// ============================================================================
// tdmc_pnr_admit.sv : admission and address map with flat ports
// ============================================================================
module tdmc_pnr_admit
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // Register file
    input cfg_t     cfg,
    input csr_cmd_t csr_cmd,

    // Admission control
    input logic        hold,
    input batch_hint_t batch_hint,
    output logic [NUM_PORTS-1:0][BUF_W:0] wr_held,

    // Port read line requests, index p is port p
    input  logic      [NUM_PORTS-1:0]                  port_rd_valid,
    input  line_req_t [NUM_PORTS-1:0]                  port_rd_req,
    input  logic      [NUM_PORTS-1:0]                  port_rd_excl_ok,
    input  logic      [NUM_PORTS-1:0][        BUF_W:0] port_rd_backlog,
    output logic      [NUM_PORTS-1:0]                  port_rd_ready,
    output logic      [NUM_PORTS-1:0]                  port_rd_resp_valid,
    output logic      [NUM_PORTS-1:0]                  port_rd_resp_write,
    output logic      [NUM_PORTS-1:0][      BUF_W-1:0] port_rd_resp_buf_idx,
    output axi_resp_e [NUM_PORTS-1:0]                  port_rd_resp_code,
    output logic      [NUM_PORTS-1:0]                  port_rd_snoop_valid,
    output logic      [NUM_PORTS-1:0][LINE_ADDR_W-1:0] port_rd_snoop_line_addr,

    // Port write line requests
    input  logic      [NUM_PORTS-1:0]                  port_wr_valid,
    input  line_req_t [NUM_PORTS-1:0]                  port_wr_req,
    input  logic      [NUM_PORTS-1:0]                  port_wr_excl_ok,
    input  logic      [NUM_PORTS-1:0][        BUF_W:0] port_wr_backlog,
    output logic      [NUM_PORTS-1:0]                  port_wr_ready,
    output logic      [NUM_PORTS-1:0]                  port_wr_resp_valid,
    output logic      [NUM_PORTS-1:0]                  port_wr_resp_write,
    output logic      [NUM_PORTS-1:0][      BUF_W-1:0] port_wr_resp_buf_idx,
    output axi_resp_e [NUM_PORTS-1:0]                  port_wr_resp_code,
    output logic      [NUM_PORTS-1:0]                  port_wr_snoop_valid,
    output logic      [NUM_PORTS-1:0][LINE_ADDR_W-1:0] port_wr_snoop_line_addr,

    // Scrubber line requests
    input  logic                        scrub_valid,
    input  line_req_t                   scrub_req,
    input  logic                        scrub_excl_ok,
    input  logic      [        BUF_W:0] scrub_backlog,
    output logic                        scrub_ready,
    output logic                        scrub_resp_valid,
    output logic                        scrub_resp_write,
    output logic      [      BUF_W-1:0] scrub_resp_buf_idx,
    output axi_resp_e                   scrub_resp_code,
    output logic                        scrub_snoop_valid,
    output logic      [LINE_ADDR_W-1:0] scrub_snoop_line_addr,

    // Profiler line requests
    input  logic                        prof_valid,
    input  line_req_t                   prof_req,
    input  logic                        prof_excl_ok,
    input  logic      [        BUF_W:0] prof_backlog,
    output logic                        prof_ready,
    output logic                        prof_resp_valid,
    output logic                        prof_resp_write,
    output logic      [      BUF_W-1:0] prof_resp_buf_idx,
    output axi_resp_e                   prof_resp_code,
    output logic                        prof_snoop_valid,
    output logic      [LINE_ADDR_W-1:0] prof_snoop_line_addr,

    // Queue insert and retire
    output logic   [ENTRY_W-1:0]              queue_insert_idx,
    output logic                              queue_insert_valid,
    output entry_t                            queue_insert_entry,
    input  logic   [        1:0]              queue_retire_valid,
    input  logic   [        1:0][ENTRY_W-1:0] queue_retire_idx
);

  tdmc_cfg_if csr_bus ();
  tdmc_line_req_if port_rd[NUM_PORTS] ();
  tdmc_line_req_if port_wr[NUM_PORTS] ();
  tdmc_line_req_if scrub ();
  tdmc_line_req_if prof ();
  tdmc_admit_if grant ();
  tdmc_queue_if queue ();

  assign csr_bus.cfg = cfg;
  assign csr_bus.cmd = csr_cmd;

  // Port line requests
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_rd[p].valid = port_rd_valid[p];
    assign port_rd[p].req = port_rd_req[p];
    assign port_rd[p].excl_ok = port_rd_excl_ok[p];
    assign port_rd[p].backlog = port_rd_backlog[p];
    assign port_rd_ready[p] = port_rd[p].ready;
    assign port_rd_resp_valid[p] = port_rd[p].resp_valid;
    assign port_rd_resp_write[p] = port_rd[p].resp_write;
    assign port_rd_resp_buf_idx[p] = port_rd[p].resp_buf_idx;
    assign port_rd_resp_code[p] = port_rd[p].resp_code;
    assign port_rd_snoop_valid[p] = port_rd[p].snoop_valid;
    assign port_rd_snoop_line_addr[p] = port_rd[p].snoop_line_addr;
    assign port_wr[p].valid = port_wr_valid[p];
    assign port_wr[p].req = port_wr_req[p];
    assign port_wr[p].excl_ok = port_wr_excl_ok[p];
    assign port_wr[p].backlog = port_wr_backlog[p];
    assign port_wr_ready[p] = port_wr[p].ready;
    assign port_wr_resp_valid[p] = port_wr[p].resp_valid;
    assign port_wr_resp_write[p] = port_wr[p].resp_write;
    assign port_wr_resp_buf_idx[p] = port_wr[p].resp_buf_idx;
    assign port_wr_resp_code[p] = port_wr[p].resp_code;
    assign port_wr_snoop_valid[p] = port_wr[p].snoop_valid;
    assign port_wr_snoop_line_addr[p] = port_wr[p].snoop_line_addr;
  end

  // Scrubber and profiler line requests
  assign scrub.valid = scrub_valid;
  assign scrub.req = scrub_req;
  assign scrub.excl_ok = scrub_excl_ok;
  assign scrub.backlog = scrub_backlog;
  assign scrub_ready = scrub.ready;
  assign scrub_resp_valid = scrub.resp_valid;
  assign scrub_resp_write = scrub.resp_write;
  assign scrub_resp_buf_idx = scrub.resp_buf_idx;
  assign scrub_resp_code = scrub.resp_code;
  assign scrub_snoop_valid = scrub.snoop_valid;
  assign scrub_snoop_line_addr = scrub.snoop_line_addr;
  assign prof.valid = prof_valid;
  assign prof.req = prof_req;
  assign prof.excl_ok = prof_excl_ok;
  assign prof.backlog = prof_backlog;
  assign prof_ready = prof.ready;
  assign prof_resp_valid = prof.resp_valid;
  assign prof_resp_write = prof.resp_write;
  assign prof_resp_buf_idx = prof.resp_buf_idx;
  assign prof_resp_code = prof.resp_code;
  assign prof_snoop_valid = prof.snoop_valid;
  assign prof_snoop_line_addr = prof.snoop_line_addr;

  // Queue
  assign queue_insert_valid = queue.insert_valid;
  assign queue_insert_idx = queue.insert_idx;
  assign queue_insert_entry = queue.insert_entry;
  assign queue.retire_valid = queue_retire_valid;
  assign queue.retire_idx = queue_retire_idx;

  tdmc_admit #(
      .ENTRIES(ENTRIES)
  ) u_admit (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (hold),
      .batch_hint(batch_hint),
      .wr_held   (wr_held),
      .csr       (csr_bus.unit),
      .port_rd   (port_rd),
      .port_wr   (port_wr),
      .scrub     (scrub.admit),
      .prof      (prof.admit),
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

endmodule
