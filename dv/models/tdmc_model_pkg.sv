// ============================================================================
// tdmc_model_pkg.sv : PHY and DDR4 rank model classes
// ============================================================================
package tdmc_model_pkg;

  `include "tdmc_rng.sv"
  `include "tdmc_ddr4_records.sv"
  `include "tdmc_ddr4_timing.sv"
  `include "tdmc_cell_polarity.sv"
  `include "tdmc_ddr4_rank_model.sv"
  `include "tdmc_dfi_phy_model.sv"
  `include "tdmc_refresh_monitor.sv"

endpackage
