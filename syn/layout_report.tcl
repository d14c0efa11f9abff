# Runs at the end of the final report step, with the routed design, its
# extracted parasitics and every corner loaded.
set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

# cells without fill, decap and tap cells
set physical_only [dict create]
foreach name [find_physical_only_masters] {
  dict set physical_only $name 1
}
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical_only [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set channel [open $report w]
puts $channel "cells $cells"
puts $channel [format "area %.3f" $area]
puts $channel "unrouted nets $unrouted"
close $channel

# worst slacks by corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report a]
    puts $channel "$check $corner"
    close $channel
    report_checks -path_delay $delay -scenes $corner -format slack_only -digits 2 >> $report
  }
}
