// Droop path, edge generator and sensor tests

function automatic void force_all(input int code);
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.forced[s] = code;
endfunction

// One code at the port for the given number of cycles. The sensors drive 1 ps after each edge,
// so a call made at a falling edge starts with the next cycle.
task automatic pulse_code(input int sensor, input int code, input int length = 1);
  int previous;
  align();
  previous = u_sensors.forced[sensor];
  u_sensors.forced[sensor] = code;
  cycles(length);
  u_sensors.forced[sensor] = previous;
endtask

task automatic droop_settings(input int emerg, input int warn, input int count, input int emerg_ratio,
                              input int warn_ratio, input int hold);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    set_levels(d, emerg, warn, count);
    reg_write(domain_reg(d, DREG_EMERG_RATIO), emerg_ratio);
    reg_write(domain_reg(d, DREG_WARN_RATIO), warn_ratio);
    reg_write(domain_reg(d, DREG_HOLD), hold);
  end
endtask

function automatic int ratio_port(input int domain);
  return int'(trace_ratio[domain*RATIO_W+:RATIO_W]);
endfunction

// Waits for the domain's ratio trace to show the value and returns the cycle
task automatic wait_ratio(input int domain, input int value, input int limit, output longint seen);
  longint start;
  start = cycle;
  seen = -1;
  forever begin
    @(negedge clk);
    if (trace_ratio_valid[domain] && ratio_port(domain) == value) begin
      seen = cycle;
      break;
    end
    if (cycle - start > limit) break;
  end
  check(seen >= 0, $sformatf("domain %0d ratio did not reach %0d within %0d cycles", domain, value, limit));
endtask

// The strobe of the given cycle must show the value, and no strobe may come before it
task automatic expect_ratio_at(input int domain, input longint when, input int value);
  while (cycle < when || clk) begin
    @(negedge clk);
    if (cycle < when)
      check(!trace_ratio_valid[domain], $sformatf("domain %0d ratio %0d shown in cycle %0d, before cycle %0d", domain,
                                                  ratio_port(domain), cycle, when));
  end
  check(cycle == when && trace_ratio_valid[domain] && ratio_port(domain) == value,
        $sformatf("domain %0d: ratio strobe %b value %0d in cycle %0d, expected %0d", domain,
                  trace_ratio_valid[domain], ratio_port(domain), cycle, value));
endtask

task automatic wait_full_ratio(input int domain, input int limit = 20000);
  int waited;
  waited = 0;
  while (waited < limit) begin
    logic [31:0] data;
    reg_read(domain_reg(domain, DREG_RATIO), data);
    if (data == RATIO_ONE) return;
    cycles(20);
    waited += 23;
  end
  check(0, $sformatf("domain %0d not back at the full ratio", domain));
endtask

// Cycles from an emergency code at the port to the first withheld edge of a domain at 65536
function automatic int withheld_latency(input int domain, input longint code_cycle);
  for (int j = 0; j < 16; j++) if (!enable_at(domain, code_cycle + j)) return j + 1;
  return -1;
endfunction

// E(t + j) after an emergency code in cycle t takes the domain from 65536 to 16384: enabled up to
// t + 1, withheld t + 2 to t + 5, then every fourth cycle
function automatic logic quarter_ratio_enable(input int j);
  return j <= 1 || (j >= 6 && (j - 6) % 4 == 0);
endfunction

function automatic void report_latency(input int domain, input longint code_cycle, input string what);
  int latency;
  latency = withheld_latency(domain, code_cycle);
  $display("droop response, domain %0d, %s: first withheld edge %0d cycles after the code, target exactly 3", domain,
           what, latency);
  check(latency == 3, $sformatf("domain %0d, %s: first withheld edge %0d cycles after the code", domain, what,
                                latency));
endfunction

task automatic check_emergency_counts();
  for (int d = 0; d < NUM_DOMAINS; d++)
    reg_read_check(domain_reg(d, DREG_EMERG_EVENTS), monitor_entries[d], 32'hFFFF_FFFF,
                   $sformatf("domain %0d emergency entries", d));
endtask

