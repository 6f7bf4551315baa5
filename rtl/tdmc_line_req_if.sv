// ============================================================================
// tdmc_line_req_if.sv : requester to admission line requests
// ============================================================================
interface tdmc_line_req_if;
  import tdmc_pkg::*;

  // Request
  logic                        valid;
  logic                        ready;
  line_req_t                   req;

  // Complete full-line writes queued in the stream, head included
  logic      [        BUF_W:0] backlog;

  // Exclusive write check, sampled with the handshake of an excl write line
  logic                        excl_ok;

  // Lines completed by admission without a DRAM access
  logic                        resp_valid;
  logic                        resp_write;
  logic      [      BUF_W-1:0] resp_buf_idx;
  axi_resp_e                   resp_code;

  // Every admitted write line, broadcast to the exclusive monitors one cycle
  // after its grant
  logic                        snoop_valid;
  logic      [LINE_ADDR_W-1:0] snoop_line_addr;

  modport requester(
      output valid,
      output req,
      output backlog,
      output excl_ok,
      input ready,
      input resp_valid,
      input resp_write,
      input resp_buf_idx,
      input resp_code,
      input snoop_valid,
      input snoop_line_addr
  );

  modport admit(
      input valid,
      input req,
      input backlog,
      input excl_ok,
      output ready,
      output resp_valid,
      output resp_write,
      output resp_buf_idx,
      output resp_code,
      output snoop_valid,
      output snoop_line_addr
  );

  modport monitor(
      input valid,
      input ready,
      input req,
      input backlog,
      input excl_ok,
      input resp_valid,
      input resp_write,
      input resp_buf_idx,
      input resp_code,
      input snoop_valid,
      input snoop_line_addr
  );
endinterface
