// Sharing, shedding and phase-loss tests

// Balance settings: KP gives about 5 mOhm of virtual resistance, KI settles the rest
localparam int SHARE_KP = 64;
localparam int SHARE_KI = 4;
localparam int SHARE_BOUND = 64;

function automatic int share_word(input logic enable);
  return (32'(enable) << 28) | (SHARE_BOUND << 16) | (SHARE_KI << 8) | SHARE_KP;
endfunction

// Use case 2: every active phase within 3% of rating of the rail mean after 200 periods
task automatic sharing(input int period, input int levels);
  real mean[NUM_PHASES];
  real rail_mean;
  real worst;
  real load;
  apply_reset();
  for (int p = 0; p < NUM_PHASES; p++) begin
    iadc_interval[p] = (p % 2 == 0) ? 10 : 16;
    iadc_latency[p] = 3;
  end
  setup_phases(3);
  setup_map('1, '0);
  setup_rail(0, period);
  u_plant.set_load(0, 0.25 * PHASE_RATING * NUM_PHASES, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);

  for (int level = 0; level < levels; level++) begin
    load = PHASE_RATING * NUM_PHASES * (levels == 1 ? 1.0 : 0.25 + 0.75 * real'(level) / real'(levels - 1));

    // Sharing off while the load moves, then on from zero trims
    wr(rail_reg(0, RREG_SHARE), share_word(1'b0));
    commit(0);
    u_plant.set_load(0, load, 0.005);
    cycles(int'(load / 0.005) + 20 * period);
    wr(rail_reg(0, RREG_SHARE), share_word(1'b1));
    commit(0);
    cycles(200 * period);

    // A faulted rail shares perfectly at zero current, so it must be in run around the average
    expect_state(0, RAIL_RUN, PROT_NORMAL, $sformatf("load %0.0f A, before the current average", load));
    measure_currents(10 * period, mean);
    expect_state(0, RAIL_RUN, PROT_NORMAL, $sformatf("load %0.0f A, after the current average", load));
    rail_mean = 0.0;
    for (int p = 0; p < NUM_PHASES; p++) rail_mean += mean[p];
    rail_mean /= real'(NUM_PHASES);
    worst = 0.0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      real error;
      error = (mean[p] - rail_mean) / PHASE_RATING;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      check(error <= 0.03, $sformatf("load %0.0f A, phase %0d averages %0.2f A against the rail mean %0.2f A", load, p,
                                     mean[p], rail_mean));
    end
    $display("sharing P %0d load %0.0f A: worst phase %0.2f%% of rating from the mean", period, load, 100.0 * worst);
  end
endtask

task automatic test_sharing_400k();
  sharing(1500, 2);
endtask

task automatic test_sharing_1m();
  sharing(600, 3);
endtask

task automatic test_sharing_2m();
  sharing(300, 3);
endtask

// Use case 5: the phase count follows the hysteresis on a ramp down and back up
task automatic expect_count(input int rail, input int expected, input string where);
  int count;
  read_active_count(rail, count);
  check(count == expected, $sformatf("%s: active count %0d, expected %0d", where, count, expected));
endtask

task automatic test_shedding_ramp();
  localparam real ADD_AMPS = 30.0;
  localparam real SHED_AMPS = 20.0;
  real levels[5] = '{170.0, 50.0, 10.0, 100.0, 170.0};
  int expected[5] = '{6, 3, 1, 4, 6};
  logic [NUM_PHASES-1:0] mask;
  mask = '0;
  for (int p = 0; p < 6; p++) mask[p] = 1'b1;

  apply_reset();
  setup_phases();
  setup_map(mask, '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_PHASE_LEVEL), (int'(SHED_AMPS * 16.0) << 16) | int'(ADD_AMPS * 16.0));
  wr(rail_reg(0, RREG_PHASE_CTRL), (1 << 24) | (4 << 16) | (32 << 8) | (6 << 4) | 1);
  commit(0);
  u_plant.set_load(0, levels[0], 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  add_shed_monitor(mask, 600);
  window(0, 1440, 1760);

  // Slow ramps up, because each add waits DEBOUNCE periods
  for (int k = 0; k < 5; k++) begin
    real slope;
    real step;
    step = (k == 0) ? 0.0 : levels[k] - levels[k-1];
    slope = (step > 0.0) ? 0.001 : 0.004;
    u_plant.set_load(0, levels[k], slope);
    cycles(int'((step > 0.0 ? step : -step) / slope));
    cycles(100000);
    expect_count(0, expected[k], $sformatf("load %0.0f A", levels[k]));
  end
  window_off(0);
endtask

// Use case 3: a phase lost at several points of its period
// Slots in phase order, step(N) apart, the last slot closing the period. Rising edges
// move with the width of each pulse, so two counts of slack are allowed.
task automatic check_reinterleaved(input logic [NUM_PHASES-1:0] mask, input int period);
  int count;
  int rise[NUM_PHASES];
  int order[$];
  longint start;
  int step;
  count = $countones(mask);
  step = (period * int'(recip(4'(count)))) >> 16;
  for (int p = 0; p < NUM_PHASES; p++) rise[p] = -1;
  start = u_trace.cycle;
  while (u_trace.cycle < start + period) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PHASES; p++)
      if (mask[p] && pwm_high[p] && !u_trace.high_q[p] && rise[p] < 0) rise[p] = int'(u_trace.cycle - start);
  end
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      check(rise[p] >= 0, $sformatf("phase %0d gave no pulse in one period", p));
      order.push_back(p);
    end
  end
  for (int k = 0; k < order.size(); k++) begin
    int gap;
    int expected;
    gap = (rise[order[(k + 1) % order.size()]] - rise[order[k]] + 2 * period) % period;
    expected = (k == order.size() - 1) ? period - (count - 1) * step : step;
    check(gap >= expected - 2 && gap <= expected + 2,
          $sformatf("phase %0d to phase %0d rising edges %0d apart, expected %0d", order[k],
                    order[(k + 1) % order.size()], gap, expected));
  end
endtask

task automatic check_no_isolation(input logic [NUM_PHASES-1:0] mask, input string where);
  logic [31:0] data;
  expect_state(0, RAIL_RUN, PROT_NORMAL, where);
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      rd(phase_reg(p, PREG_STATUS), data);
      check(data[2:0] != PHASE_ISOLATED, $sformatf("%s: phase %0d isolated with cause %0d", where, p, data[7:4]));
    end
  end
endtask

task automatic phase_loss(input int period, input logic dead, input int forced_code, input int point);
  int victim;
  logic [NUM_PHASES-1:0] mask;
  logic [NUM_PHASES-1:0] rest;
  longint injected;
  logic off_seen;
  logic [31:0] data;
  victim = 2;
  mask = '0;
  for (int p = 0; p < 6 && p < NUM_PHASES; p++) mask[p] = 1'b1;
  rest = mask;
  rest[victim] = 1'b0;

  // At 400 kHz every phase is assigned (S = 12) with six active, for a better loop margin
  apply_reset();
  setup_phases();
  setup_map(period == 1500 ? '1 : mask, '0);
  setup_rail(0, period, 1600, 1748, 1800, 1000);
  if (period == 1500) begin
    wr(rail_reg(0, RREG_PHASE_CTRL), (4 << 16) | (4 << 8) | (6 << 4) | 1);
    commit(0);
  end
  wr(REG_DEAD_CFG, (20 << 16) | 10);
  u_plant.set_load(0, 60.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(60000);
  check_no_isolation(mask, "before the failure");
  window(0, 1480, 1720);

  // Failure at the chosen point of the period
  wait_grid(0, point * period / 4);
  injected = u_trace.cycle;
  if (dead) begin
    u_plant.dead[victim] = 1'b1;
    iadc_forced[victim] = forced_code;
  end else begin
    u_plant.fault_flag[victim] = 1'b1;
  end

  // Off within two periods
  off_seen = 1'b0;
  while (u_trace.cycle < injected + 2 * period) begin
    @(posedge clk);
    if (!pwm_high[victim] && !pwm_low[victim] && !stage_en[victim]) begin
      off_seen = 1'b1;
      break;
    end
  end
  check(off_seen, $sformatf("phase %0d still driven two periods after the failure", victim));

  // The rest re-interleaved within four periods
  while (u_trace.cycle < injected + 4 * period) @(posedge clk);
  check_reinterleaved(rest, period);

  // No drive until software clears the isolation, after the cause has gone
  u_plant.dead[victim] = 1'b0;
  u_plant.fault_flag[victim] = 1'b0;
  iadc_forced[victim] = -1;
  for (int k = 0; k < 10 * period; k++) begin
    @(posedge clk);
    if (pwm_high[victim] || pwm_low[victim] || stage_en[victim]) begin
      check(0, $sformatf("isolated phase %0d drives before it is cleared", victim));
      break;
    end
  end
  rd(phase_reg(victim, PREG_STATUS), data);
  check(data[2:0] == PHASE_ISOLATED, $sformatf("phase %0d state %0d, expected isolated", victim, data[2:0]));
  check(data[7:4] == (dead ? FAULT_DEAD : FAULT_STAGE), $sformatf("isolation cause %0d", data[7:4]));
  wr(REG_PHASE_ISO, 1 << victim);
  cycles(10);
  rd(phase_reg(victim, PREG_STATUS), data);
  check(data[2:0] == PHASE_OFF, $sformatf("phase %0d state %0d after the clear, expected off", victim, data[2:0]));
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the phase loss");
endtask

task automatic test_phase_loss_stage_fault();
  for (int point = 0; point < 4; point++) phase_loss(600, 1'b0, -1, point);
endtask

task automatic test_phase_loss_dead_phase();
  for (int point = 0; point < 3; point++) begin
    phase_loss(1500, 1'b1, -1, point);
    phase_loss(300, 1'b1, -1, point);
  end
endtask

task automatic test_dead_phase_code_zero();
  phase_loss(600, 1'b1, 0, 1);
  phase_loss(600, 1'b1, 0, 3);
endtask

// Continuous check that rail 0 always has a phase with its enable high, while the test expects
// it to keep running
logic watch_no_phase = 1'b0;
always @(posedge clk) begin
  if (watch_no_phase && rst_n && (stage_en & rail_phases(0)) == '0) begin
    errors++;
    $display("ERROR rail 0 has no enabled phase at cycle %0d", u_trace.cycle);
  end
end

// Design review: shed and isolation meeting on a two-phase rail. The stage fault is raised
// at an offset from the boundary that sheds phase 1; isolation follows it by up to four
// cycles and the shed a few cycles after the boundary, so offsets around -4 make them meet.
task automatic shed_and_isolate(input logic during_pulse, input int offset);
  logic [NUM_PHASES-1:0] mask;
  mask = 12'b11;
  apply_reset();
  setup_phases();
  setup_map(NUM_PHASES'(mask), '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_PHASE_LEVEL), (int'(20.0 * 16.0) << 16) | int'(60.0 * 16.0));
  commit(0);
  u_plant.set_load(0, 5.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);
  watch_no_phase = 1'b1;

  // Auto on at a known boundary, the shed comes DEBOUNCE boundaries later
  wr(rail_reg(0, RREG_PHASE_CTRL), (1 << 24) | (4 << 16) | (4 << 8) | (2 << 4) | 1);
  commit(0);
  add_shed_monitor(NUM_PHASES'(mask), 600);
  if (!during_pulse) begin
    repeat (4) wait_boundary(0);
    if (offset >= 0) begin
      wait_boundary(0);
      wait_grid(0, offset);
    end else begin
      wait_grid(0, 600 + offset);
    end
    u_plant.fault_flag[0] = 1'b1;
  end else begin
    int state;
    state = PHASE_OFF;
    for (int k = 0; k < 2000 && state != PHASE_SHED; k++) read_phase_state(1, state);
    check(state == PHASE_SHED, "phase 1 never seen shedding");
    u_plant.fault_flag[0] = 1'b1;
  end
  cycles(6000);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "with phase 1 healthy");
  expect_count(0, 1, "phase 1 alone");
  watch_no_phase = 1'b0;
  add_shed_monitor_off(NUM_PHASES'(mask));
  u_plant.fault_flag[0] = 1'b0;
endtask

task automatic test_shed_and_isolate_same_cycle();
  for (int offset = -6; offset <= 2; offset++) shed_and_isolate(1'b0, offset);
  shed_and_isolate(1'b1, 0);
endtask

// Hiccup restart with the only phase isolated latches off
task automatic read_log(output logic [31:0] records[$]);
  logic [31:0] data;
  records.delete();
  for (int k = 0; k < 20; k++) begin
    rd(REG_FAULT_LOG, data);
    if (data == 0) break;
    records.push_back(data);
  end
endtask

function automatic logic has_record(input logic [31:0] records[$], input int code, input int rail, input int phase);
  foreach (records[k]) begin
    if (records[k][LOG_VALID_BIT] && int'(records[k][27:24]) == code && int'(records[k][LOG_RAIL_BIT]) == rail &&
        (phase < 0 || int'(records[k][19:16]) == phase))
      return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_hiccup_only_phase_isolated();
  logic [31:0] records[$];
  logic [31:0] data;
  apply_reset();
  setup_phases();
  setup_map(NUM_PHASES'(1), '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_HICCUP), 2);
  u_plant.set_load(0, 5.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  cycles(3000);
  u_plant.fault_flag[0] = 1'b1;
  cycles(20);
  check(!pwm_high[0] && !pwm_low[0] && !stage_en[0], "phase 0 not off after its stage fault");
  cycles(2 * 2048 + 2000);
  rd(rail_reg(0, RREG_STATUS), data);
  check(data[5:4] == PROT_LATCHED, $sformatf("prot state %0d, expected latched", data[5:4]));
  check(stage_en == '0 && pwm_high == '0, "drive after the latch");
  read_log(records);
  check(has_record(records, FAULT_STAGE, 0, 0), "no stage-fault record of phase 0");
  check(has_record(records, FAULT_NO_PHASE, 0, -1), "no no-phase record of rail 0");
  check(has_record(records, FAULT_RETRY_LIMIT, 0, -1), "no retry-limit record of rail 0");
  u_plant.fault_flag[0] = 1'b0;
endtask

// Requirement case: the last active phase faults while healthy reserves wait
task automatic test_last_phase_fault_replaced();
  logic [NUM_PHASES-1:0] mask;
  int state;
  mask = '0;
  for (int p = 0; p < 4; p++) mask[p] = 1'b1;
  apply_reset();
  setup_phases();
  setup_map(mask, '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_PHASE_CTRL), (4 << 16) | (4 << 8) | (1 << 4) | 1);
  commit(0);
  u_plant.set_load(0, 8.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  expect_count(0, 1, "before the fault");
  add_shed_monitor(mask, 600);
  watch_no_phase = 1'b1;
  window(0, 1450, 1750);
  u_plant.fault_flag[0] = 1'b1;
  cycles(8000);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the last phase faulted");
  read_phase_state(1, state);
  check(state == PHASE_ACTIVE, $sformatf("phase 1 state %0d, expected it added", state));
  expect_count(0, 1, "after the replacement");
  window_off(0);
  watch_no_phase = 1'b0;
  u_plant.fault_flag[0] = 1'b0;
endtask

// Requirement case: shedding while the target slews
task automatic test_shed_during_slew();
  logic [NUM_PHASES-1:0] mask;
  logic [31:0] status;
  mask = '0;
  for (int p = 0; p < 6; p++) mask[p] = 1'b1;
  apply_reset();
  setup_phases();
  setup_map(mask, '0);
  setup_rail(0);
  u_plant.set_load(0, 50.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  add_shed_monitor(mask, 600);
  window(0, 1500, 1800);

  // Three sheds are due at 50 A, eight periods apart, while the slew takes about 36 periods
  wr(rail_reg(0, RREG_PHASE_LEVEL), (int'(20.0 * 16.0) << 16) | int'(30.0 * 16.0));
  wr(rail_reg(0, RREG_PHASE_CTRL), (1 << 24) | (4 << 16) | (8 << 8) | (6 << 4) | 1);
  wr(rail_reg(0, RREG_VTARGET), 1700);
  wr(rail_reg(0, RREG_SLEW), 300);
  wr(rail_reg(0, RREG_OV), (1800 << 16) | 1900);
  commit(0);
  cycles(10000);
  rd(rail_reg(0, RREG_STATUS), status);
  check(status[19:16] < 6 && !status[STATUS_SLEW_DONE_BIT], $sformatf("count %0d, slew done %0d, no shed during the slew",
                                                                      status[19:16], status[STATUS_SLEW_DONE_BIT]));
  wait_status(0, STATUS_SLEW_DONE_BIT, 1, 1, 60000, "slew done");
  cycles(40000);
  expect_count(0, 3, "after the slew at 50 A");
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the slew");
  window_off(0);
endtask
