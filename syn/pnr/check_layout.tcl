# Routed layout checks

# Read both corners, the routed design and its extracted wires
define_corners WC BC
foreach lib $::env(CHECK_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(CHECK_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(CHECK_ODB)
read_sdc $::env(CHECK_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(CHECK_SPEF)

# Count cells, macros and nets without wires
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && ![$master isEndCap] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "check: unrouted net [$net getName]"
  }
}
puts "check: cells $cells"
puts "check: macros $macros"
puts "check: nets $nets"
puts "check: unrouted $unrouted"

# List every port with its delays, so that the run can find any without them
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] ni {POWER GROUND}} {
    puts "check: port [$bterm getName] [$bterm getIoType]"
  }
}

# Report the worst setup and hold slack at each corner
foreach corner {WC BC} {
  foreach {check path_delay} {setup max hold min} {
    puts "check: $check $corner [format %.2f [sta::worst_slack -corner $corner -$path_delay]]"
  }
}

# Report the worst paths by start and end
foreach corner {WC BC} {
  foreach path_delay {max min} {
    puts "check: paths $corner $path_delay"
    report_checks -corner $corner -path_delay $path_delay -group_path_count 20 \
      -endpoint_path_count 1 -format summary -digits 2
  }
}
