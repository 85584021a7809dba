# Layout figures for the run's table

# Count cells and macros, leaving out fill, taps and end caps
set gx_block [ord::get_db_block]
set gx_cells 0
set gx_macros 0
foreach gx_inst [$gx_block getInsts] {
  set gx_master [$gx_inst getMaster]
  if {[$gx_master isBlock]} {
    incr gx_macros
  } elseif {![$gx_master isFiller] && ![$gx_master isEndCap] &&
            [$gx_master getType] ne "CORE_WELLTAP"} {
    incr gx_cells
  }
}

# Count signal nets of two or more pins that have no wire
set gx_nets 0
set gx_unrouted 0
foreach gx_net [$gx_block getNets] {
  if {[$gx_net isSpecial] || [$gx_net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$gx_net getITerms]] + [llength [$gx_net getBTerms]] < 2} {
    continue
  }
  incr gx_nets
  if {[$gx_net getWire] eq "NULL"} {
    incr gx_unrouted
  }
}

# Write the counts and the worst slack of each check at each corner
set gx_report [open $::env(REPORTS_DIR)/6_figures.rpt w]
puts $gx_report "cells $gx_cells"
puts $gx_report "macros $gx_macros"
puts $gx_report "nets $gx_nets"
puts $gx_report "unrouted $gx_unrouted"
foreach gx_corner $::env(CORNERS) {
  puts $gx_report "setup $gx_corner [format %.2f [sta::worst_slack -corner $gx_corner -max]]"
  puts $gx_report "hold $gx_corner [format %.2f [sta::worst_slack -corner $gx_corner -min]]"
}
close $gx_report

# List the worst paths of each corner in the flow's log
foreach gx_corner $::env(CORNERS) {
  foreach gx_delay {max min} {
    report_checks -corner $gx_corner -path_delay $gx_delay -group_path_count 10 \
      -endpoint_path_count 1 -format end
  }
}
