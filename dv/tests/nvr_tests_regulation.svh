// Pre-biased soft start, clipping recovery, crowbar with a silent ADC, phase add after shedding

// Low-side drive of the watched phases, first cycle seen
logic low_watch = 1'b0;
logic [NUM_PHASES-1:0] low_watch_mask = '0;
longint low_first = -1;

always @(posedge clk) begin
  if (!rst_n || !low_watch) low_first = -1;
  else if ((pwm_low & low_watch_mask) != '0 && low_first < 0) low_first = u_trace.cycle;
end

// Soft start of rail 0 up to run, polled on STATUS. A low side seen before the last read that
// still showed soft start lies in a period that began in soft start, which must not sink.
task automatic soft_start_without_sink(input int limit, output int length, output logic reached);
  int state;
  int prot;
  longint start;
  longint last_soft;
  start = u_trace.cycle;
  last_soft = start;
  reached = 1'b0;
  low_watch_mask = rail_phases(0);
  low_watch = 1'b1;
  while (u_trace.cycle < start + limit) begin
    read_rail_state(0, state, prot);
    if (state == RAIL_RUN) begin
      reached = 1'b1;
      break;
    end
    if (state != RAIL_SOFT_START || prot != PROT_NORMAL) break;
    last_soft = u_trace.cycle - 2;
    cycles(40);
  end
  check(low_first < 0 || low_first >= last_soft,
        $sformatf("low side driven at cycle %0d in a soft start that lasted at least to cycle %0d", low_first, last_soft));
  low_watch = 1'b0;
  length = int'(last_soft - start);
endtask

// Soft start length from the specification: T starts at the first trimmed sample and slews to
// the target at SLEW codes per 65536 cycles
function automatic int expected_soft_start(input int from_code, input int to_code, input int slew);
  int distance;
  distance = to_code > from_code ? to_code - from_code : from_code - to_code;
  return int'((longint'(distance) << 16) / slew);
endfunction

// Output pre-charged to a fraction of the 0.8 V target, no load during the soft start. The
// output may fall by 10 mV at most (20 codes) before regulation, which covers the ADC step and
// the ripple of the first pulses.
localparam int PREBIAS_SAG = 20;
localparam int PREBIAS_SLEW = 1748;

task automatic prebias_start(input real fraction);
  real volts;
  int code;
  int length;
  int expected;
  int taken;
  logic reached;
  volts = fraction * 0.8;
  code = volt_code(volts);
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  u_plant.set_load(0, 0.0, 0.0);
  u_plant.precharge(0, volts);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  window(0, code - PREBIAS_SAG, 1800);
  enable_rail(0);

  expected = expected_soft_start(code, 1600, PREBIAS_SLEW);
  soft_start_without_sink(expected + 20000, length, reached);
  check(reached, $sformatf("pre-charge %0.3f V: run not reached", volts));
  check(!irq, $sformatf("pre-charge %0.3f V: rail fault in the soft start", volts));
  check(length >= expected - 1000 && length <= expected + 1000,
        $sformatf("pre-charge %0.3f V: soft start of %0d cycles, expected %0d from the pre-charge", volts, length, expected));
  $display("pre-charge %0.3f V: soft start %0d cycles, expected %0d, lowest output %0.4f V", volts, length, expected,
           vout_min[0]);
  window_off(0);

  // Regulation from there on, and a load step to a quarter of the rating
  settle_to_target(0, 60000, $sformatf("after the soft start from %0.3f V", volts), taken);
  window(0, 1300, 1800);
  u_plant.set_load(0, 0.25 * PHASE_RATING * NUM_PHASES, 0.0);
  settle_to_target(0, 60000, "after a step to 25% of the rating", taken);
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the pre-biased start");
endtask

task automatic test_prebias_start_30();
  prebias_start(0.3);
endtask

task automatic test_prebias_start_90();
  prebias_start(0.9);
endtask

