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

// A rail at PHASE_MAX whose current lies above the add level and below the shed level. By the
// Load decisions such a current counts as above, and an add needs N below PHASE_MAX, so no enable
// of the rail may change and STATUS must read N and Nd at PHASE_MAX throughout.
localparam int HOLD_PERIOD = 600;
localparam int HOLD_PERIODS = 200;
localparam int HOLD_POLL_PERIODS = 10;

// The soft start ramps 3 mF at 1/32 code per cycle, which takes about 28 A on top of the load. The
// telemetry average (shift 4, once per boundary) keeps (15/16)^50 of that, about 1 A, after 50
// periods of run.
localparam int HOLD_SETTLE_PERIODS = 50;

// Enables of the watched rail at the ports, and their changes while watched
logic [NUM_PHASES-1:0] hold_mask = '0;
logic [NUM_PHASES-1:0] hold_enabled = '0;
logic hold_watch = 1'b0;
int hold_falls = 0;
int hold_rises = 0;
longint hold_first = -1;

always @(negedge clk) begin
  logic [NUM_PHASES-1:0] enabled;
  enabled = stage_en & hold_mask;
  if (hold_watch && enabled != hold_enabled) begin
    if ((hold_enabled & ~enabled) != '0) hold_falls++;
    if ((enabled & ~hold_enabled) != '0) hold_rises++;
    if (hold_first < 0) hold_first = u_trace.cycle;
    if (hold_falls + hold_rises <= 6)
      $display("enables of the watched rail 0x%03h at cycle %0d, were 0x%03h", enabled, u_trace.cycle, hold_enabled);
  end
  hold_enabled = enabled;
end

task automatic max_between_levels(input int rail, input int phase_max, input real add_amps, input real shed_amps,
                                  input real amps);
  string where;
  int add_level;
  int shed_level;
  int lowest;
  int highest;
  longint start;
  logic [31:0] status;
  logic [31:0] telemetry;
  logic [31:0] records[$];
  int current;
  int state;
  where = $sformatf("rail %0d at PHASE_MAX %0d and %0.0f A", rail, phase_max, amps);

  // Levels of the rail at N = PHASE_MAX, in current units
  add_level = phase_max * int'(add_amps * 16.0);
  shed_level = (phase_max - 1) * int'(shed_amps * 16.0);
  check(amps / AMP_PER_UNIT > real'(add_level) && amps / AMP_PER_UNIT < real'(shed_level),
        $sformatf("%s: the load does not lie between %0d and %0d current units", where, add_level, shed_level));

  // AUTO, WAKE 1, DEBOUNCE 2, PHASE_MIN 1 and the fast add off, the load there from EN
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(rail, HOLD_PERIOD, 1600, 32'h0800, 2000, 1200);
  wr(rail_reg(rail, RREG_PHASE_CTRL), (1 << 24) | (1 << 16) | (2 << 8) | (phase_max << 4) | 1);
  wr(rail_reg(rail, RREG_PHASE_LEVEL), (int'(shed_amps * 16.0) << 16) | int'(add_amps * 16.0));
  commit(rail);
  check(assigned_count(rail) == phase_max, $sformatf("%s: %0d phases assigned", where, assigned_count(rail)));
  u_plant.set_load(rail, amps, 0.0);
  enable_rail(rail);
  wait_state(rail, RAIL_RUN);

  hold_mask = rail_phases(rail);
  hold_enabled = stage_en & hold_mask;
  hold_falls = 0;
  hold_rises = 0;
  hold_first = -1;
  hold_watch = 1'b1;
  start = u_trace.cycle;
  check(hold_enabled == hold_mask, $sformatf("%s: enables 0x%03h at run entry, expected 0x%03h", where, hold_enabled,
                                             hold_mask));

  // Soft start activates every healthy phase up to PHASE_MAX. The premise comes from TELEM_I
  // (20.4), above the add level at every read and below the shed level once the charge current
  // of the soft start has left the average.
  lowest = 32'h7FFF_FFFF;
  highest = -lowest;
  while (u_trace.cycle < start + HOLD_PERIODS * HOLD_PERIOD) begin
    rd(rail_reg(rail, RREG_STATUS), status);
    check(status[2:0] == RAIL_RUN && status[5:4] == PROT_NORMAL,
          $sformatf("%s: state %0d prot %0d, expected run and normal", where, status[2:0], status[5:4]));
    check(int'(status[19:16]) == phase_max && int'(status[31:28]) == phase_max,
          $sformatf("%s: N %0d and Nd %0d, expected %0d", where, status[19:16], status[31:28], phase_max));
    rd(rail_reg(rail, RREG_TELEM_I), telemetry);
    current = int'(signed'(telemetry[23:0]));
    check(current > (add_level << 4), $sformatf("%s: TELEM_I %0.2f A, not above the add level %0.2f A", where,
                                                real'(current) * AMP_PER_UNIT / 16.0, real'(add_level) * AMP_PER_UNIT));
    if (u_trace.cycle >= start + HOLD_SETTLE_PERIODS * HOLD_PERIOD) begin
      check(current < (shed_level << 4), $sformatf("%s: TELEM_I %0.2f A, not below the shed level %0.2f A", where,
                                                   real'(current) * AMP_PER_UNIT / 16.0,
                                                   real'(shed_level) * AMP_PER_UNIT));
      if (current < lowest) lowest = current;
      if (current > highest) highest = current;
    end
    cycles(HOLD_POLL_PERIODS * HOLD_PERIOD);
  end
  hold_watch = 1'b0;

  check(hold_falls == 0 && hold_rises == 0,
        $sformatf("%s: %0d enable falls and %0d rises in %0d periods, the first at cycle %0d, expected none", where,
                  hold_falls, hold_rises, HOLD_PERIODS, hold_first));
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (hold_mask[p]) begin
      read_phase_state(p, state);
      check(state == PHASE_ACTIVE, $sformatf("%s: phase %0d state %0d at the end, expected active", where, p, state));
    end
  end
  read_log(records);
  check(records.size() == 0, $sformatf("%s: %0d fault records", where, records.size()));
  $display("%s: %0d enable falls and %0d rises over %0d cycles from run entry, TELEM_I %0.2f to %0.2f A after %0d periods",
           where, hold_falls, hold_rises, u_trace.cycle - start, real'(lowest) * AMP_PER_UNIT / 16.0,
           real'(highest) * AMP_PER_UNIT / 16.0, HOLD_SETTLE_PERIODS);
endtask

// Small build 30 A and 50 A per phase at 135 A, levels 120 A and 150 A. Large build rail 1,
// 30 A and 45 A at 202 A, levels 180 A and 225 A.
task automatic test_phase_max_between_levels();
  if (NUM_RAILS > 1) max_between_levels(1, 6, 30.0, 45.0, 202.0);
  else max_between_levels(0, 4, 30.0, 50.0, 135.0);
endtask
