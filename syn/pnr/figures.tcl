# figures of the routed design, one name and value a line, for the report check
set channel [open $::env(REPORTS_DIR)/6_figures.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# cells, macros and area
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP} || [regexp {^(FILLER|DECAP|TAPCELL)} $name]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel [format "area_um2 %.1f" $area]
puts $channel [format "core_area_um2 %.1f" $core_area]
puts $channel [format "utilization_percent %.1f" [expr {100.0 * $area / $core_area}]]

# setup and hold by corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $channel [format "%s_wns_%s_ps %.1f" $check $corner [worst_slack $side -corner $corner]]
    puts $channel [format "%s_tns_%s_ps %.1f" $check $corner [total_negative_slack $side -corner $corner]]
  }
}
puts $channel "setup_violations [sta::endpoint_violation_count max]"
puts $channel "hold_violations [sta::endpoint_violation_count min]"
puts $channel "max_slew_violations [sta::max_slew_violation_count]"
puts $channel "max_capacitance_violations [sta::max_capacitance_violation_count]"
puts $channel "max_fanout_violations [sta::max_fanout_violation_count]"

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted_nets $unrouted"
close $channel
