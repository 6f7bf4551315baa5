# ============================================================================
# constraints.sdc : clocks, port delays and exceptions for tdmc_top
# ============================================================================
current_design tdmc_top

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clk_period  2500
set pclk_period 10000

create_clock -name clk  -period $clk_period  [get_ports clk]
create_clock -name pclk -period $pclk_period [get_ports pclk]

# The bridge carries level handshakes through two-flop synchronizers, so no
# path between the domains is timed
set_clock_groups -asynchronous -group {clk} -group {pclk}

# ----------------------------------------------------------------------------
# Port budget: 30% of the period outside the block, 5% hold allowance
# ----------------------------------------------------------------------------
set io_max 0.30
set io_min 0.05

set core_inputs [remove_from_collection [all_inputs] [get_ports {clk pclk presetn paddr* psel penable pwrite pwdata* pstrb* pprot*}]]
set core_outputs [remove_from_collection [all_outputs] [get_ports {prdata* pready pslverr}]]
set apb_inputs  [get_ports {presetn paddr* psel penable pwrite pwdata* pstrb* pprot*}]
set apb_outputs [get_ports {prdata* pready pslverr}]

set_input_delay  -max [expr {$clk_period * $io_max}]  -clock clk  $core_inputs
set_input_delay  -min [expr {$clk_period * $io_min}]  -clock clk  $core_inputs
set_output_delay -max [expr {$clk_period * $io_max}]  -clock clk  $core_outputs
set_output_delay -min [expr {-$clk_period * $io_min}] -clock clk  $core_outputs

set_input_delay  -max [expr {$pclk_period * $io_max}]  -clock pclk $apb_inputs
set_input_delay  -min [expr {$pclk_period * $io_min}]  -clock pclk $apb_inputs
set_output_delay -max [expr {$pclk_period * $io_max}]  -clock pclk $apb_outputs
set_output_delay -min [expr {-$pclk_period * $io_min}] -clock pclk $apb_outputs
