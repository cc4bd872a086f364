# Corner timing and wiring of the routed unit

# Write one line per figure
set figures_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set paths_file [file join $::env(REPORTS_DIR) 6_corner_paths.rpt]
set figures [open $figures_file w]
file delete -force $paths_file

# Count cells, macros and physical-only cells
set block [ord::get_db_block]
set cell_count 0
set macro_count 0
set physical_count 0
set cell_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    incr physical_count
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $figures "cells $cell_count"
puts $figures "cell_area [format %.1f $cell_area]"
puts $figures "macros $macro_count"
puts $figures "macro_area [format %.1f $macro_area]"
puts $figures "physical_cells $physical_count"

# Count signal nets that have pins to join and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted_nets $unrouted"

# Report the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $figures "slack $corner $check none"
      continue
    }
    set worst [lindex $paths 0]
    set slack [get_property $worst slack]
    set violations [llength [find_timing_paths -path_delay $delay \
      -scenes $corner -group_path_count 100000 -endpoint_path_count 1 \
      -slack_max 0]]
    puts $figures "slack $corner $check [format %.1f $slack] $violations"
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 >> $paths_file
  }
}
close $figures
puts "corner figures in $figures_file"
