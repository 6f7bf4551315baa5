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

# ----------------------------------------------------------------------------
# Reset paths
# ----------------------------------------------------------------------------
# The flow has buffered the resets, so their paths are reported on their own
# lines. A reset port without a timed path is reported as none and fails.
foreach port [get_ports -quiet {rst_n presetn}] {
  set name [get_full_name $port]
  foreach corner $corners {
    foreach {check delay} {setup max hold min} {
      set slack none
      foreach path [find_timing_paths -from $port -path_delay $delay -corner $corner \
                      -group_path_count 1 -endpoint_path_count 1] {
        set value [get_property $path slack]
        if {$slack == "none" || $value < $slack} {
          set slack $value
        }
      }
      if {$slack != "none"} {
        set slack [format %.1f $slack]
      }
      puts $file "reset $name $corner $check $slack"
    }
  }
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every port but a clock source needs its own minimum and maximum delay on
# both edges. check_setup finds only a port with no delay at all, so the
# delays are read back from the constraints as written by STA.
set written $::env(REPORTS_DIR)/tdmc_pnr_written.sdc
write_sdc -no_timestamp $written
set sdc [open $written r]
while {[gets $sdc line] >= 0} {
  if {[regexp {^set_clock_uncertainty -(setup|hold) (\S+) (\S+)$} $line -> check value clock]} {
    set uncertainty($clock,$check) $value
    continue
  }
  if {[regexp {^set_driving_cell .*\[get_ports (.*)\]$} $line -> names]} {
    foreach name [join $names] {
      set driven_port($name) 1
    }
    continue
  }
  if {[regexp {^set_load .*\[get_ports (.*)\]$} $line -> names]} {
    foreach name [join $names] {
      set loaded_port($name) 1
    }
    continue
  }
  if {![regexp {^set_(input|output)_delay \S+ (.*)\[get_ports (.*)\]$} $line -> kind options names]} {
    continue
  }
  set edges {rise fall}
  foreach edge {rise fall} {
    if {[string first " -$edge " " $options "] >= 0} {
      set edges $edge
    }
  }
  set limits {min max}
  foreach limit {min max} {
    if {[string first " -$limit " " $options "] >= 0} {
      set limits $limit
    }
  }
  foreach name [join $names] {
    foreach edge $edges {
      foreach limit $limits {
        set port_delay($kind,$name,$edge,$limit) 1
      }
    }
  }
}
close $sdc

set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set ports   0
set missing {}
set inputs  0
set driven  0
set outputs 0
set loaded  0
foreach port [get_ports *] {
  set name  [get_full_name $port]
  set bterm [$block findBTerm $name]
  if {[lsearch -exact $clock_sources $name] >= 0 ||
      ($bterm != "NULL" && [$bterm getSigType] in {POWER GROUND})} {
    continue
  }
  incr ports
  set kind [expr {[get_property $port direction] == "input" ? "input" : "output"}]
  if {$kind == "input"} {
    incr inputs
    incr driven [info exists driven_port($name)]
  } else {
    incr outputs
    incr loaded [info exists loaded_port($name)]
  }
  foreach key [list $kind,$name,rise,min $kind,$name,rise,max $kind,$name,fall,min $kind,$name,fall,max] {
    if {![info exists port_delay($key)]} {
      lappend missing $name
      break
    }
  }
}
puts $file "ports $ports delays [expr {$ports - [llength $missing]}]"
puts $file "inputs $inputs driven $driven outputs $outputs loaded $loaded"
foreach clock [all_clocks] {
  set name [get_name $clock]
  set values {}
  foreach check {setup hold} {
    lappend values [expr {[info exists uncertainty($name,$check)] ? $uncertainty($name,$check) : "none"}]
  }
  puts $file "uncertainty $name setup [lindex $values 0] hold [lindex $values 1]"
}
puts $file "end"
close $file

# ----------------------------------------------------------------------------
# Endpoints without a check
# ----------------------------------------------------------------------------
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay \
  -multiple_clock -no_clock -generated_clocks -loops > $checks
if {[llength $missing]} {
  set out [open $checks a]
  set count [llength $missing]
  puts $out [format "Warning: There %s %d %s without a minimum and maximum delay." \
               [expr {$count == 1 ? "is" : "are"}] $count [expr {$count == 1 ? "port" : "ports"}]]
  foreach name $missing {
    puts $out "  $name"
  }
  close $out
}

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