// Pre-charge between the target and OV without load: no fault, and the target slews down from
// the pre-charge. A ramp down is a normal soft start that sinks at the rate T sets, so the output
// must follow it.
task automatic test_prebias_above_target();
  int code;
  int expected;
  int taken;
  longint start;
  code = 1700;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  u_plant.set_load(0, 0.0, 0.0);
  u_plant.precharge(0, real'(code) * VOLT_PER_CODE);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  window(0, 1300, 1800);
  enable_rail(0);
  start = u_trace.cycle;
  expected = expected_soft_start(code, 1600, PREBIAS_SLEW);
  wait_state(0, RAIL_RUN, expected + 20000);
  check(!irq, "pre-charge above the target: rail fault");
  check(u_trace.cycle - start >= expected - 1000 && u_trace.cycle - start <= expected + 1000,
        $sformatf("pre-charge 1700 codes: run after %0d cycles, expected %0d", u_trace.cycle - start, expected));
  settle_to_target(0, 60000, "after the soft start from above the target", taken);
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "pre-charge above the target");
endtask

// Pre-charge above OV: the first sample trips OV, the crowbar pulls the output to the release
// code, and the hiccup restart into the charged output reaches run
task automatic test_prebias_above_ov();
  logic [31:0] records[$];
  logic [31:0] data;
  int samples;
  int taken;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_HICCUP), 4);
  u_plant.set_load(0, 0.0, 0.0);
  u_plant.precharge(0, 1840.0 * VOLT_PER_CODE);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  enable_rail(0);

  samples = 0;
  for (int k = 0; k < 2000 && !irq; k++) begin
    @(posedge clk);
    if (vadc_valid[0]) samples++;
  end
  check(irq && samples == 1, $sformatf("OV after %0d samples, expected on the first", samples));
  rd(rail_reg(0, RREG_FAULT_STATUS), data);
  check(data[3:0] == FAULT_OV, $sformatf("last fault %0d, expected OV", data[3:0]));

  // The restart finds the output near the release code, above the target, so it slews down
  wait_restarts(1, 4096 + 4000);
  wr(REG_IRQ_STATUS, 1 << IRQ_RAIL_FAULT_LSB);
  wait_state(0, RAIL_RUN, 60000);
  check(!irq, "rail fault after the hiccup restart");
  settle_to_target(0, 60000, "after the restart", taken);
  read_log(records);
  check(records.size() == 1 && count_records(records, FAULT_OV) == 1,
        $sformatf("%0d records, expected the OV alone", records.size()));
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the restart");
endtask

