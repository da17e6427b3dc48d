# Neckar-VR timing constraints, ASAP7 in picoseconds, for the top and for each unit
set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Ports are registered at both ends of the block boundary
set in_ports [delete_from_list [all_inputs -no_clocks] [get_ports i_clk]]
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock $in_ports
set_input_delay -min [expr $clk_period * 0.05] -clock core_clock $in_ports
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock core_clock [all_outputs]

# Stage fault pins of the top are asynchronous and enter through nvr_sync. The
# units see them already synchronized, so they have no such port.
set fault_ports [get_ports -quiet i_stage_fault*]
if {[llength $fault_ports] > 0} {
  set_false_path -from $fault_ports
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
