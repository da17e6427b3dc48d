# Post-layout check of one unit: cells, area, slack per corner, unrouted nets
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(ODB)
read_sdc $::env(SDC)
read_spef $::env(SPEF)
set_propagated_clock [all_clocks]

# Standard cells and their area, fill and tap cells left out
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts [format "cells %d" $cells]
puts [format "area %.1f" $area]

foreach corner {WC BC} {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted $unrouted"

report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $::env(REPORT_DIR)/setup_paths.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $::env(REPORT_DIR)/hold_paths.rpt
puts "check done"