// Hiccup restart from a charged output: one OV sample, and a crowbar held down to a release code
// of 1560, so the restart begins below the target. Its soft start must neither sink nor trip.
task automatic test_prebias_hiccup_restart();
  logic [31:0] records[$];
  real charged;
  int length;
  int taken;
  logic reached;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_HICCUP), 4);
  wr(rail_reg(0, RREG_OV), (1560 << 16) | 1800);
  commit(0);
  u_plant.set_load(0, 0.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();

  answer_codes(0, 1850, 1);
  wait_restarts(1, 4096 + 4000);
  charged = u_plant.vout[0];
  $display("restart with the output at %0.4f V", charged);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  window(0, volt_code(charged) - PREBIAS_SAG, 1800);
  soft_start_without_sink(60000, length, reached);
  check(reached && !irq, "no run after the hiccup restart");
  window_off(0);
  settle_to_target(0, 60000, "after the hiccup restart", taken);
  read_log(records);
  check(records.size() == 1 && count_records(records, FAULT_OV) == 1,
        $sformatf("%0d records, expected the OV alone", records.size()));
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the restart");
endtask

// Current ADC clipping on every phase of the rail, then recovery all at once or phase by phase
// spread over a third of a period. Averages hold while clipped and nothing is isolated.
task automatic clip_recovery(input int code, input logic staggered);
  logic [31:0] data;
  logic [NUM_PHASES-1:0] mask;
  real mean[NUM_PHASES];
  int held[NUM_PHASES];
  int order[$];
  string label;
  label = $sformatf("code %0d %s", code, staggered ? "staggered" : "at once");
  mask = rail_phases(0);
  for (int p = 0; p < NUM_PHASES; p++) if (mask[p]) order.push_back(p);

  measure_currents(1200, mean);
  for (int p = 0; p < NUM_PHASES; p++) if (mask[p]) iadc_forced[p] = code;
  cycles(2 * 600 + 100);
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      rd(phase_reg(p, PREG_CURRENT), data);
      held[p] = int'(signed'(data[15:0]));
      check(magnitude(real'(held[p]) / 16.0 - mean[p]) < 2.0,
            $sformatf("%s: phase %0d holds %0.2f A, carried %0.2f A before", label, p, real'(held[p]) / 16.0, mean[p]));
    end
  end

  // Four clipped periods change no average
  for (int k = 0; k < 4; k++) begin
    cycles(600);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (mask[p]) begin
        rd(phase_reg(p, PREG_CURRENT), data);
        check(int'(signed'(data[15:0])) == held[p],
              $sformatf("%s: phase %0d CURRENT moved from %0d to %0d", label, p, held[p], signed'(data[15:0])));
      end
    end
  end

  // Release at a quarter of the period, evenly spread over 200 cycles when staggered
  wait_grid(0, 150);
  foreach (order[k]) begin
    if (staggered && k > 0) cycles(200 / (order.size() - 1));
    iadc_forced[order[k]] = -1;
  end
  cycles(3 * 600);
  measure_currents(600, mean);
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      rd(phase_reg(p, PREG_CURRENT), data);
      check(magnitude(real'(signed'(data[15:0])) / 16.0 - mean[p]) < 1.0,
            $sformatf("%s: phase %0d reads %0.2f A after the clipping, plant %0.2f A", label, p,
                      real'(signed'(data[15:0])) / 16.0, mean[p]));
    end
  end
  expect_no_clipping_isolation(label);
endtask

task automatic test_iadc_clip_recovery();
  int taken;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  wr(REG_DEAD_CFG, (20 << 16) | 10);
  u_plant.set_load(0, 15.0 * NUM_PHASES, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1440, 1760);
  clip_recovery(0, 1'b0);
  clip_recovery(0, 1'b1);
  clip_recovery(1023, 1'b0);
  clip_recovery(1023, 1'b1);
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the clipping");
endtask

// OV crowbar while the voltage ADC stops answering: the crowbar ends at the ADC timeout, the
// phases go off, and the rail takes the timeout's response with a timeout record after the OV
// record
task automatic ov_crowbar_vadc_silent(input logic latch);
  logic [31:0] records[$];
  logic [31:0] data;
  logic [NUM_PHASES-1:0] mask;
  longint tripped;
  longint released;
  int timeout;
  timeout = 200;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_HICCUP), 4);
  u_plant.set_load(0, 20.0, 0.0);
  wr(rail_reg(0, RREG_CTRL), (32'(latch) << CTRL_LATCH_MODE_BIT) | 1);
  wait_state(0, RAIL_RUN);
  settle();
  mask = rail_phases(0);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);

  // One sample above OV, then silence
  vadc_external[0] <= 1'b1;
  @(posedge clk);
  while (!vadc_start[0]) @(posedge clk);
  cycles(5);
  inject_sample(0, 1850);
  vadc_answer[0] = 1'b0;
  vadc_external[0] <= 1'b0;
  tripped = u_trace.cycle;

  // Held low by the crowbar until the timeout of the first unanswered request
  cycles(20);
  check((pwm_low & mask) == (stage_en & mask) && (stage_en & mask) != '0 && (pwm_high & mask) == '0,
        $sformatf("no crowbar after the OV sample, low %h en %h", pwm_low, stage_en));
  released = -1;
  while (u_trace.cycle < tripped + 2000) begin
    @(posedge clk);
    if ((pwm_low & mask) == '0) begin
      released = u_trace.cycle;
      break;
    end
  end
  check(released >= tripped + timeout - 20 && released <= tripped + timeout + 2 * 600 / NUM_PHASES + 60,
        $sformatf("crowbar released %0d cycles after the OV sample, expected the ADC timeout of %0d cycles after the next request",
                  released - tripped, timeout));
  check((pwm_high & mask) == '0, "high side driven after the crowbar");
  expect_state(0, RAIL_FAULT, latch ? PROT_LATCHED : PROT_HICCUP, "after the crowbar timeout");
  rd(rail_reg(0, RREG_FAULT_STATUS), data);
  check(data[3:0] == FAULT_VADC_TIMEOUT, $sformatf("last fault %0d, expected the voltage ADC timeout", data[3:0]));
  check(irq, "no rail fault interrupt");
  read_log(records);
  check(records.size() == 2 && records[0][27:24] == FAULT_OV && records[1][27:24] == FAULT_VADC_TIMEOUT,
        $sformatf("%0d records, expected OV then the voltage ADC timeout", records.size()));

  // The ADC answers again: hiccup restarts by itself, latch-off waits for a fault clear
  vadc_answer[0] = 1'b1;
  if (latch) begin
    cycles(3 * 4096);
    check(restarts_seen == 0, "latched rail restarted");
    wr(rail_reg(0, RREG_CTRL), (1 << CTRL_FAULT_CLEAR_BIT) | (1 << CTRL_LATCH_MODE_BIT) | 1);
  end else begin
    wait_restarts(1, 4096 + 4000);
  end
  wait_state(0, RAIL_RUN, 100000);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the recovery");
endtask

task automatic test_ov_crowbar_vadc_silent_hiccup();
  ov_crowbar_vadc_silent(1'b0);
endtask

task automatic test_ov_crowbar_vadc_silent_latch();
  ov_crowbar_vadc_silent(1'b1);
endtask

// Phase management after shedding. Every phase of the build is on rail 0, and the levels are
// set so that a quarter of the rating sheds down to PHASE_MIN (three phases of twelve, one of
// four). ADD_LEVEL 45 A and SHED_LEVEL 42 A per phase: at N = 4 a 120 A rail sheds (below 126 A)
// and at N = 3 it holds (above 84 A and below 135 A).
localparam real MANAGED_ADD = 45.0;
localparam real MANAGED_SHED = 42.0;

function automatic int managed_min();
  return NUM_PHASES > 4 ? 3 : 1;
endfunction

function automatic int phase_level_word(input real add_amps, input real shed_amps);
  return (int'(shed_amps * 16.0) << 16) | int'(add_amps * 16.0);
endfunction

function automatic int managed_ctrl(input logic auto_on, input int debounce, input int phase_min, input int phase_max);
  return (32'(auto_on) << 24) | (4 << 16) | (debounce << 8) | (phase_max << 4) | phase_min;
endfunction

// The count the rail current calls for: the smallest n with I <= n * ADD_LEVEL
function automatic int sized_count(input real amps, input real add_amps, input int phase_max);
  int count;
  count = 1;
  for (int n = 1; n <= 11; n++) if (amps > real'(n) * add_amps) count++;
  return count < phase_max ? count : phase_max;
endfunction

// Rail 0 at a quarter of the rating, shed to PHASE_MIN with AUTO on and the fast add off
task automatic shed_to_minimum(input int period, input int debounce);
  int count;
  int waited;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0, period);
  wr(rail_reg(0, RREG_PHASE_LEVEL), phase_level_word(MANAGED_ADD, MANAGED_SHED));
  commit(0);
  u_plant.set_load(0, 0.25 * PHASE_RATING * NUM_PHASES, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  wr(rail_reg(0, RREG_PHASE_CTRL), managed_ctrl(1'b1, debounce, managed_min(), NUM_PHASES));
  commit(0);
  add_shed_monitor(rail_phases(0), period);
  count = NUM_PHASES;
  waited = 0;
  while (count != managed_min() && waited < 40 * debounce * period) begin
    read_active_count(0, count);
    cycles(100);
    waited += 103;
  end
  check(count == managed_min(), $sformatf("shed to %0d phases, expected PHASE_MIN %0d", count, managed_min()));
  settle_to_target(0, 60000, "after shedding", waited);
endtask

// Output extremes after the step, up to the first rail fault. The window stops reporting after
// ten errors, so it cannot give them.
logic step_watch = 1'b0;
real step_lowest;
real step_highest;

always @(posedge clk) begin
  if (step_watch && !irq) begin
    if (u_plant.vout[0] < step_lowest) step_lowest = u_plant.vout[0];
    if (u_plant.vout[0] > step_highest) step_highest = u_plant.vout[0];
  end
end

// Step settings. DMAX goes from the sets' 25% to 50%, because at 25% twelve phases slew the
// 360 A step too slowly to stay above UV. Boost adds duty on the raw error. A shift of 8
// overshoots past OV at 400 kHz on the small build for some positions of the step, so the shift
// is 6.
localparam int STEP_DMAX = 32768;
localparam int STEP_BOOST_SHIFT = 6;

// Load step from 25% to 100% of the rating after shedding to PHASE_MIN, with the fast add set
// to 1% of the target. The rail must stay inside its OV and UV codes and settle.
task automatic shed_then_full_load(input int period, input int boost_threshold);
  logic [31:0] records[$];
  int taken;
  int count;
  shed_to_minimum(period, 4);
  wr(rail_reg(0, RREG_PHASE_CTRL), managed_ctrl(1'b1, 4, managed_min(), NUM_PHASES));
  wr(rail_reg(0, RREG_FAST_ADD), (16 << 16) | 16);
  wr(rail_reg(0, RREG_BOOST), (1 << 24) | (STEP_BOOST_SHIFT << 16) | boost_threshold);
  wr(rail_reg(0, RREG_DUTY_LIMIT), STEP_DMAX << 16);
  commit(0);
  window(0, 1300, 1800);
  u_plant.set_load(0, PHASE_RATING * NUM_PHASES, 0.0);
  step_lowest = 10.0;
  step_highest = -10.0;
  step_watch = 1'b1;

  // Armed after the step, because the writes before it would move the step against the sample grid
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  settle_to_target(0, 60000, $sformatf("P %0d: after the step to the full rating", period), taken);
  cycles(20 * period);
  read_active_count(0, count);
  check(count == NUM_PHASES, $sformatf("P %0d: %0d phases at the full rating", period, count));
  step_watch = 1'b0;
  $display("P %0d: output between %0.4f and %0.4f V after the step, UV 0.6500 V, OV 0.9000 V", period,
           step_lowest, step_highest);
  window_off(0);
  read_log(records);
  foreach (records[k])
    $display("P %0d: fault record 0x%08h, code %0d", period, records[k], records[k][27:24]);
  check(records.size() == 0, $sformatf("P %0d: %0d fault records after the step", period, records.size()));
  expect_state(0, RAIL_RUN, PROT_NORMAL, $sformatf("P %0d after the step", period));
endtask

// Boost threshold 100 codes at 400 kHz. The slow tail of the 400 kHz sets keeps the output a
// little high for tens of microseconds after the step, and a boost that acts inside that tail
// delays the 1% settling past its limit.
task automatic test_shed_then_full_load_400k();
  shed_then_full_load(1500, 100);
endtask

task automatic test_shed_then_full_load_2m();
  shed_then_full_load(300, 40);
endtask

// Enables of the rail's unused phases: cycle of each rise
longint enable_rise[NUM_PHASES];
logic [NUM_PHASES-1:0] enable_seen = '0;

always @(posedge clk) begin
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!rst_n) enable_rise[p] = -1;
    else if (stage_en[p] && !enable_seen[p]) enable_rise[p] = u_trace.cycle;
  end
  enable_seen <= stage_en;
end

// Fast add: one sample with an error above FAST_LEVEL adds every healthy unused phase up to
// PHASE_MAX in one update, and no shed is decided for FAST_HOLD boundaries after it
task automatic test_fast_add_and_hold();
  localparam int PERIOD = 600;
  localparam int LEVEL = 40;
  localparam int HOLD = 20;
  localparam int DEBOUNCE = 4;
  logic [NUM_PHASES-1:0] unused;
  logic [NUM_PHASES-1:0] expected_added;
  longint strobe;
  longint rise;
  int phase_max;
  int count;
  int boundaries;
  int shed_at;
  phase_max = NUM_PHASES > 4 ? NUM_PHASES - 2 : NUM_PHASES;
  shed_to_minimum(PERIOD, DEBOUNCE);
  wr(rail_reg(0, RREG_PHASE_CTRL), managed_ctrl(1'b1, DEBOUNCE, managed_min(), phase_max));
  wr(rail_reg(0, RREG_FAST_ADD), HOLD << 16);
  commit(0);
  cycles(4 * PERIOD);
  read_active_count(0, count);
  check(count == managed_min(), $sformatf("%0d phases before the fast add, expected %0d", count, managed_min()));
  unused = rail_phases(0) & ~stage_en;
  expected_added = '0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (unused[p] && count < phase_max) begin
      expected_added[p] = 1'b1;
      count++;
    end
  end

  // With FAST_LEVEL 0 the low sample adds nothing
  answer_codes(0, 1600 - LEVEL - 20, 1);
  cycles(2 * PERIOD);
  read_active_count(0, count);
  check(count == managed_min(), $sformatf("%0d phases after a low sample with the fast add off", count));

  // One sample LEVEL + 20 codes below the target
  wr(rail_reg(0, RREG_FAST_ADD), (HOLD << 16) | LEVEL);
  commit(0);
  take_vadc(0);
  @(posedge clk);
  while (!vadc_start[0]) @(posedge clk);
  cycles(5);
  strobe = u_trace.cycle + 1;
  inject_sample(0, 1600 - LEVEL - 20);
  vadc_external[0] <= 1'b0;
  cycles(40);
  rise = -1;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (expected_added[p]) begin
      check(stage_en[p] && enable_rise[p] > strobe,
            $sformatf("phase %0d not added by the fast add", p));
      if (rise < 0) rise = enable_rise[p];
      check(enable_rise[p] == rise, $sformatf("phase %0d enabled at cycle %0d, others at %0d", p, enable_rise[p], rise));
    end else if (unused[p]) begin
      check(!stage_en[p], $sformatf("phase %0d added beyond PHASE_MAX %0d", p, phase_max));
    end
  end
  check(rise - strobe >= 5 && rise - strobe <= 12,
        $sformatf("added phases enabled %0d cycles after the strobe, expected 5 to 12", rise - strobe));

  // Light load: the shed count stays at zero through HOLD boundaries, so the first shed is decided
  // DEBOUNCE boundaries after the hold. A read 4 cycles after a boundary sees the decisions up to
  // the boundary before, made 6 cycles after theirs.
  boundaries = 0;
  shed_at = -1;
  while (boundaries < HOLD + 4 * DEBOUNCE + 4 && shed_at < 0) begin
    wait_boundary(0);
    boundaries++;
    read_active_count(0, count);
    if (count < phase_max) shed_at = boundaries;
  end
  check(shed_at >= HOLD + DEBOUNCE - 1 && shed_at <= HOLD + DEBOUNCE + 2,
        $sformatf("first shed seen %0d boundaries after the fast add, expected %0d to %0d with a hold of %0d",
                  shed_at, HOLD + DEBOUNCE - 1, HOLD + DEBOUNCE + 2, HOLD));
  $display("fast add: %0d phases enabled %0d cycles after the strobe, first shed after %0d boundaries",
           $countones(expected_added), rise - strobe, shed_at);
  add_shed_monitor_off(rail_phases(0));
endtask

// Sized add: after shedding, a step to a current that calls for more than one phase adds them
// all in one update once the debounce is met. The load sits between two add levels.
task automatic test_sized_add();
  localparam int PERIOD = 600;
  localparam int DEBOUNCE = 16;
  real amps;
  int target;
  int count;
  longint rise;
  int added;
  int taken;
  shed_to_minimum(PERIOD, DEBOUNCE);
  amps = NUM_PHASES > 4 ? 200.0 : 100.0;
  target = sized_count(amps, MANAGED_ADD, NUM_PHASES);
  window(0, 1300, 1800);
  u_plant.set_load(0, amps, 0.0);
  cycles((DEBOUNCE + 8) * PERIOD);
  read_active_count(0, count);
  check(count == target, $sformatf("%0d phases at %0.0f A, expected %0d", count, amps, target));
  rise = -1;
  added = 0;
  for (int p = managed_min(); p < NUM_PHASES; p++) begin
    if (stage_en[p]) begin
      added++;
      if (rise < 0) rise = enable_rise[p];
      check(enable_rise[p] == rise, $sformatf("phase %0d enabled at cycle %0d, the first add at %0d", p, enable_rise[p], rise));
    end
  end
  check(added == target - managed_min(), $sformatf("%0d phases added, expected %0d in one update", added,
                                                   target - managed_min()));
  settle_to_target(0, 60000, "after the sized add", taken);
  window_off(0);
  add_shed_monitor_off(rail_phases(0));
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the sized add");
endtask
