# Sign-off figures of the routed layout

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set lines {}

# Count cells and their area by kind
set logic_cells 0
set logic_area 0.0
set macros 0
set macro_area 0.0
set physical_cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  switch [$master getType] {
    BLOCK {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    }
    CORE {
      incr logic_cells
      set logic_area [expr {$logic_area + $area}]
    }
    default {
      incr physical_cells
    }
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
lappend lines "cells $logic_cells"
lappend lines "macros $macros"
lappend lines "physical cells $physical_cells"
lappend lines "cell area [format %.1f $logic_area]"
lappend lines "macro area [format %.1f $macro_area]"
lappend lines "core area [format %.1f $core_area]"
lappend lines "utilization [format %.1f [expr {100.0 * ($logic_area + $macro_area) / $core_area}]]"

# Count signal nets of two or more pins, and those with wires
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
lappend lines "signal nets $signal_nets"
lappend lines "routed nets $routed_nets"

# Take setup and hold slack at each corner
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {check side} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $side]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $side]]
    lappend lines "$corner $check worst slack [format %.2f $worst]"
    lappend lines "$corner $check total negative slack [format %.2f $total]"
  }
}

# Write the figures, then the reset paths to show that they are timed
set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_path w]
puts $report [join $lines "\n"]
puts $report "reset paths:"
close $report
report_checks -from [get_ports i_rst_n] -path_delay min_max -format end >> $report_path
puts "signoff: figures written to $report_path"
