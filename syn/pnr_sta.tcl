# ============================================================================
# pnr_sta.tcl : routed timing, nets and cells at both corners
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef     $::env(RESULTS_DIR)/6_final.spef
set summary  $::env(REPORTS_DIR)/tdmc_pnr.rpt
set detail   $::env(REPORTS_DIR)/tdmc_pnr_paths.rpt
set checks   $::env(REPORTS_DIR)/tdmc_pnr_checks.rpt
set corners  $::env(CORNERS)

if {![file exists $spef]} {
  error "pnr_sta.tcl: no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set file [open $summary w]
puts $file "design $::env(DESIGN_NAME)"

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fill, tap and decap cells are left out of both figures
set block     [ord::get_db_block]
set dbu       [$block getDbUnitsPerMicron]
set physical  [find_physical_only_masters]
set cells     0
set area      0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $file [format "cells %d area %.1f" $cells $area]

# ----------------------------------------------------------------------------
# Routed nets
# ----------------------------------------------------------------------------
# A signal net with two or more pins must carry routed wire
set nets   0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] != "NULL"} {
    incr routed
  }
}
puts $file "nets $nets routed $routed"

# ----------------------------------------------------------------------------
# Worst slack per corner and capture clock
# ----------------------------------------------------------------------------
# The resets are synchronous, so their paths are ordinary setup and hold
# checks here. Recovery and removal are counted with setup and hold, for any
# asynchronous pin a cell may have.
set sta_recovery_removal_checks_enabled 1
foreach corner $corners {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_delay $delay -corner $corner \
                   -to $clock -group_path_count 1 -endpoint_path_count 1]
      set slack none
      foreach path $paths {
        set value [get_property $path slack]
        if {$slack == "none" || $value < $slack} {
          set slack $value
        }
      }
      if {$slack != "none"} {
        set slack [format %.1f $slack]
      }
      puts $file "slack $corner $name $check $slack"
    }
  }
}
puts $file "end"
close $file

# ----------------------------------------------------------------------------
# Endpoints without a check
# ----------------------------------------------------------------------------
check_setup -verbose -unconstrained_endpoints -no_clock -loops > $checks

# ----------------------------------------------------------------------------
# Worst paths in full
# ----------------------------------------------------------------------------
set out [open $detail w]
close $out
foreach corner $corners {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -sort_by_slack -fields {fanout} -digits 1 >> $detail
  }
}
