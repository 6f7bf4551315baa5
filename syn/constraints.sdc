# ============================================================================
# constraints.sdc : clocks, port delays and exceptions
# ============================================================================
# The same file constrains tdmc_top and any unit synthesized on its own, so
# every group below is applied only where its ports exist.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
# Core at 400 MHz, APB at 100 MHz
set clk_period   2500
set pclk_period  10000

set clk_ports    [get_ports -quiet clk]
set pclk_ports   [get_ports -quiet pclk]

if {[llength $clk_ports]} {
  create_clock -name clk  -period $clk_period  $clk_ports
}
if {[llength $pclk_ports]} {
  create_clock -name pclk -period $pclk_period $pclk_ports
}

# Setup uncertainty covers the period jitter of the PLL and the on-chip
# variation that the corner libraries leave out (2% of the core period, 1% of
# the APB period). Hold uncertainty is a margin for on-chip variation between
# the launching and capturing branches of the clock tree.
set clk_setup_uncertainty   50
set clk_hold_uncertainty    20
set pclk_setup_uncertainty  100
set pclk_hold_uncertainty   20

foreach domain {clk pclk} {
  if {[llength [get_clocks -quiet $domain]]} {
    set_clock_uncertainty -setup [set ${domain}_setup_uncertainty] [get_clocks $domain]
    set_clock_uncertainty -hold  [set ${domain}_hold_uncertainty]  [get_clocks $domain]
  }
}

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
# Every input, clocks included, is driven by a BUFx2 of the outside logic.
# Every output drives 4 fF, about four BUFx2 inputs (0.51 fF each) and the wire
# to them, which is also the load the flow assumes in synthesis.
set port_driver  BUFx2_ASAP7_75t_R
set port_load    4.0

set_driving_cell -lib_cell $port_driver -pin Y [all_inputs]
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Port budget
# ----------------------------------------------------------------------------
# Logic outside the block may use 30% of the period before an input and
# after an output. For hold, a port needs only the hold time of the register
# on its other side, which hangs on the same clock tree, and the skew between
# the two is in the hold uncertainty. An output must therefore not change for
# 25 ps after the clock, and an input may change 25 ps after it. The same
# budgets apply to the ports of a layout wrapper (rtl/tdmc_pnr.f), which are
# the unit ports of the top level.
#
# The resets are synchronous, so rst_n and presetn are timed as data inputs
# with the same budget. The flow buffers them in layout, and syn/sta.tcl
# leaves them out only before placement.
set io_max       0.30
set io_hold      25

# Each port is placed in the domain of its clock by name
set apb_names    {presetn paddr psel penable pwrite pwdata pstrb pprot prdata pready pslverr}
set clock_names  {clk pclk}

foreach domain {clk pclk} {
  set ${domain}_inputs  {}
  set ${domain}_outputs {}
}

foreach port [get_ports *] {
  regsub {\[.*} [get_full_name $port] {} base
  if {[lsearch -exact $clock_names $base] >= 0} {
    continue
  }
  set domain [expr {[lsearch -exact $apb_names $base] >= 0 ? "pclk" : "clk"}]
  if {[get_property $port direction] == "input"} {
    lappend ${domain}_inputs $port
  } else {
    lappend ${domain}_outputs $port
  }
}

# The logic on the other side of a port is clocked by the same clock tree, so
# each delay counts from the clock at one register of the block. With ideal
# clocks that arrival is zero. After clock tree synthesis it is the tree's
# insertion delay, which the launching or capturing register outside sees as
# well. Counting from the ideal edge instead made thousands of input-to-register
# paths fail hold by about the insertion delay.
foreach {domain period} [list clk $clk_period pclk $pclk_period] {
  if {![llength [get_clocks -quiet $domain]]} {
    continue
  }
  set inputs  [set ${domain}_inputs]
  set outputs [set ${domain}_outputs]
  set ref     [lindex [all_registers -clock $domain -clock_pins] 0]
  set refer   [expr {[llength $ref] ? [list -reference_pin $ref] : {}}]
  if {[llength $inputs]} {
    set_input_delay  -max [expr {$period * $io_max}]  -clock $domain {*}$refer $inputs
    set_input_delay  -min $io_hold                     -clock $domain {*}$refer $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -max [expr {$period * $io_max}]  -clock $domain {*}$refer $outputs
    set_output_delay -min [expr {-$io_hold}]           -clock $domain {*}$refer $outputs
  }
}

# ----------------------------------------------------------------------------
# Clock crossings
# ----------------------------------------------------------------------------
# clk and pclk are asynchronous, and only the register bridge crosses between
# them. Its levels pass through two-flop synchronizers, and its payload is
# held stable around each level change.
if {[llength $clk_ports] && [llength $pclk_ports]} {
  # Hold is meaningless between unrelated clocks
  set_false_path -hold -from [get_clocks clk]  -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]

  # Synchronizer first stages sample the bridge levels (req, ack and the
  # reset handshakes) asynchronously and settle in the second stage. They are
  # found by name, with the hierarchy kept or flattened.
  set sync_meta [get_cells -quiet {u_csr/u_bridge/u_sync/meta* u_csr/u_apb_slave/u_sync/meta*
                                   u_csr.u_bridge.u_sync.meta* u_csr.u_apb_slave.u_sync.meta*}]
  if {![llength $sync_meta]} {
    error "constraints.sdc: synchronizer first stages not found"
  }
  set_false_path -setup -to $sync_meta

  # Every other crossing is bridge payload (request address, data and strobes,
  # response data and error). It is stable from before its level rises until
  # after it falls, so it only has to settle within one core period, well
  # inside the delay of the synchronizer that qualifies it.
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks clk]  -to [get_clocks pclk]
}

# ----------------------------------------------------------------------------
# Endpoints without a check
# ----------------------------------------------------------------------------
# u_csr.u_bridge.core_in_reset loads from rst_n alone. It is timed as a reset
# path in layout and has no check only in syn/sta.tcl, which leaves the reset
# ports out.
#
# dfi_address[52] is RAS_n of the CAS phase, which is high when the phase is
# idle and on every CAS. It is driven by a tie cell, so it has no path to
# constrain.
