// ============================================================================
// tdmc_tb_pkg.sv : bus-functional models, environment and test base
// ============================================================================
package tdmc_tb_pkg;
  import tdmc_model_pkg::*;

  `include "tdmc_axi_master.sv"
  `include "tdmc_apb_master.sv"
  `include "tdmc_sched_stats.sv"
  `include "tdmc_dfi_hold_monitor.sv"
  `include "tdmc_tb_env.sv"
  `include "tdmc_test_base.sv"

endpackage
