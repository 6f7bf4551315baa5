// ============================================================================
// tdmc_admit_if.sv : admission grants into the address map and hazards
// ============================================================================
interface tdmc_admit_if;
  import tdmc_pkg::*;

  // Granted line requests, at most one a cycle, entry and quota already held
  logic                               valid;
  line_req_t                          req;
  logic      [  SRC_W-1:0]            src;
  logic      [CLASS_W-1:0]            cls;

  // A granted line that leaves without a queue entry
  logic                               drop_valid;
  logic      [  SRC_W-1:0]            drop_src;
  logic                               drop_write;
  logic      [  BUF_W-1:0]            drop_buf_idx;
  axi_resp_e                          drop_code;

  // Queue entries freed this cycle, for the quota counts
  logic      [        1:0]            free_valid;
  logic      [        1:0][SRC_W-1:0] free_src;
  logic      [        1:0]            free_write;

  modport admit(
      output valid,
      output req,
      output src,
      output cls,
      input drop_valid,
      input drop_src,
      input drop_write,
      input drop_buf_idx,
      input drop_code,
      input free_valid,
      input free_src,
      input free_write
  );

  modport map(
      input valid,
      input req,
      input src,
      input cls,
      output drop_valid,
      output drop_src,
      output drop_write,
      output drop_buf_idx,
      output drop_code,
      output free_valid,
      output free_src,
      output free_write
  );
endinterface