// Emergency codes in many situations; the monitors check every forced skip
task automatic test_droop_response();
  int skips[NUM_DOMAINS];
  begin_test();
  force_all(150);
  droop_settings(100, 0, 4, 16384, 49152, 30);
  reg_write(REG_RAMP_STEP, 8192);
  reg_write(REG_RAMP_INTERVAL, 4);
  reg_write(REG_WINDOW, 1024);
  reg_write(domain_reg(0, DREG_SW_RATIO), 65536);
  if (NUM_DOMAINS > 1) reg_write(domain_reg(1, DREG_SW_RATIO), 40000);
  if (NUM_DOMAINS > 2) reg_write(domain_reg(2, DREG_SW_RATIO), 1024);
  enable_dpc();
  cycles(200);

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int first;
    longint code_cycle;
    first = d * SENSORS_PER_DOMAIN;
    skips[d] = 0;

    // One code below the level, then a long one. Domain 0 runs at 65536, where every withheld
    // edge is a forced one.
    align();
    code_cycle = cycle;
    pulse_code(first, 90);
    cycles(300);
    if (d == 0) report_latency(0, code_cycle, "one code");
    pulse_code(first + SENSORS_PER_DOMAIN - 1, 0, 10);
    cycles(300);

    // A second emergency during the ramp after the hold
    pulse_code(first, 99);
    cycles(36);
    pulse_code(first, 50);
    cycles(300);

    // A new entry before any enabled edge finds the skip disarmed
    pulse_code(first, 90);
    pulse_code(first, 150);
    pulse_code(first, 90);
    cycles(300);

    // Every sensor of the domain in the same cycle
    align();
    code_cycle = cycle;
    for (int k = 0; k < SENSORS_PER_DOMAIN; k++) u_sensors.forced[first+k] = 20 + k;
    cycles(1);
    for (int k = 0; k < SENSORS_PER_DOMAIN; k++) u_sensors.forced[first+k] = 150;
    cycles(300);
    if (d == 0) report_latency(0, code_cycle, "every sensor");
  end

  // Offset trim, a masked sensor and a level of 0
  reg_write(sensor_cfg_reg(0), 50);
  if (SENSORS_PER_DOMAIN > 1) reg_write(sensor_cfg_reg(1), 32'(1 << SENSOR_MASK_BIT));
  commit_and_wait();
  pulse_code(0, 60);
  cycles(100);
  pulse_code(0, 40);
  cycles(300);
  if (SENSORS_PER_DOMAIN > 1) begin
    pulse_code(1, 10, 5);
    cycles(300);
  end
  set_levels(0, 0, 0, 4);
  commit_and_wait();
  pulse_code(0, 0, 5);
  cycles(300);

  // With DROOP_EN clear nothing responds
  reg_write(REG_CTRL, 32'h1);
  set_levels(0, 100, 0, 4);
  commit_and_wait();
  pulse_code(0, 0, 5);
  cycles(300);

  check_emergency_counts();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    check(monitor_responses[d] == monitor_skips[d], $sformatf("domain %0d: %0d skips, %0d responses checked", d,
                                                           monitor_skips[d], monitor_responses[d]));
    check(monitor_skips[d] >= 5, $sformatf("domain %0d: only %0d forced skips", d, monitor_skips[d]));
  end
endtask

// Review case D2: the first 32 enables after an emergency at the full ratio
task automatic test_emergency_full_ratio();
  longint code_cycle;
  begin_test();
  force_all(150);
  droop_settings(100, 0, 4, 16384, 49152, 256);
  enable_dpc();
  cycles(300);

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    align();
    code_cycle = cycle;
    pulse_code(d * SENSORS_PER_DOMAIN, 90);
    expect_ratio_at(d, code_cycle + 3, 16384);
    cycles(40);
    report_latency(d, code_cycle, "at 65536");

    // E(t) to E(t + 31)
    for (int j = 0; j < 32; j++) begin
      logic expected;
      expected = quarter_ratio_enable(j);
      check(enable_at(d, code_cycle + j) == expected,
            $sformatf("domain %0d: E(t + %0d) is %0d, expected %0d", d, j, enable_at(d, code_cycle + j), expected));
    end
    check(droop_alert, "o_droop_alert low during the hold");
    wait_full_ratio(d);
  end

  // An emergency ratio of 65536 still withholds exactly one edge
  for (int d = 0; d < NUM_DOMAINS; d++) reg_write(domain_reg(d, DREG_EMERG_RATIO), 65536);
  commit_and_wait();
  cycles(10);
  code_cycle = cycle;
  pulse_code(0, 90);
  cycles(40);
  for (int j = 0; j < 32; j++)
    check(enable_at(0, code_cycle + j) == (j != 2), $sformatf("EMERG_RATIO 65536: E(t + %0d) is %0d", j,
                                                              enable_at(0, code_cycle + j)));
  check_emergency_counts();
endtask

// Review case D1: supply ringing across the emergency level with EMERG_RATIO at the floor
task automatic test_ringing_at_floor();
  longint start;
  longint edges;
  begin_test();
  droop_settings(135, 0, 4, RATIO_FLOOR, 49152, 0);
  for (int d = 0; d < NUM_DOMAINS; d++) reg_write(domain_reg(d, DREG_SW_RATIO), d == 0 ? RATIO_FLOOR : 30000);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();

  // Closed loop: the regulator output rings every 43 cycles
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, 0.5);
  u_power.set_ringing(0.05, 43);
  cycles(20000);
  u_power.set_ringing(0.0, 0);

  // The same on forced codes, at every phase of the accumulator
  for (int phase = 0; phase < 64; phase++) begin
    force_all(150);
    cycles(phase + 1);
    for (int j = 0; j < 8; j++) begin
      force_all(100);
      cycles(5);
      force_all(150);
      cycles(38);
    end
  end
  force_all(-1);
  cycles(200);

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    $display("floor, domain %0d: longest gap %0d cycles (limit 64), %0d across a skip (limit 128), %0d forced skips",
             d, monitor_max_gap[d], monitor_max_skip_gap[d], monitor_skips[d]);
    check(monitor_max_gap[d] <= 64 && monitor_max_skip_gap[d] <= 128,
          $sformatf("domain %0d: gaps of %0d and %0d cycles", d, monitor_max_gap[d], monitor_max_skip_gap[d]));
    check(monitor_skips[d] > 100, $sformatf("domain %0d saw only %0d forced skips", d, monitor_skips[d]));
  end
  check(monitor_max_skip_gap[0] > 64, "domain 0 never had a gap across a skip beyond 64 cycles");
  check_emergency_counts();
endtask

// Review case P1: an emergency while the ratio ramps up from below EMERG_RATIO. The entry keeps
// the ratio, the override covers the next cycle, and the ramp goes on with its counter restarted,
// so the first rise after the entry code in cycle t is shown in cycle t + 4 + RAMP_INTERVAL.
task automatic test_emergency_during_ramp();
  localparam int STEP = 1024;
  localparam int INTERVAL = 16;
  localparam int LOW = 2048;
  localparam int ENTRY_RATIO = 8192;
  localparam int HOLD = 600;
  int phases[3] = '{0, 5, INTERVAL - 4};
  longint seen;
  longint code_cycle;
  logic [31:0] data;
  begin_test();
  force_all(150);
  droop_settings(100, 0, 4, 16384, 49152, HOLD);
  reg_write(REG_RAMP_STEP, STEP);
  reg_write(REG_RAMP_INTERVAL, INTERVAL);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();
  cycles(50);

  foreach (phases[j]) begin
    // Down to the low software ratio, then released into a ramp
    reg_write(domain_reg(0, DREG_SW_RATIO), LOW);
    commit_and_wait();
    cycles(10);
    reg_read_check(domain_reg(0, DREG_RATIO), LOW);
    reg_write(domain_reg(0, DREG_SW_RATIO), RATIO_ONE);
    commit_and_wait();
    wait_ratio(0, ENTRY_RATIO, 2 * 1024, seen);

    // The strobe in cycle s shows a rise at edge s - 1, so the next one is due at edge
    // s - 1 + INTERVAL. The entry falls before it, or in the cycle that would raise the ratio.
    code_cycle = seen + 1 + phases[j];
    at_cycle(code_cycle);
    pulse_code(0, 50);
    expect_ratio_at(0, code_cycle + 4 + INTERVAL, ENTRY_RATIO + STEP);
    $display("emergency during the ramp at %0d with the ramp count at %0d: next rise %0d cycles after the code",
             ENTRY_RATIO, phases[j] + 3, 4 + INTERVAL);

    // The ramp stops at the emergency ceiling for the rest of the hold, then goes on
    wait_ratio(0, 16384, (16384 - ENTRY_RATIO) / STEP * INTERVAL + 2, seen);
    reg_read_at(code_cycle + HOLD - 20, domain_reg(0, DREG_RATIO), data);
    check(data == 16384, $sformatf("ratio %0d late in the hold, expected the emergency ratio", data));
    wait_ratio(0, RATIO_ONE, 100 + (RATIO_ONE - 16384) / STEP * INTERVAL, seen);
  end
  check(monitor_skips[0] == 3 && monitor_responses[0] == 3,
        $sformatf("domain 0: %0d forced skips, %0d responses checked, expected 3", monitor_skips[0],
                  monitor_responses[0]));
  check_emergency_counts();
endtask

// Load step on domain 0 with the droop response off and then on
task automatic load_step(input string label, output real lowest, output longint withheld);
  longint start;
  lowest = 10.0;
  withheld = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, 0.1);
  cycles(3000);
  start = cycle;
  u_load.set_activity(0, 1.0);
  for (int k = 0; k < 400; k++) begin
    @(negedge clk);
    if (u_power.local_volts[0] < lowest) lowest = u_power.local_volts[0];
  end
  for (longint k = start; k < start + 390; k++) withheld += !enable_at(0, k);
  $display("load step with the droop response %s: lowest %0.4f V at domain 0, %0d edges withheld", label, lowest,
           withheld);
  u_load.set_activity(0, 0.1);
  cycles(2000);
