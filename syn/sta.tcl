# Post-synthesis timing of a large build at the slow and fast corners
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
check_setup -verbose -unconstrained_endpoints -loops -no_clock

# Summary per corner
puts "cells [llength [get_cells *]]"
foreach corner {slow fast} {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  set tns [sta::total_negative_slack -max -corner $corner]
  puts [format "corner %s setup %.1f hold %.1f tns %.1f" $corner $setup $hold $tns]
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
puts "sta done"
