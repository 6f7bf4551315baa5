# ============================================================================
# pnr_clock_pins.tcl : clock ports placed with free tracks beside them
# ============================================================================
# Clock tree synthesis gives the clock nets a wider spacing rule, which a pin
# one track away breaks and detailed routing cannot repair. Runs that place
# their pins one track apart source this before pin placement, so each clock
# port goes on the bottom edge with no other pin within 0.2 um of it.
set block  [ord::get_db_block]
set die    [$block getDieArea]
set layer  [lindex $::env(IO_PLACER_V) 0]
set grid   [$block findTrackGrid [[ord::get_db_tech] findLayer $layer]]
set tracks [$grid getGridX]
set width  [ord::dbu_to_microns [[[ord::get_db_tech] findLayer $layer] getWidth]]
set step   [expr {([$die xMax] - [$die xMin]) / ([llength [all_clocks]] + 1)}]

set index 0
foreach clock [all_clocks] {
  incr index
  set want [expr {[$die xMin] + $index * $step}]

  # Nearest track
  set x [lindex $tracks 0]
  foreach track $tracks {
    if {abs($track - $want) < abs($x - $want)} {
      set x $track
    }
  }
  set x [ord::dbu_to_microns $x]

  foreach source [get_property $clock sources] {
    set name [get_full_name $source]
    place_pin -pin_name $name -layer $layer -location [list $x 0] \
      -pin_size [list $width [expr {3.5 * $width}]] -force_to_die_boundary
    append ::env(PLACE_PINS_ARGS) \
      [format " -exclude bottom:%.3f-%.3f" [expr {$x - 0.2}] [expr {$x + 0.2}]]
  }
}