endtask

task automatic test_load_step_droop();
  real lowest_off;
  real lowest_on;
  longint withheld_off;
  longint withheld_on;
  logic [31:0] entries;
  begin_test();
  u_sensors.set_noise(1);
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.offset[s] = (s % 3) - 1;
  droop_settings(125, 0, 4, 16384, 49152, 64);
  reg_write(REG_RAMP_STEP, 2048);
  reg_write(REG_RAMP_INTERVAL, 4);
  reg_write(REG_WINDOW, 1024);
  enable_dpc(0);
  load_step("off", lowest_off, withheld_off);
  check(withheld_off == 0, "edges withheld with DROOP_EN clear");
  reg_read_check(domain_reg(0, DREG_EMERG_EVENTS), 0);

  reg_write(REG_CTRL, 32'h3);
  commit_and_wait();
  load_step("on", lowest_on, withheld_on);
  reg_read(domain_reg(0, DREG_EMERG_EVENTS), entries);
  check(entries > 0, "no emergency entry on the load step");
  check(withheld_on > 0, "no edge withheld on the load step");
  check(lowest_on > lowest_off + 0.005,
        $sformatf("droop response gained only %0.1f mV", 1000.0 * (lowest_on - lowest_off)));
  check_emergency_counts();
endtask

// Warn runs: WARN_COUNT consecutive registered codes below the level, missing strobes in between
task automatic warn_run(input int sensor, input int length, input logic gaps);
  align();
  for (int k = 0; k < length; k++) begin
    u_sensors.forced[sensor] = 110;
    u_sensors.silent[sensor] = 1'b0;
    cycles(1);
    if (gaps) begin
      u_sensors.silent[sensor] = 1'b1;
      cycles(2);
      u_sensors.silent[sensor] = 1'b0;
    end
  end
  u_sensors.forced[sensor] = 150;
endtask

task automatic test_warn_deglitch();
  longint start;
  logic [31:0] count;
  int warns;
  begin_test();
  force_all(150);
  droop_settings(0, 120, 4, 16384, 49152, 20);
  reg_write(REG_RAMP_STEP, 16384);
  reg_write(REG_RAMP_INTERVAL, 2);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();
  cycles(50);
  warns = 0;

  // Three codes are a glitch
  warn_run(0, 3, 1'b0);
  cycles(100);
  reg_read_check(domain_reg(0, DREG_WARN_EVENTS), 0);
  reg_read_check(domain_reg(0, DREG_RATIO), RATIO_ONE);

  // The fourth code, strobed in cycle t, warns in cycle t + 2 and the ratio shows at t + 9
  align();
  start = cycle;
  warn_run(0, 4, 1'b0);
  expect_ratio_at(0, start + 9, 49152);
  warns++;
  wait_full_ratio(0);

  // Missing strobes do not break a run
  warn_run(0, 4, 1'b1);
  cycles(20);
  warns++;
  reg_read_check(domain_reg(0, DREG_WARN_EVENTS), warns);
  wait_full_ratio(0);

  // A code at or above the level ends the run
  warn_run(0, 2, 1'b0);
  pulse_code(0, 120);
  warn_run(0, 2, 1'b0);
  cycles(40);
  reg_read_check(domain_reg(0, DREG_WARN_EVENTS), warns);

  // WARN_COUNT 0 acts as 1, and 15 needs fifteen codes
  set_levels(0, 0, 120, 0);
  commit_and_wait();
  pulse_code(0, 119);
  cycles(40);
  warns++;
  reg_read_check(domain_reg(0, DREG_WARN_EVENTS), warns);
  wait_full_ratio(0);
  set_levels(0, 0, 120, 15);
  commit_and_wait();
  warn_run(0, 14, 1'b0);
  cycles(40);
  reg_read_check(domain_reg(0, DREG_WARN_EVENTS), warns);
  warn_run(0, 20, 1'b0);
  cycles(40);
  warns++;
  reg_read_check(domain_reg(0, DREG_WARN_EVENTS), warns);
  wait_full_ratio(0);

  // WARN_LEVEL 0 never warns
  set_levels(0, 0, 0, 1);
  commit_and_wait();
  pulse_code(0, 0, 30);
  cycles(40);
  reg_read_check(domain_reg(0, DREG_WARN_EVENTS), warns);
  reg_read(REG_STATUS, count);
  check(count[ST_WARN] && !count[ST_EMERGENCY], $sformatf("STATUS 0x%08h after the warns", count));
endtask

// Ramp after a droop: exactly RAMP_STEP every RAMP_INTERVAL cycles
task automatic ramp_case(input int emerg_ratio, input int step, input int interval, input int limit);
  longint seen;
  longint last;
  int value;
  int rises;
  int expected_step;
  int expected_interval;
  int largest;
  longint closest;
  largest = 0;
  closest = 1 << 30;
  expected_step = step > 1 ? step : 1;
  expected_interval = interval > 1 ? interval : 1;
  for (int d = 0; d < NUM_DOMAINS; d++) reg_write(domain_reg(d, DREG_EMERG_RATIO), emerg_ratio);
  reg_write(REG_RAMP_STEP, step);
  reg_write(REG_RAMP_INTERVAL, interval);
  commit_and_wait();
  cycles(10);
  pulse_code(0, 50);
  wait_ratio(0, emerg_ratio, 20, seen);

  // The hold ends, then one rise every interval
  value = emerg_ratio;
  last = -1;
  rises = 0;
  while (value < RATIO_ONE && cycle - seen < limit) begin
    @(negedge clk);
    if (trace_ratio_valid[0]) begin
      int next;
      next = ratio_port(0);
      check(next == (value + expected_step > RATIO_ONE ? RATIO_ONE : value + expected_step),
            $sformatf("ramp from %0d to %0d with step %0d", value, next, expected_step));
      if (next - value > largest) largest = next - value;
      if (last >= 0) begin
        check(cycle - last == expected_interval, $sformatf("rises %0d cycles apart, interval %0d", cycle - last,
                                                           expected_interval));
        if (cycle - last < closest) closest = cycle - last;
      end
      last = cycle;
      value = next;
      rises++;
    end
  end
  check(value == RATIO_ONE, $sformatf("ramp stopped at %0d", value));
  check(largest <= expected_step && (rises < 2 || closest >= expected_interval),
        $sformatf("ramp from %0d rose by up to %0d with rises %0d cycles apart", emerg_ratio, largest, closest));
  if (rises < 2)
    $display("recovery from %0d: one rise of %0d (limit %0d)", emerg_ratio, largest, expected_step);
  else
    $display("recovery from %0d: %0d rises, largest %0d (limit %0d), closest %0d cycles apart (limit %0d)",
             emerg_ratio, rises, largest, expected_step, closest, expected_interval);
  cycles(20);
endtask

task automatic test_recovery_rate();
  begin_test();
  force_all(150);
  droop_settings(100, 0, 4, 8192, 49152, 50);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();
  ramp_case(8192, 3000, 10, 2000);
  ramp_case(1024, 65536, 64, 2000);
  ramp_case(60000, 0, 0, 8000);
  ramp_case(16384, 131071, 1, 500);
  ramp_case(30000, 777, 3, 2000);
  for (int d = 0; d < NUM_DOMAINS; d++)
    check(monitor_rises[d] > 0 || d > 0, $sformatf("domain %0d: no ratio rise checked", d));
endtask

// Constant software ratios: spacing, floor and the EDGES counter
task automatic test_edge_spacing();
  int ratios[14] = '{1024, 1025, 1500, 4095, 10000, 21845, 32768, 32769, 50000, 65535, 65536, 0, 131071, 3};
  begin_test();
  reg_write(REG_WINDOW, 1024);
  enable_dpc(0);
  foreach (ratios[j]) begin
    for (int d = 0; d < NUM_DOMAINS; d++) reg_write(domain_reg(d, DREG_SW_RATIO), (ratios[j] + 997 * d) % 131072);
    commit_and_wait();
    cycles(3000);
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    longint unsigned value;
    $display("edge spacing, domain %0d: worst spread %0.5f edges (limit below 1) over %0d constant-ratio cycles, longest gap %0d cycles (limit 64)",
             d, real'(monitor_worst_spread[d]) / 65536.0, monitor_stretch_cycles[d], monitor_max_gap[d]);
    check(monitor_worst_spread[d] < RATIO_ONE && monitor_max_gap[d] <= 64,
          $sformatf("domain %0d: spread %0d / 65536, gap %0d", d, monitor_worst_spread[d], monitor_max_gap[d]));
    read_pair(domain_reg(d, DREG_EDGES_LO), value);
    check(value == edges_before(d, apb_rsp_first - 3), $sformatf("domain %0d EDGES %0d, counted %0d", d, value,
                                                                 edges_before(d, apb_rsp_first - 3)));
    check(monitor_stretch_cycles[d] > 30000, $sformatf("domain %0d: only %0d cycles at a constant ratio", d,
                                                       monitor_stretch_cycles[d]));
  end
endtask

// Throttle pin during a recovery ramp and at a higher ratio
task automatic test_throttle_during_ramp();
  longint seen;
  longint pin;
  begin_test();
  force_all(150);
  droop_settings(100, 0, 4, 8192, 49152, 20);
  reg_write(REG_RAMP_STEP, 2048);
  reg_write(REG_RAMP_INTERVAL, 16);
  reg_write(REG_THROTTLE_RATIO, 32768);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();
  cycles(20);

  // Asserted while the ramp is below THROTTLE_RATIO: the ramp stops there
  pulse_code(0, 50);
  wait_ratio(0, 8192 + 3 * 2048, 400, seen);
  throttle_level = 1'b0;
  wait_ratio(0, 32768, 400, seen);
  cycles(200);
  reg_read_check(domain_reg(0, DREG_RATIO), 32768);
  reg_read_check(REG_THROTTLE_COUNT, 1);
  throttle_level = 1'b1;
  wait_ratio(0, RATIO_ONE, 1000, seen);

  // Asserted at the full ratio: low in cycle k gives the ceiling from k + 2 and the strobe at k + 5
  cycles(10);
  pin = cycle;
  throttle_level = 1'b0;
  expect_ratio_at(0, pin + 5, 32768);
  cycles(30);
  throttle_level = 1'b1;
  cycles(5);

  // An emergency during the throttle ramp restarts from the emergency ratio
  throttle_level = 1'b0;
  cycles(40);
  pulse_code(0, 50);
  wait_ratio(0, 8192, 20, seen);
  cycles(100);
  throttle_level = 1'b1;
  wait_ratio(0, RATIO_ONE, 2000, seen);
  reg_read_check(REG_THROTTLE_COUNT, 3);
  reg_read_check(REG_STATUS, 32'(1 << ST_THROTTLE), 32'(1 << ST_THROTTLE) | 32'(1 << ST_THROTTLE_NOW));
endtask

// Every domain enters an emergency in the same cycle
task automatic test_emergencies_all_domains();
  longint start;
  begin_test();
  force_all(150);
  droop_settings(100, 120, 2, 16384, 49152, 40);
  for (int d = 0; d < NUM_DOMAINS; d++) reg_write(domain_reg(d, DREG_SW_RATIO), 65536 - 12000 * d);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();
  cycles(100);
  for (int round = 0; round < 6; round++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) u_sensors.forced[d*SENSORS_PER_DOMAIN+(round+d)%SENSORS_PER_DOMAIN] = 60;
    cycles(1 + round % 3);
    force_all(150);
    cycles(150 + 37 * round);
  end
  cycles(500);
  for (int d = 0; d < NUM_DOMAINS; d++)
    check(monitor_skips[d] == 6, $sformatf("domain %0d: %0d forced skips, expected 6", d, monitor_skips[d]));
  check_emergency_counts();
endtask

// A silent sensor is lost after SENSOR_TIMEOUT cycles, then cleared and masked
task automatic test_sensor_lost_masked();
  logic [31:0] data;
  longint last_strobe;
  longint seen;
  int sensor;
  sensor = SENSORS_PER_DOMAIN - 1;
  begin_test();
  force_all(150);
  droop_settings(100, 0, 4, 16384, 49152, 20);
  reg_write(REG_SENSOR_TIMEOUT, 40);
  reg_write(REG_SAFE_RATIO, 20000);
  reg_write(REG_RAMP_STEP, 8192);
  reg_write(REG_RAMP_INTERVAL, 4);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();
  cycles(20);

  // Last strobe in cycle t: not lost at t + 41, lost from t + 42
  last_strobe = cycle;
  cycles(1);
  u_sensors.silent[sensor] = 1'b1;
  reg_read_at(last_strobe + 41, REG_SENSOR_LOST, data);
  check(data == 0, $sformatf("SENSOR_LOST 0x%08h one cycle early", data));
  u_sensors.silent[sensor] = 1'b0;
  cycles(5);
  reg_write(REG_SENSOR_LOST, 32'hFFFF_FFFF);
  reg_read_check(REG_SENSOR_LOST, 0);
  cycles(100);
  last_strobe = cycle;
  cycles(1);
  u_sensors.silent[sensor] = 1'b1;
  reg_read_at(last_strobe + 42, REG_SENSOR_LOST, data);
  check(data == 32'(1 << sensor), $sformatf("SENSOR_LOST 0x%08h at the timeout", data));
  wait_ratio(0, 20000, 20, seen);
  reg_read_check(domain_reg(0, DREG_STATUS), 32'(1 << DST_SENSOR_LOST), 32'hF);

  // Cleared while silent, it sets again
  reg_write(REG_SENSOR_LOST, 32'(1 << sensor));
  cycles(3);
  reg_read_check(REG_SENSOR_LOST, 32'(1 << sensor));

  // Strobing again and cleared, the ceiling goes
  u_sensors.silent[sensor] = 1'b0;
  cycles(4);
  reg_write(REG_SENSOR_LOST, 32'(1 << sensor));
  reg_read_check(REG_SENSOR_LOST, 0);
  wait_ratio(0, RATIO_ONE, 2000, seen);
  reg_read_check(REG_STATUS, 32'(1 << ST_SENSOR_LOST), 32'(1 << ST_SENSOR_LOST));

  // A masked sensor is never lost
  reg_write(sensor_cfg_reg(sensor), 32'(1 << SENSOR_MASK_BIT));
  commit_and_wait();
  u_sensors.silent[sensor] = 1'b1;
  cycles(200);
  reg_read_check(REG_SENSOR_LOST, 0);

  // Every sensor of domain 0 masked: no droop response, ALL_MASKED shown
  for (int k = 0; k < SENSORS_PER_DOMAIN; k++) reg_write(sensor_cfg_reg(k), 32'(1 << SENSOR_MASK_BIT));
  commit_and_wait();
  reg_read_check(REG_STATUS, 32'(1 << ST_ALL_MASKED), 32'(1 << ST_ALL_MASKED));
  reg_read_check(domain_reg(0, DREG_STATUS), 32'(1 << DST_ALL_MASKED), 32'hF);
  pulse_code(0, 10, 20);
  cycles(100);
  reg_read_check(domain_reg(0, DREG_EMERG_EVENTS), 0);
  reg_read_check(domain_reg(0, DREG_RATIO), RATIO_ONE);

  // Unmasked again, the sensor's count restarts
  u_sensors.silent[sensor] = 1'b0;
  for (int k = 0; k < SENSORS_PER_DOMAIN; k++) reg_write(sensor_cfg_reg(k), 0);
  commit_and_wait();
  cycles(100);
  reg_read_check(REG_SENSOR_LOST, 0);
  check_emergency_counts();
endtask

// Held emergency state across missing strobes, with the domain at 65536 before the code
localparam int HELD_LEVEL = 100;
localparam int HELD_HOLD = 40;
localparam int HELD_TIMEOUT = 64;
localparam int HELD_RATIO = 16384;

// An emergency code in cycle t, then no strobe for the gap while the code lines move above the
// level, then a second emergency code if asked and a code at exactly the level. The state holds
// until that code is registered, so the alert lasts to its cycle plus HOLD + 1.
task automatic held_emergency(input int domain, input int sensor, input int gap, input logic domain_silent,
                              input logic second_code, inout int entries);
  int first;
  int exit_offset;
  int last;
  int wrong_alert;
  int alert_errors;
  int wrong_enable;
  longint t;
  string what;
  logic alert[];
  logic [31:0] status;
  logic [31:0] ratio;
  first = domain * SENSORS_PER_DOMAIN;
  exit_offset = gap + 1 + int'(second_code);
  last = exit_offset + HELD_HOLD + 3;
  alert = new[last + 1];
  align();
  t = cycle;

  fork
    for (int j = 0; j <= last; j++) begin
      if (j == 0) begin
        u_sensors.forced[sensor] = HELD_LEVEL - 10;
      end else if (j <= gap) begin
        for (int k = first; k < first + SENSORS_PER_DOMAIN; k++) begin
          if (k != sensor && !domain_silent) continue;
          u_sensors.silent[k] = 1'b1;
          u_sensors.forced[k] = HELD_LEVEL + (j * 53 + k * 11) % (256 - HELD_LEVEL);
        end
      end else begin
        for (int k = first; k < first + SENSORS_PER_DOMAIN; k++) begin
          u_sensors.silent[k] = 1'b0;
          u_sensors.forced[k] = 150;
        end
        if (second_code && j == gap + 1) u_sensors.forced[sensor] = HELD_LEVEL - 10;
        if (j == exit_offset) u_sensors.forced[sensor] = HELD_LEVEL;
      end
      @(negedge clk);
      alert[j] = droop_alert;
      @(posedge clk);
    end
    begin
      reg_read_at(t + gap - 4, domain_reg(domain, DREG_STATUS), status);
      reg_read_at(t + gap, domain_reg(domain, DREG_RATIO), ratio);
    end
  join
  @(negedge clk);
  entries++;

  // Alert and emergency hold
  wrong_alert = -1;
  alert_errors = 0;
  for (int j = last; j >= 0; j--)
    if (alert[j] != (j >= 2 && j <= exit_offset + 1 + HELD_HOLD)) begin
      wrong_alert = j;
      alert_errors++;
    end
  check(wrong_alert < 0, $sformatf("domain %0d, gap %0d: o_droop_alert %0d in cycle t + %0d", domain, gap,
                                   wrong_alert < 0 ? 0 : alert[wrong_alert], wrong_alert));
  check(status[3:0] == 4'(1 << DST_EMERGENCY), $sformatf("domain %0d, gap %0d: DSTATUS 0x%08h late in the gap",
                                                         domain, gap, status));
  check(ratio == HELD_RATIO, $sformatf("domain %0d, gap %0d: RATIO %0d at the end of the gap", domain, gap, ratio));

  // One forced skip, then every fourth edge at the emergency ratio until the hold ends
  wrong_enable = -1;
  for (int j = last; j >= 0; j--)
    if (enable_at(domain, t + j) != quarter_ratio_enable(j)) wrong_enable = j;
  check(wrong_enable < 0, $sformatf("domain %0d, gap %0d: E(t + %0d) is %0d", domain, gap, wrong_enable,
                                    wrong_enable < 0 ? 0 : enable_at(domain, t + wrong_enable)));
  what = $sformatf("domain %0d sensor %0d, gap %0d", domain, sensor, gap);
  if (domain_silent) what = {what, ", whole domain silent"};
  if (second_code) what = {what, ", second code"};
  $display("held emergency, %s: alert expected from t + 2 to t + %0d, %0d cycles differ", what,
           exit_offset + 1 + HELD_HOLD, alert_errors);

  reg_read_check(domain_reg(domain, DREG_EMERG_EVENTS), entries, 32'hFFFF_FFFF,
                 $sformatf("domain %0d emergency entries", domain));
  reg_read_check(REG_SENSOR_LOST, 0);
  wait_full_ratio(domain);
  cycles(20);
endtask

task automatic test_emergency_held_without_strobe();
  int entries[NUM_DOMAINS];
  begin_test();
  force_all(150);
  droop_settings(HELD_LEVEL, 0, 4, HELD_RATIO, 49152, HELD_HOLD);
  reg_write(REG_SENSOR_TIMEOUT, HELD_TIMEOUT);
  reg_write(REG_RAMP_STEP, 8192);
  reg_write(REG_RAMP_INTERVAL, 4);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();
  cycles(50);

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int first;
    int last;
    longint t;
    first = d * SENSORS_PER_DOMAIN;
    last = first + SENSORS_PER_DOMAIN - 1;
    entries[d] = 0;

    // The rest of the domain strobes above the level through the gap
    held_emergency(d, first, 20, 1'b0, 1'b0, entries[d]);

    // The whole domain silent for the longest gap that is not yet a timeout
    held_emergency(d, first, HELD_TIMEOUT - 1, 1'b1, 1'b0, entries[d]);

    // A second emergency code after the gap is no new entry
    held_emergency(d, last, 30, 1'b0, 1'b1, entries[d]);

    // Codes below the level without a strobe are ignored
    align();
    t = cycle;
    for (int j = 0; j < 60; j++) begin
      u_sensors.silent[first] = j < 30;
      u_sensors.forced[first] = j < 30 ? (j * 37) % HELD_LEVEL : 150;
      @(negedge clk);
      check(!droop_alert, $sformatf("domain %0d: o_droop_alert from a code without a strobe", d));
      @(posedge clk);
    end
    @(negedge clk);
    for (int j = 0; j < 60; j++)
      check(enable_at(d, t + j), $sformatf("domain %0d: E(t + %0d) withheld after codes without a strobe", d, j));
    reg_read_check(domain_reg(d, DREG_EMERG_EVENTS), entries[d], 32'hFFFF_FFFF,
                   $sformatf("domain %0d emergency entries", d));
  end

  check_emergency_counts();
  reg_read_check(REG_STATUS, 32'(1 << ST_EMERGENCY), 32'(1 << ST_EMERGENCY) | 32'(1 << ST_SENSOR_LOST));
  for (int d = 0; d < NUM_DOMAINS; d++)
    check(monitor_skips[d] == 3 && monitor_responses[d] == 3,
          $sformatf("domain %0d: %0d forced skips, %0d responses checked, expected 3", d, monitor_skips[d],
                    monitor_responses[d]));
endtask

// LOWEST tracks the trimmed minimum since the last read, whether or not the DPC is enabled
task automatic test_lowest_margin();
  logic [31:0] data;
  longint strobe;
  force_all(150);
  begin_test();
  reg_write(sensor_cfg_reg(0), 32'(-20 & 8'hFF));
  if (SENSORS_PER_DOMAIN > 1) reg_write(sensor_cfg_reg(1), 127);
  commit_and_wait();

  // Codes registered before the commit were trimmed with an offset of 0
  reg_read_check(lowest_reg(0), 130);
  if (SENSORS_PER_DOMAIN > 1) reg_read_check(lowest_reg(1), 150);
  cycles(10);
  reg_read_check(lowest_reg(0), 130);
  if (SENSORS_PER_DOMAIN > 1) reg_read_check(lowest_reg(1), 255);

  // A code strobed in cycle t is seen by a read at t + 2, not by one at t + 1
  align();
  strobe = cycle;
  fork
    pulse_code(0, 100);
    reg_read_at(strobe + 1, lowest_reg(0), data);
  join
  check(data == 130, $sformatf("LOWEST 0x%08h at t + 1", data));
  reg_read_check(lowest_reg(0), 80);
  reg_read_check(lowest_reg(0), 130);
  align();
  strobe = cycle;
  fork
    pulse_code(0, 90);
    reg_read_at(strobe + 2, lowest_reg(0), data);
  join
  check(data == 70, $sformatf("LOWEST 0x%08h at t + 2", data));

  // Clamped trims
  pulse_code(0, 5);
  cycles(3);
  reg_read_check(lowest_reg(0), 0);
  if (SENSORS_PER_DOMAIN > 1) begin
    pulse_code(1, 200);
    cycles(3);
    reg_read_check(lowest_reg(1), 255);
  end

  // Silent sensor: the read after the clear finds no code
  u_sensors.silent[0] = 1'b1;
  cycles(3);
  reg_read(lowest_reg(0), data);
  reg_read_check(lowest_reg(0), 255);
  u_sensors.silent[0] = 1'b0;

  // Masked sensors are not tracked, enabled or not
  reg_write(sensor_cfg_reg(0), 32'(1 << SENSOR_MASK_BIT));
  enable_dpc();
  cycles(3);
  reg_read(lowest_reg(0), data);
  pulse_code(0, 3);
  cycles(3);
  reg_read_check(lowest_reg(0), 255);
  if (LOWEST_WRITE_REFUSED) reg_write_expect(lowest_reg(0), 0, 4'hF, 1'b1);
endtask

// Domain isolation, review case D5: domain 0 from one recorded stimulus, domain 1 busy or idle
task automatic isolation_run(input logic busy);
  begin_test();
  u_sensors.set_noise(2);
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.offset[s] = (s * 7) % 5 - 2;
  droop_settings(132, 140, 3, 16384, 49152, 64);
  for (int d = 0; d < NUM_DOMAINS; d++)
    for (int e = 0; e < NUM_EVENTS; e++) reg_write(weight_reg(d, e), 10 + e);
  reg_write(REG_WINDOW, 1024);
  reg_write(REG_RAMP_INTERVAL, 8);
  enable_dpc();
  u_load.set_activity(0, 0.7);
  for (int d = 1; d < NUM_DOMAINS; d++) u_load.set_activity(d, 0.1);
  for (int step = 0; step < 40; step++) begin
    if (busy) u_load.set_activity(1, step % 2 == 0 ? 1.0 : 0.05);
    if (step % 10 == 5) u_load.set_activity(0, 0.2 + 0.1 * (step % 7));
    cycles(500);
  end
endtask

task automatic test_isolation_record();
  string path;
  if (!$value$plusargs("RECORD=%s", path)) check(0, "no +RECORD file");
  u_sensors.record_on = 1'b1;
  u_load.record_on = 1'b1;
  isolation_run(1'b0);
  write_recording(path);
endtask

task automatic isolation_replay(input logic busy);
  string path;
  logic [31:0] entries;
  if (!$value$plusargs("REPLAY=%s", path)) check(0, "no +REPLAY file");
  read_recording(path);
  isolation_run(busy);
  reg_read(domain_reg(1, DREG_EMERG_EVENTS), entries);
  $display("domain 1: %0d emergency entries", entries);
  if (busy) check(entries >= 5, $sformatf("domain 1 droop-cycled only %0d times", entries));
  reg_read(domain_reg(0, DREG_EMERG_EVENTS), entries);
  $display("domain 0: %0d emergency entries", entries);
endtask

task automatic test_isolation_busy();
  isolation_replay(1'b1);
endtask

task automatic test_isolation_idle();
  isolation_replay(1'b0);
endtask
