set checks_file $::env(REPORTS_DIR)/6_layout_checks.rpt
set checks [open $checks_file w]

# slack by corner
foreach corner $::env(CORNERS) {
  puts $checks "setup_slack $corner [worst_slack -max -corner $corner]"
  puts $checks "hold_slack $corner [worst_slack -min -corner $corner]"
  puts $checks "setup_tns $corner [total_negative_slack -max -corner $corner]"
  puts $checks "hold_tns $corner [total_negative_slack -min -corner $corner]"
}

# nets without wires
set block [ord::get_db_block]
set unrouted {}
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $checks "signal_nets $signal_nets"
puts $checks "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $checks "unrouted_net $name"
}

# cells and area
set physical_only [find_physical_only_masters]
set cells 0
set cell_area 0
set macros 0
set macro_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set to_um [expr {1.0 / [$block getDbUnitsPerMicron]}]
puts $checks "cells $cells"
puts $checks [format "cell_area %.1f" [expr {$cell_area * $to_um * $to_um}]]
puts $checks "macros $macros"
puts $checks [format "macro_area %.1f" [expr {$macro_area * $to_um * $to_um}]]
set die [$block getDieArea]
puts $checks [format "die_area %.1f" [expr {[$die dx] * [$die dy] * $to_um * $to_um}]]
puts $checks "end"
close $checks
