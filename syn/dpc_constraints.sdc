# DPC timing constraints, ASAP7 in picoseconds
set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Data ports are registered at both ends of the block boundary. The throttle pin is
# asynchronous and enters through nvr_sync, so it has no delay and no timed path.
set in_ports [delete_from_list [all_inputs -no_clocks] [get_ports {i_clk i_throttle_n}]]
set out_ports [delete_from_list [all_outputs] [get_ports o_domain_clk*]]
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock $in_ports
set_input_delay -min [expr $clk_period * 0.05] -clock core_clock $in_ports
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock $out_ports
set_output_delay -min [expr $clk_period * 0.05] -clock core_clock $out_ports
set_false_path -from [get_ports i_throttle_n]

# Each domain clock leaves through an integrated clock gate, declared at the gate's output
set domain 0
foreach pin [get_pins -hierarchical *u_icg/GCLK] {
  create_generated_clock -name domain_clock_$domain -source [get_ports i_clk] -divide_by 1 $pin
  incr domain
}
if {$domain == 0} {
  error "no domain clock gate found"
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
