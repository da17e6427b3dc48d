# Neckar-VR timing constraints, ASAP7 in picoseconds, for the top and for each unit
set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# The stage fault pins of the top are asynchronous and enter through nvr_sync. We bound the wire to
# the first synchronizer flop to one cycle, clock latency left out, and skip hold, because the
# pins have no timing to the clock. Their minimum and maximum input delays of zero only mark where
# that bound starts. nvr_prot has a port of the same name, which comes from the synchronizer and
# is timed like any other input.
set async_ports {}
if {[current_design] eq "nvr_top"} {
  set async_ports [get_ports i_stage_fault*]
}

# Port budgets
#
# Each port is given the time, as a fraction of the cycle, by which its signal arrives. An output
# is constrained to arrive by it and an input is timed from it, so the two units on a path between
# them share exactly one cycle. Unit outputs come from flops and arrive by 30%, apart from the
# ports below.
set in_ports [delete_from_list [all_inputs -no_clocks] [concat [get_ports i_clk] $async_ports]]
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock $in_ports
set_input_delay -min [expr $clk_period * 0.05] -clock core_clock $in_ports
set_output_delay -max [expr $clk_period * 0.70] -clock core_clock [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock core_clock [all_outputs]

# A few unit outputs are combinational from a unit input, so their paths cross three units and
# the three shares must add up to one cycle. nvr_ctrl passes the sample to o_target,
# o_soft_rising and o_slew_done in the hand-over cycle, and nvr_dpwm masks o_boundary with the
# rail state. The inputs behind them leave flops and arrive by 25%, which a flop output meets
# after the clock tree (about 300 ps in the unit layouts). nvr_ctrl then gets 20% for o_target
# and 30% for the other two, and nvr_dpwm 20% for o_boundary.
proc set_arrival {patterns fraction} {
  global clk_period
  foreach pattern $patterns {
    set inputs [get_ports -quiet $pattern -filter "direction == input"]
    set outputs [get_ports -quiet $pattern -filter "direction == output"]
    if {[llength $inputs] > 0} {
      set_input_delay -max [expr $clk_period * $fraction] -clock core_clock $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -max [expr $clk_period * (1.0 - $fraction)] -clock core_clock $outputs
    }
  }
}

set_arrival {?_vsample* ?_prot_state* ?_rail_state*} 0.25
set_arrival {?_target* ?_boundary*} 0.45
set_arrival {?_soft_rising* ?_slew_done*} 0.55

if {[llength $async_ports] > 0} {
  set_input_delay -max 0 -clock core_clock $async_ports
  set_input_delay -min 0 -clock core_clock $async_ports
  set_max_delay -ignore_clock_latency $clk_period -from $async_ports
  set_false_path -hold -from $async_ports
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports i_clk]]
