// ============================================================================
// tdmc_apb_master.sv : APB4 master bus-functional model
// ============================================================================

typedef enum int {
  APB_OK,
  APB_SLVERR,
  APB_TIMEOUT,
  APB_ABORTED
} tdmc_apb_status_e;

class tdmc_apb_master;

  virtual tdmc_apb_if      vif;

  // pclk cycles from the access phase to PREADY before the test fails
  int                      timeout_cycles  = 1000;
  bit                      report_as_error = 1'b1;

  int                      error_count;
  longint                  accesses;
  tdmc_apb_status_e        last_status;
  local bit                busy;

  function new(virtual tdmc_apb_if bus);
    vif = bus;
  endfunction

  function void error(string text);
    error_count++;
    if (report_as_error) $error("APB %s", text);
    else $display("[%0t] APB %s", $time, text);
  endfunction

  function void drive_idle();
    vif.master_cb.psel    <= 1'b0;
    vif.master_cb.penable <= 1'b0;
    vif.master_cb.pwrite  <= 1'b0;
    vif.master_cb.pstrb   <= '0;
    vif.master_cb.pprot   <= '0;
  endfunction

  // One transfer. An APB reset during it abandons it with APB_ABORTED.
  task access(bit write, bit [tdmc_pkg::APB_ADDR_W-1:0] addr, bit [tdmc_pkg::APB_DATA_W-1:0] wdata,
              bit [tdmc_pkg::APB_DATA_W/8-1:0] strb, output bit [tdmc_pkg::APB_DATA_W-1:0] rdata,
              output tdmc_apb_status_e status);
    int waited = 0;
    while (busy) @(vif.master_cb);
    busy  = 1'b1;
    rdata = '0;

    // Setup phase
    @(vif.master_cb);
    while (!vif.master_cb.presetn) @(vif.master_cb);
    vif.master_cb.psel    <= 1'b1;
    vif.master_cb.penable <= 1'b0;
    vif.master_cb.paddr   <= addr;
    vif.master_cb.pwrite  <= write;
    vif.master_cb.pwdata  <= wdata;
    vif.master_cb.pstrb   <= write ? strb : '0;
    vif.master_cb.pprot   <= '0;

    // Access phase
    @(vif.master_cb);
    if (!vif.master_cb.presetn) status = APB_ABORTED;
    else begin
      vif.master_cb.penable <= 1'b1;
      forever begin
        @(vif.master_cb);
        if (!vif.master_cb.presetn) begin
          status = APB_ABORTED;
          break;
        end
        if (vif.master_cb.pready) begin
          rdata  = vif.master_cb.prdata;
          status = vif.master_cb.pslverr ? APB_SLVERR : APB_OK;
          break;
        end
        waited++;
        if (waited >= timeout_cycles) begin
          error($sformatf("access to 0x%03h (write %0d) got no PREADY in %0d pclk cycles", addr, write,
                          timeout_cycles));
          status = APB_TIMEOUT;
          break;
        end
      end
    end

    drive_idle();
    accesses++;
    last_status = status;
    busy        = 1'b0;
  endtask

  task write(bit [tdmc_pkg::APB_ADDR_W-1:0] addr, bit [tdmc_pkg::APB_DATA_W-1:0] data,
             output bit slverr, input bit [tdmc_pkg::APB_DATA_W/8-1:0] strb = '1);
    bit [tdmc_pkg::APB_DATA_W-1:0] unused;
    tdmc_apb_status_e              status;
    access(1'b1, addr, data, strb, unused, status);
    slverr = status != APB_OK;
  endtask

  task read(bit [tdmc_pkg::APB_ADDR_W-1:0] addr, output bit [tdmc_pkg::APB_DATA_W-1:0] data,
            output bit slverr);
    tdmc_apb_status_e status;
    access(1'b0, addr, '0, '0, data, status);
    slverr = status != APB_OK;
  endtask

endclass
