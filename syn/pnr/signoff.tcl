# Sign-off figures per corner

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Count signal nets left without wires
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# Worst setup and hold slack of each corner
foreach name [sta::scenes] {
  set scene [sta::find_scene $name]
  set setup [sta::time_sta_ui [sta::worst_slack_scene $scene max]]
  set hold [sta::time_sta_ui [sta::worst_slack_scene $scene min]]
  puts $report [format "corner %s setup %.1f hold %.1f" $name $setup $hold]
}

# Cells and area without fill
set cells 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
puts $report [format "cells %d area %.1f" $cells [expr {$area / $dbu / $dbu}]]
close $report
