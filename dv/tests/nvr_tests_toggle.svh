// Driving count alternating between two neighbouring phase levels

// The shed level lies above the add level on purpose. A rail current between n * ADD_LEVEL and
// n * SHED_LEVEL then adds a phase at n and sheds it again at n + 1, at every boundary that the
// debounce lets through.
localparam int TOGGLE_PERIOD = 300;
localparam int TOGGLE_ADD_LEVEL = 334;
localparam int TOGGLE_SHED_LEVEL = 400;
localparam int TOGGLE_PERIODS = 100;
localparam int TOGGLE_MIN_CHANGES = 40;
localparam int TOGGLE_LOW_CODE = 1552;
localparam int TOGGLE_HIGH_CODE = 1648;
localparam real TOGGLE_RAMP = 0.01;
localparam int TOGGLE_STEP_PERIODS = 3;
localparam real TOGGLE_STEPS[8] = '{3.0, -2.0, 4.0, -4.0, 1.0, -3.0, 2.0, 0.0};
localparam real TOGGLE_STEP_MAX = 4.0;

// WAKE 0, DEBOUNCE 1 and PHASE_MIN 1
function automatic int toggle_phase_ctrl(input logic automatic_mode, input int maximum);
  return (int'(automatic_mode) << 24) | (1 << 8) | (maximum << 4) | 1;
endfunction

// Enabled phases of rail 0 at the ports, and their changes while counted
int toggle_enabled = 0;
int toggle_low = 0;
logic toggle_counting = 1'b0;
int toggle_changes = 0;
int toggle_strays = 0;

always @(negedge clk) begin
  int enabled;
  enabled = $countones(stage_en & rail_phases(0));
  if (toggle_counting && enabled != toggle_enabled) begin
    toggle_changes++;
    if (enabled != toggle_low && enabled != toggle_low + 1) begin
      toggle_strays++;
      if (toggle_strays <= 10)
        $display("ERROR %0d phases enabled at cycle %0d, expected %0d or %0d", enabled, u_trace.cycle, toggle_low,
                 toggle_low + 1);
    end
  end
  toggle_enabled = enabled;
end

// The load and its largest step must lie where n adds and n + 1 sheds, in current units
function automatic void toggle_check_levels(input int low, input real amps);
  real lowest;
  real highest;
  real ceiling;
  lowest = (amps - TOGGLE_STEP_MAX) / AMP_PER_UNIT;
  highest = (amps + TOGGLE_STEP_MAX) / AMP_PER_UNIT;
  ceiling = real'(lower((low + 1) * TOGGLE_ADD_LEVEL, low * TOGGLE_SHED_LEVEL));
  check(lowest > real'(low * TOGGLE_ADD_LEVEL) && highest < ceiling,
        $sformatf("%0.0f A plus or minus %0.0f A does not lie between %0d and %0.0f current units", amps,
                  TOGGLE_STEP_MAX, low * TOGGLE_ADD_LEVEL, ceiling));
endfunction

task automatic toggle_stretch(input string where, input real amps, input logic moving);
  toggle_changes = 0;
  toggle_strays = 0;
  toggle_counting = 1'b1;
  for (int k = 0; k < TOGGLE_PERIODS / TOGGLE_STEP_PERIODS; k++) begin
    if (moving) u_plant.set_load(0, amps + TOGGLE_STEPS[k%8], 0.0);
    cycles(TOGGLE_STEP_PERIODS * TOGGLE_PERIOD);
  end
  cycles((TOGGLE_PERIODS % TOGGLE_STEP_PERIODS) * TOGGLE_PERIOD);
  toggle_counting = 1'b0;
  u_plant.set_load(0, amps, 0.0);

  $display("%s: %0d changes of the driving count between %0d and %0d phases, output between %0.4f and %0.4f V",
           where, toggle_changes, toggle_low, toggle_low + 1, fast_lowest, fast_highest);
  check(toggle_strays == 0, $sformatf("%s: %0d changes left %0d and %0d phases", where, toggle_strays, toggle_low,
                                      toggle_low + 1));
  check(toggle_changes >= TOGGLE_MIN_CHANGES,
        $sformatf("%s: %0d changes of the driving count in %0d periods, expected at least %0d", where,
                  toggle_changes, TOGGLE_PERIODS, TOGGLE_MIN_CHANGES));
endtask

// From reset, the lower count of the pair drives through the soft start with AUTO clear. Once
// the load is in place and the output has settled, AUTO comes on with PHASE_MAX of every phase of
// the build, and the count toggles, first at a constant load and then at one that moves every few
// periods. We enter the pair from below. A shed from a settled rail removes a phase that carries
// its full share, and the rail current stays short of that share until the loop catches up, which
// is far enough below the add level to shed again. A settled twelve-phase rail at 240 A cascades
// down to six phases that way.
task automatic toggle_case(input int low, input real amps);
  string where;
  int taken;
  int waited;
  where = $sformatf("%0d and %0d phases at %0.0f A", low, low + 1, amps);
  toggle_low = low;
  toggle_check_levels(low, amps);

  // Rail at 2 MHz with the fast add off
  fast_rail_setup(1800, 1300, WINDOW_SLEW);
  wr(rail_reg(0, RREG_PHASE_CTRL), toggle_phase_ctrl(1'b0, low));
  wr(rail_reg(0, RREG_PHASE_LEVEL), (TOGGLE_SHED_LEVEL << 16) | TOGGLE_ADD_LEVEL);
  wr(rail_reg(0, RREG_FAST_ADD), 0);
  commit(0);

  // Soft start at light load, then the ramp
  u_plant.set_load(0, FAST_LIGHT, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  u_plant.set_load(0, amps, TOGGLE_RAMP);
  cycles(int'((amps - FAST_LIGHT) / TOGGLE_RAMP));
  settle_to_target(0, 60000, where, taken);

  // The 3% window holds from before the first add
  check(toggle_enabled == low, $sformatf("%s: %0d phases enabled before AUTO, expected %0d", where, toggle_enabled,
                                         low));
  window(0, TOGGLE_LOW_CODE, TOGGLE_HIGH_CODE);
  fast_watch_start();
  add_shed_monitor(rail_phases(0), TOGGLE_PERIOD);
  wr(rail_reg(0, RREG_PHASE_CTRL), toggle_phase_ctrl(1'b1, NUM_PHASES));
  commit(0);

  waited = 0;
  while (toggle_enabled == low && waited < 4 * TOGGLE_PERIOD) begin
    @(posedge clk);
    waited++;
  end
  check(toggle_enabled == low + 1, $sformatf("%s: %0d phases enabled %0d cycles after AUTO, expected %0d", where,
                                             toggle_enabled, waited, low + 1));
  if (toggle_enabled == low + 1) begin
    toggle_stretch({where, ", constant load"}, amps, 1'b0);
    fast_watch_start();
    toggle_stretch({where, ", load moving"}, amps, 1'b1);
  end

  fast_watch = 1'b0;
  window_off(0);
  add_shed_monitor_off(rail_phases(0));
  expect_no_fault(where);
endtask

task automatic test_phase_level_toggle();
  if (NUM_PHASES == 12) begin
    toggle_case(11, 240.0);
    toggle_case(5, 115.0);
  end else begin
    toggle_case(3, 69.0);
  end
endtask
