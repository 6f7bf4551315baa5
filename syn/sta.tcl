# ============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

set corner      WC
set path_count  20
set detail_count 60
set summary     $::env(REPORTS_DIR)/tdmc_sta.rpt
set detail      $::env(REPORTS_DIR)/tdmc_sta_paths.rpt
set checks      $::env(REPORTS_DIR)/tdmc_sta_checks.rpt

# ----------------------------------------------------------------------------
# Reset paths
# ----------------------------------------------------------------------------
# Resets are not buffered before placement, so their unbuffered fan-out would
# hide every other path. Paths from the reset ports are left out here only.
set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
proc path_depth {path} {
  set cells 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] == "output" && ![get_property $pin is_port]} {
      incr cells
    }
  }
  return $cells
}

set file [open $summary w]
puts $file "corner $corner"
set reset_names {}
foreach port $reset_ports {
  lappend reset_names [get_full_name $port]
}
puts $file "reset_paths left_out $reset_names"

# One path per group, and the groups are the capture clocks
foreach clock [all_clocks] {
  set worst([get_name $clock]) none
}
foreach path [find_timing_paths -path_delay max -corner $corner \
                -group_path_count 1 -endpoint_path_count 1] {
  set name [get_name [get_property $path endpoint_clock]]
  set slack [get_property $path slack]
  if {$worst($name) == "none" || $slack < $worst($name)} {
    set worst($name) $slack
  }
}
foreach clock [all_clocks] {
  set name [get_name $clock]
  set slack $worst($name)
  if {$slack != "none"} {
    set slack [format %.1f $slack]
  }
  puts $file [format "clock %s period %g worst_slack %s" $name [get_property $clock period] $slack]
}

set paths [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
             -group_path_count $path_count -endpoint_path_count 1]
set paths [lrange $paths 0 [expr {$path_count - 1}]]
foreach path $paths {
  puts $file [format "path %.1f %d %s %s" [get_property $path slack] [path_depth $path] \
                [get_full_name [get_property $path startpoint]] \
                [get_full_name [get_property $path endpoint]]]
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
report_checks -path_delay max -corner $corner -group_path_count $detail_count \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout} -digits 1 > $detail
