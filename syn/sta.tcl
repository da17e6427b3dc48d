# Post-synthesis timing of a large build at the slow and fast corners
source [file join [file dirname [info script]] timing_checks.tcl]

foreach libs {SLOW_LIBS FAST_LIBS} {
  if {[llength $::env($libs)] == 0} {
    error "no libraries in $libs"
  }
}
define_corners slow fast
foreach lib $::env(SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(FAST_LIBS) {
  read_liberty -corner fast $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# The reset net has no buffer tree before placement and its fanout would swamp
# every path, so we time only data pins here. Layout times the reset as well.
set_false_path -from [get_ports i_rst_n]

# Constraint check
#
# A few flops hold a constant outside reset, so after synthesis their D pin is the reset alone (the
# rise and fall starts of nvr_dpwm are always odd, for one). The false path above leaves them
# without a check, and the endpoint check excepts them because the reset is their only start point.
set problems {}
if {[nvr::report_clocks]} {
  lappend problems "no clock"
}
nvr::read_written_constraints $::env(REPORT_DIR)/synth_constraints.sdc
if {[nvr::check_port_delays]} {
  lappend problems "ports without a minimum and a maximum delay"
}
if {[nvr::check_endpoints]} {
  lappend problems "untimed endpoints"
}
if {[nvr::check_timing_graph]} {
  lappend problems "unclocked registers, loops or unreachable generated clocks"
}

# Summary per corner
puts "cells [llength [get_cells *]]"
foreach corner {slow fast} {
  set figures {}
  foreach bound {max min} {
    set slack [sta::worst_slack -$bound -corner $corner]
    if {[nvr::untimed $slack]} {
      lappend figures none
      lappend problems "no $bound path at the $corner corner"
    } else {
      lappend figures [format %.1f $slack]
    }
  }
  set tns [sta::total_negative_slack -max -corner $corner]
  puts [format "corner %s setup %s hold %s tns %.1f" $corner {*}$figures $tns]
}

# Worst paths
report_checks -path_delay max -scenes slow -group_path_count 10 \
  -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay min -scenes fast -group_path_count 10 \
  -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay max -scenes slow -group_path_count 10 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $::env(REPORT_DIR)/setup_paths.rpt
report_checks -path_delay min -scenes fast -group_path_count 10 \
  -endpoint_path_count 1 -digits 1 > $::env(REPORT_DIR)/hold_paths.rpt

foreach problem $problems {
  puts "Error: $problem"
}
if {[llength $problems] > 0} {
  exit 1
}
puts "sta done"
