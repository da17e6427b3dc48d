# DPC timing constraints, ASAP7 in picoseconds
set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Data ports are registered at both ends of the block boundary
set async_port [get_ports i_throttle_n]
set in_ports [delete_from_list [all_inputs -no_clocks] [concat [get_ports i_clk] $async_port]]
set out_ports [delete_from_list [all_outputs] [get_ports o_domain_clk*]]
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock $in_ports
set_input_delay -min [expr $clk_period * 0.05] -clock core_clock $in_ports
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock $out_ports
set_output_delay -min [expr $clk_period * 0.05] -clock core_clock $out_ports

# The throttle pin is asynchronous and enters through nvr_sync. We bound the wire to the first
# synchronizer flop to one cycle, clock latency left out, and skip hold, because the pin has no
# timing to the clock. Its minimum and maximum input delays of zero only mark where that bound
# starts.
set_input_delay -max 0 -clock core_clock $async_port
set_input_delay -min 0 -clock core_clock $async_port
set_max_delay -ignore_clock_latency $clk_period -from $async_port
set_false_path -hold -from $async_port

# Each domain clock leaves through an integrated clock gate, declared at the gate's output. The
# domain clock outputs carry a clock, not data, so they get no output delay. OpenSTA would time
# an output delay on them from the gated clock's falling edge to the next core clock edge.
set domain 0
foreach pin [get_pins -hierarchical *u_icg/GCLK] {
  create_generated_clock -name domain_clock_$domain -source [get_ports i_clk] -divide_by 1 $pin
  incr domain
}
if {$domain == 0} {
  error "no domain clock gate found"
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports i_clk]]
