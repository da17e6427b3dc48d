# Post-layout check of one layout against the sign-off rules
source [file join [file dirname [info script]] timing_checks.tcl]

foreach corner {WC BC} {
  if {[llength $::env(${corner}_LIBS)] == 0} {
    error "no $corner libraries"
  }
}
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(ODB)
read_sdc $::env(SDC)

# A SPEF read without a corner lands on the first corner only, so BC would be timed without
# wires. We read it into each corner.
foreach corner {WC BC} {
  read_spef -corner $corner $::env(SPEF)
}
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

# Constraints
nvr::report_clocks
nvr::read_written_constraints $::env(REPORT_DIR)/final_constraints.sdc
nvr::check_port_delays
nvr::check_endpoints
nvr::check_timing_graph

# Nets with two or more connections and no wire capacitance at a corner
set nets [get_nets *]
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  set bare 0
  foreach net $nets {
    if {[llength [get_pins -quiet -of_objects $net]] + [llength [sta::Net_ports $net]] < 2} {
      continue
    }
    if {[sta::Net_wire_capacitance $net $scene max] <= 0.0} {
      incr bare
    }
  }
  puts "parasitics $corner missing $bare"
}

# Slack per corner
foreach corner {WC BC} {
  set figures {}
  foreach bound {max min} {
    set slack [sta::worst_slack -$bound -corner $corner]
    if {[nvr::untimed $slack]} {
      lappend figures none
    } else {
      lappend figures [format %.1f $slack]
    }
  }
  puts "corner $corner setup [lindex $figures 0] hold [lindex $figures 1]"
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
