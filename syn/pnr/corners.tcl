# ============================================================================
# corners.tcl : layout figures and timing of each corner
# ============================================================================

# Written to 6_layout.rpt beside the flow's own reports. Cells and area
# leave out fill, decap and other cells without logic, and the utilization
# is that area over the core area.
set report [file join $::env(REPORTS_DIR) 6_layout.rpt]
set block  [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Cells, area and routing
# ----------------------------------------------------------------------------
set physical [dict create]
foreach name [find_physical_only_masters] {
  dict set physical $name 1
}

set cells 0
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical [$master getName]]} { continue }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
}

set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($micron * $micron)}]

# A signal net with two pins or more and no wire is unrouted
set unrouted [list]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

set channel [open $report w]
puts $channel "== layout"
puts $channel [format "cells %d" $cells]
puts $channel [format "area_um2 %.1f" $area]
puts $channel [format "core_area_um2 %.1f" $core_area]
puts $channel [format "utilization_percent %.2f" [expr {100.0 * $area / $core_area}]]
puts $channel [format "unrouted_nets %d" [llength $unrouted]]
foreach name [lrange $unrouted 0 99] {
  puts $channel "unrouted $name"
}
close $channel

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
# For each corner and check, the worst path of each group and then every
# path with negative slack, one per endpoint
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report a]
    puts $channel "== worst $corner $check"
    close $channel
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -format summary -digits 4 >> $report

    set channel [open $report a]
    puts $channel "== failing $corner $check"
    close $channel
    report_checks -corner $corner -path_delay $delay -group_path_count 100000 \
      -endpoint_path_count 1 -slack_max 0 -format summary -digits 4 >> $report
  }
}

set channel [open $report a]
puts $channel "== end"
close $channel
