set report_path $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_path w]

# SLACK AT EACH CORNER
# The flow's own reports give the worst corner only.
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $report [format "slack %s setup %.1f hold %.1f" $corner $setup $hold]
}

# CELLS AND AREA
# Fillers, taps and decaps are left out, as the synthesis counts leave them out. The list of
# such masters comes from the flow's own utilities.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical [find_physical_only_masters]
set std_count 0
set std_area 0.0
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical [$master getName]] >= 0 } {
    continue
  }
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr std_count
    set std_area [expr { $std_area + $area }]
  }
}
puts $report [format "cells %d area %.1f" $std_count $std_area]
puts $report [format "macros %d area %.1f" $macro_count $macro_area]

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report [format "unrouted %d" $unrouted]
close $report
