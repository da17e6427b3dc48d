// Energy meter, power limits, cap, peak, telemetry and commit tests

// Workload of the gain design: eight weighted events, every event at every enabled edge at full
// load and 339 in 1024 at the low load. The weights are scaled so that every build and window
// length gives the design's energy per window at WINDOW 4096 with four domains.
localparam int CAP_WEIGHTS[8] = '{40, 32, 24, 16, 12, 8, 6, 4};
localparam int CAP_LEAKAGE = 2000;
localparam longint CAP_FULL = 4 * CAP_LEAKAGE + 4 * 142 * 4096;
localparam longint CAP_PL1 = CAP_FULL * 2 / 3;
localparam real LOW_LOAD = 339.0 / 1024.0;

int cap_window = 4096;

function automatic int cap_scale(input int window);
  return (4 / NUM_DOMAINS) * (4096 / window);
endfunction

task automatic cap_setup(input int window, input int scale, input int shift_extra = 0);
  cap_window = window;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int e = 0; e < NUM_EVENTS; e++) reg_write(weight_reg(d, e), CAP_WEIGHTS[e] * scale);
    reg_write(domain_reg(d, DREG_LEAKAGE), CAP_LEAKAGE * scale * window / 4096);
    u_load.paced[d] = 1'b1;
    u_load.set_rates(d, 1.0);
    u_load.set_activity(d, LOW_LOAD);
  end
  reg_write(REG_WINDOW, window);
  reg_write(REG_TAU, pi_tau);
  reg_write(REG_PI_GAIN, (pi_ki << 16) | (pi_kp & 32'hFFFF));
  reg_write(REG_PI_SHIFT, pi_shift + shift_extra);
endtask

// Publishes and AVG1 after each, in order
task automatic collect_windows(input int count, ref longint average[$], ref int cap[$]);
  for (int n = 0; n < count; n++) begin
    logic [31:0] data;
    wait_publish();
    cap.push_back(int'(trace_window_cap));
    reg_read(REG_AVG1, data);
    average.push_back(longint'(data));
  end
endtask

// Power-cap target: a step to 150% of PL1 at the full ratio and back to 50%
task automatic test_cap_settle_release();
  longint average[$];
  int cap[$];
  real overshoot;
  real band;
  int release_window;
  int horizon;
  begin_test();
  load_pi_gains();
  cap_setup(4096, cap_scale(4096));
  reg_write(REG_PL1, CAP_PL1);
  enable_dpc(CTRL_W'((1 << CTRL_DROOP_EN) | (1 << CTRL_CAP_EN) | (1 << CTRL_PL1_EN)));
  horizon = 10 * pl1_time_constant();
  cycles(20 * 4096);

  // Step to full load
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, 1.0);
  collect_windows(horizon + 40, average, cap);
  overshoot = 0.0;
  band = 0.0;
  foreach (average[n]) begin
    real error;
    error = real'(average[n]) / real'(CAP_PL1) - 1.0;
    if (error > overshoot) overshoot = error;
    if (n >= horizon && (error > band || -error > band)) band = error > 0.0 ? error : -error;
  end
  $display("cap step to 150%%: A1 overshoot %0.2f%% of PL1, worst error %0.2f%% from %0d windows on",
           100.0 * overshoot, 100.0 * band, horizon);
  check(overshoot <= 0.05, $sformatf("A1 overshoot %0.2f%% of PL1", 100.0 * overshoot));
  check(band <= 0.02, $sformatf("A1 %0.2f%% from PL1 after ten time constants", 100.0 * band));

  // Back to half load: the cap releases to the software ratio. The run stops once the release
  // has held for two time constants.
  average.delete();
  cap.delete();
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, LOW_LOAD);
  release_window = -1;
  for (int n = 0; n < horizon; n++) begin
    collect_windows(1, average, cap);
    if (cap[n] != RATIO_ONE) release_window = -1;
    else if (release_window < 0) release_window = n;
    if (release_window >= 0 && n - release_window >= 2 * pl1_time_constant()) break;
  end
  $display("cap release after the fall to 50%%: cap ratio 65536 from window %0d, limit %0d", release_window, horizon);
  check(release_window >= 0 && release_window < horizon, "cap not released within ten time constants");
  for (int d = 0; d < NUM_DOMAINS; d++) reg_read_check(domain_reg(d, DREG_RATIO), RATIO_ONE);
endtask

// PL1 and PL2 steps under a full load at WINDOW 1024, with the gains and time constants of the
// design script, which checked both loops at that length
task automatic limit_step(input int limit_reg, input logic [CTRL_W-1:0] bits);
  longint average[$];
  int cap[$];
  logic [31:0] data;
  longint held;
  begin_test();
  load_pi_gains();
  cap_setup(1024, cap_scale(1024));
  reg_write(limit_reg, 32'hFFFF_FFFF);
  enable_dpc(bits);
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, 1.0);
  collect_windows(8, average, cap);
  foreach (cap[n]) check(cap[n] == RATIO_ONE, "cap below 65536 with the limit off");

  // Limit down to two thirds of the full load
  reg_write(limit_reg, CAP_PL1);
  commit_and_wait();
  average.delete();
  cap.delete();
  collect_windows(100, average, cap);
  check(cap[3] < RATIO_ONE, "cap ratio not below 65536 three windows after the step");
  reg_read(limit_reg == REG_PL1 ? REG_AVG1 : REG_AVG2, data);
  held = longint'(data);
  $display("limit step: average %0d against %0d, cap ratio %0d", held, CAP_PL1, cap[cap.size()-1]);
  check(held > CAP_PL1 * 95 / 100 && held < CAP_PL1 * 105 / 100, "average not within 5% of the limit");

  // Limit back up: the cap releases
  reg_write(limit_reg, CAP_FULL * 2);
  commit_and_wait();
  average.delete();
  cap.delete();
  collect_windows(60, average, cap);
  check(cap[cap.size()-1] == RATIO_ONE, "cap not released after the limit rose");
endtask

task automatic test_pl1_step();
  limit_step(REG_PL1, CTRL_W'((1 << CTRL_CAP_EN) | (1 << CTRL_PL1_EN)));
endtask

task automatic test_pl2_step();
  limit_step(REG_PL2, CTRL_W'((1 << CTRL_CAP_EN) | (1 << CTRL_PL2_EN)));
endtask

// Stale telemetry: the measured source falls back to the estimate. K1 = 0 makes AVG1 the
// window's source exactly.
task automatic test_telem_stale_fallback();
  int rail;
  logic [31:0] data;
  logic [31:0] source;
  rail = NUM_RAILS - 1;
  begin_test();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int e = 0; e < NUM_EVENTS; e++) reg_write(weight_reg(d, e), 50 + e);
    u_load.set_activity(d, 0.5);
  end
  reg_write(REG_WINDOW, 1024);
  reg_write(REG_TAU, 0);
  reg_write(REG_TELEM_TIMEOUT, 2);
  reg_write(REG_TELEM_SCALE, 300);
  reg_write(REG_IRQ_MASK, 32'(1 << ST_TELEM_STALE));
  u_telemetry.start(400, 7);
  enable_dpc(CTRL_W'((1 << CTRL_PL1_EN) | (1 << CTRL_PL1_SRC)));
  for (int n = 0; n < 4; n++) begin
    wait_publish();
    reg_read(REG_WINDOW_MEAS, source);
    reg_read_check(REG_AVG1, source, 32'hFFFF_FFFF, "fresh telemetry");
  end

  // One rail goes silent
  u_telemetry.rail_on[rail] = 1'b0;
  for (int n = 0; n < 4; n++) wait_publish();
  reg_read_check(REG_STATUS, 32'((1 << ST_TELEM_STALE) | (1 << ST_STALE_NOW)),
                 32'((1 << ST_TELEM_STALE) | (1 << ST_STALE_NOW)), "rail stale");
  check(irq, "no interrupt for the stale rail");
  for (int n = 0; n < 3; n++) begin
    wait_publish();
    reg_read(REG_WINDOW_EST, source);
    reg_read_check(REG_AVG1, source, 32'hFFFF_FFFF, "stale telemetry");
  end

  // Samples return: the rail is fresh after its next window
  u_telemetry.rail_on[rail] = 1'b1;
  for (int n = 0; n < 3; n++) wait_publish();
  reg_read_check(REG_STATUS, 0, 32'(1 << ST_STALE_NOW), "samples back");
  reg_write(REG_STATUS, 32'(1 << ST_TELEM_STALE));
  cycles(3);
  check(!irq, "interrupt still high after the clear");
  wait_publish();
  reg_read(REG_WINDOW_MEAS, source);
  reg_read_check(REG_AVG1, source, 32'hFFFF_FFFF, "fresh again");

  // TELEM_TIMEOUT 0 never turns a rail stale, and dropped samples are only counted
  reg_write(REG_TELEM_TIMEOUT, 0);
  commit_and_wait();
  u_telemetry.rail_on[rail] = 1'b0;
  u_telemetry.bad_on = 1'b1;
  for (int n = 0; n < 5; n++) wait_publish();
  u_telemetry.bad_on = 1'b0;
  cycles(1000);
  reg_read_check(REG_STATUS, 32'(1 << ST_TELEM_DROPPED), 32'((1 << ST_STALE_NOW) | (1 << ST_TELEM_DROPPED)),
                 "timeout off");
  reg_read(REG_TELEM_DROPPED, data);
  check(data == u_telemetry.sent[NUM_RAILS], $sformatf("TELEM_DROPPED %0d, %0d sent", data,
                                                         u_telemetry.sent[NUM_RAILS]));
endtask

// Peak ceiling from a current sample and from a window estimate
task automatic test_peak_current();
  longint trigger;
  longint third_end;
  logic [31:0] data;
  longint seen;
  begin_test();
  force_all(150);
  reg_write(icc_max_reg(0), 500);
  reg_write(REG_PEAK_RATIO, 20000);
  reg_write(REG_PEAK_HOLD, 2);
  reg_write(REG_RAMP_STEP, 8192);
  reg_write(REG_RAMP_INTERVAL, 4);
  reg_write(REG_WINDOW, 1024);
  enable_dpc(CTRL_W'((1 << CTRL_DROOP_EN) | (1 << CTRL_PEAK_CURRENT_EN)));
  cycles(30);

  // At ICC_MAX nothing happens, one above it the ceiling acts from k + 2
  u_telemetry.inject(0, 1600, 500);
  cycles(20);
  reg_read_check(REG_STATUS, 0, 32'(1 << ST_PEAK) | 32'(1 << ST_PEAK_NOW), "sample at ICC_MAX");
  if (window_end_from(cycle) - cycle < 40) cycles(60);
  align();
  trigger = cycle;
  u_telemetry.inject(0, 1600, 501);
  for (int d = 0; d < NUM_DOMAINS; d++) fork
    automatic int domain = d;
    expect_ratio_at(domain, trigger + 5, 20000);
  join_none
  wait fork;

  // The ceiling ends at the third window end after the trigger
  third_end = window_end_from(trigger + 2) + 2 * window_length;
  reg_read_at(third_end - 4, REG_STATUS, data);
  check(data[ST_PEAK] && data[ST_PEAK_NOW], $sformatf("STATUS 0x%08h before the third window end", data));
  reg_read_at(third_end + 1, REG_STATUS, data);
  check(!data[ST_PEAK_NOW], $sformatf("STATUS 0x%08h after the third window end", data));
  wait_ratio(0, RATIO_ONE, 200, seen);

  // A trigger at a window end reloads the counter
  reg_write(REG_STATUS, 32'h3FF);
  trigger = window_end_from(cycle + 10);
  at_cycle(trigger - 1);
  u_telemetry.inject(0, 1600, 4095);
  third_end = window_end_from(trigger + 1) + 2 * window_length;
  reg_read_at(third_end - 4, REG_STATUS, data);
  check(data[ST_PEAK_NOW], $sformatf("STATUS 0x%08h, peak gone before the third window end", data));
  cycles(200);

  // Window estimate above PEAK_ENERGY, with a leakage that fixes the estimate
  for (int d = 0; d < NUM_DOMAINS; d++) reg_write(domain_reg(d, DREG_LEAKAGE), 1000);
  reg_write(REG_PEAK_ENERGY, 1000 * NUM_DOMAINS - 1);
  reg_write(REG_CTRL, 32'h1 | 32'(1 << CTRL_PEAK_ENERGY_EN));
  commit_and_wait();
  wait_publish();
  wait_publish();
  reg_read_check(REG_STATUS, 32'(1 << ST_PEAK_NOW), 32'(1 << ST_PEAK_NOW), "estimate above PEAK_ENERGY");
  reg_read_check(domain_reg(0, DREG_RATIO), 20000);
  reg_write(REG_PEAK_ENERGY, 1000 * NUM_DOMAINS);
  commit_and_wait();
  for (int n = 0; n < 4; n++) wait_publish();
  reg_read_check(REG_STATUS, 0, 32'(1 << ST_PEAK_NOW), "estimate at PEAK_ENERGY");

  // Disabled, a sample above ICC_MAX is only taken as the rail's latest
  reg_write(REG_CTRL, 32'(1 << CTRL_PEAK_CURRENT_EN));
  commit_and_wait();
  reg_write(REG_STATUS, 32'h3FF);
  u_telemetry.inject(0, 1600, 4095);
  cycles(10);
  reg_read_check(REG_STATUS, 0, 32'(1 << ST_PEAK) | 32'(1 << ST_PEAK_NOW), "disabled");
endtask

// Review case D3, first part: a commit in and before the last cycle of a window
task automatic test_commit_at_window_end();
  longint last;
  logic [31:0] data;
  begin_test();
  reg_write(REG_WINDOW, 1024);
  reg_write(REG_RAMP_STEP, 65536);
  enable_dpc(0);
  cycles(100);

  // Pending in the last cycle: moves at its end, the ratio shows it at w + 4
  reg_write(domain_reg(0, DREG_SW_RATIO), 30000);
  last = window_end_from(cycle + 20);
  reg_write_at(last - 4, REG_COMMIT, 1);
  reg_read_at(last, REG_STATUS, data);
  check(data[ST_COMMIT_PENDING], "commit not pending in the last cycle of its window");
  expect_ratio_at(0, last + 4, 30000);
  reg_read_check(REG_STATUS, 0, 32'(1 << ST_COMMIT_PENDING), "commit done");

  // Written in the last cycle: waits for the next window end
  reg_write(domain_reg(0, DREG_SW_RATIO), 20000);
  last = window_end_from(cycle + 20);
  reg_write_at(last, REG_COMMIT, 1);
  reg_read_at(last + 2, REG_STATUS, data);
  check(data[ST_COMMIT_PENDING], "commit written in the last cycle did not wait");
  expect_ratio_at(0, last + window_length + 4, 20000);

  // Disabling is a commit: the gates open at the window end
  reg_write(REG_CTRL, 0);
  last = window_end_from(cycle + 20);
  reg_write_at(last - 1, REG_COMMIT, 1);
  expect_ratio_at(0, last + 3, RATIO_ONE);
  cycles(20);
  for (longint k = last + 2; k < last + 16; k++) check(enable_at(0, k), $sformatf("E(%0d) 0 while disabled", k));
endtask

// Review case D3, second part: a window-length change under a capped load. Software scales
// the limits and leakage with the length and moves PI_SHIFT by two, all in one commit.
task automatic window_change(input int from, input int to, input int settle_windows, input int after_windows);
  longint average[$];
  int cap[$];
  logic [31:0] previous;
  logic [31:0] data;
  longint limit;
  int cap_before;
  int scale;
  scale = cap_scale(1024);
  begin_test();
  load_pi_gains();
  cap_setup(from, scale, from == 4096 ? 2 : 0);
  reg_write(REG_PL1, CAP_PL1 * from / 1024);
  reg_write(REG_PL2, 32'hFFFF_FFFF);
  enable_dpc(CTRL_W'((1 << CTRL_CAP_EN) | (1 << CTRL_PL1_EN)));
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, 1.0);
  collect_windows(settle_windows, average, cap);
  check(cap[cap.size()-1] < RATIO_ONE, "load not capped before the change");
  cap_before = cap[cap.size()-1];

  // The commit lands mid-window and moves at the next window end
  cycles(from / 3);
  limit = CAP_PL1 * to / 1024;
  reg_write(REG_WINDOW, to);
  reg_write(REG_PL1, limit);
  for (int d = 0; d < NUM_DOMAINS; d++) reg_write(domain_reg(d, DREG_LEAKAGE), CAP_LEAKAGE * scale * to / 4096);
  reg_write(REG_PI_SHIFT, pi_shift + (to == 4096 ? 2 : 0));
  reg_read(REG_AVG1, previous);
  commit_and_wait();

  // The window that ends at the change keeps the averages and the cap
  average.delete();
  cap.delete();
  collect_windows(1, average, cap);
  check(average[0] == longint'(previous), $sformatf("AVG1 moved from %0d to %0d at the length change", previous,
                                                  average[0]));
  check(cap[0] == cap_before, $sformatf("cap ratio moved from %0d to %0d at the length change", cap_before, cap[0]));

  // The first window of the new length restarts the averages from its own energy
  wait_publish();
  reg_read(REG_WINDOW_EST, data);
  reg_read_check(REG_AVG1, data, 32'hFFFF_FFFF, "restart");

  // No excursion past the settling band afterwards
  average.delete();
  cap.delete();
  collect_windows(after_windows, average, cap);
  foreach (average[n])
    check(average[n] > limit * 95 / 100 && average[n] < limit * 105 / 100,
          $sformatf("A1 %0d against PL1 %0d in window %0d after the change", average[n], limit, n + 2));
endtask

task automatic test_window_change_up();
  window_change(1024, 4096, 180, 30);
endtask

task automatic test_window_change_down();
  window_change(4096, 1024, 100, 60);
endtask

// Review case D4: 64-bit totals across low-word wraps, read as pairs
task automatic test_counter_wrap_pairs();
  longint unsigned total;
  longint unsigned count;
  longint unsigned measured;
  longint unsigned per_window;
  longint publish;
  logic [31:0] low;
  logic [31:0] high;
  begin_test();
  reg_write(domain_reg(0, DREG_LEAKAGE), 32'hFFFF_FFFF);
  reg_write(weight_reg(0, 0), 1);
  u_load.paced[0] = 1'b1;
  u_load.set_rates(0, 1.0);
  reg_write(REG_TELEM_SCALE, 65535);
  reg_write(REG_WINDOW, 1024);
  for (int r = 0; r < NUM_RAILS; r++) begin
    u_telemetry.fixed_voltage[r] = 4095;
    u_telemetry.fixed_current[r] = 4095;
  end
  u_telemetry.start(300, 0);
  cycles(700);
  enable_dpc();
  per_window = 0;
  for (int r = 0; r < NUM_RAILS; r++) per_window += (64'd1024 * 64'd4095 * 64'd4095 * 64'd65535) >> 20;
  if (per_window > 64'hFFFF_FFFF) per_window = 64'hFFFF_FFFF;

  for (int n = 0; n < 40; n++) begin
    wait_publish();
    read_pair(REG_WINDOW_COUNT_LO, count);
    read_pair(REG_ENERGY_EST_LO, total);
    check(total == count * 64'hFFFF_FFFF, $sformatf("ENERGY_EST %0d after %0d saturated windows", total, count));
    read_pair(REG_ENERGY_MEAS_LO, measured);
    check(measured == count * per_window, $sformatf("ENERGY_MEAS %0d after %0d windows of %0d", measured, count,
                                                    per_window));

    // A low read in cycle w + 128 returns the total before the publish, one in w + 129 after it
    if (n % 4 == 1 || n % 4 == 3) begin
      longint unsigned expected;
      publish = window_end_from(cycle + 10) + 128 + (n % 4 == 3);
      expected = (count + (n % 4 == 3)) * 64'hFFFF_FFFF;
      reg_read_at(publish, REG_ENERGY_EST_LO, low);
      reg_read(REG_ENERGY_EST_HI, high);
      check({high, low} == expected, $sformatf("pair read in cycle w + %0d gave %0d, expected %0d",
                                               128 + (n % 4 == 3), {high, low}, expected));
    end

    // The leakage alone is 2^32 - 1, which fits, so the first events make the estimate saturate
    if (n == 7) begin
      reg_read_check(REG_STATUS, 0, 32'(1 << ST_SATURATED), "estimate of exactly 2^32 - 1");
      u_load.set_activity(0, 1.0);
    end
  end
  reg_read_check(REG_STATUS, 32'(1 << ST_SATURATED), 32'(1 << ST_SATURATED), "saturated estimate");
  $display("%0d windows: estimate total %0d, measured total %0d", count, total, measured);
endtask

// Window energies against the ports, with random weights, leakage and telemetry
task automatic test_window_accuracy();
  logic [11:0] results[7] = '{REG_WINDOW_EST, REG_WINDOW_MEAS, REG_AVG1, REG_AVG2, REG_MARGIN1, REG_MARGIN2,
                              REG_CAP_RATIO};
  begin_test();
  load_pi_gains();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int e = 0; e < NUM_EVENTS; e++) reg_write(weight_reg(d, e), pick(0, 65535));
    reg_write(domain_reg(d, DREG_LEAKAGE), pick(0, 1 << 20));
    u_load.set_activity(d, 0.2 + 0.2 * d);
    u_load.set_rates(d, 0.3 + 0.1 * d);
  end
  reg_write(REG_WINDOW, 1024 + pick(0, 2000));
  reg_write(REG_TELEM_SCALE, pick(1, 65535));
  reg_write(REG_TAU, (pick(0, 15) << 8) | pick(0, 15));
  reg_write(REG_PL1, pick(1, 1 << 30));
  reg_write(REG_PL2, pick(1, 1 << 30));
  reg_write(REG_PI_GAIN, (pi_ki << 16) | (pi_kp & 32'hFFFF));
  reg_write(REG_PI_SHIFT, pi_shift + 4);
  u_telemetry.start(pick(50, 900), pick(0, 30));
  u_telemetry.bad_on = 1'b1;
  u_sensors.set_noise(3);
  enable_dpc(CTRL_W'(32'h7F));
  for (int n = 0; n < 30; n++) begin
    if (n % 10 == 9) for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, real'(pick(0, 100)) / 100.0);
    wait_publish();

    // Read back for the model, which compares every response
    foreach (results[j]) begin
      logic [31:0] data;
      reg_read(results[j], data);
    end
  end

  // The monitor checks a publish at the same falling edge, so its count is read a cycle later
  cycles(1);
  $display("windows: %0d published energies equal to the sums from the ports, results of each read for the model",
           energy_checked);
  check(energy_checked >= 30 && energy_checked == monitor_publishes,
        $sformatf("only %0d of %0d windows checked", energy_checked, monitor_publishes));
endtask

// Cap reference for the directed cap tests. Every weight is 0 and K1 and K2 are 0, so each window's
// estimate is the sum of the leakages and both averages equal it.
longint cap_integrator = longint'(RATIO_ONE) << 16;
int cap_expected = RATIO_ONE;
int cap_published = RATIO_ONE;

function automatic longint saturate_signed32(input longint value);
  return value > 64'sh7FFF_FFFF ? 64'sh7FFF_FFFF : (value < -64'sh8000_0000 ? -64'sh8000_0000 : value);
endfunction

function automatic longint leakage_estimate();
  longint total;
  total = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) total += longint'(active_reg(domain_reg(d, DREG_LEAKAGE)));
  return saturate32(total);
endfunction

function automatic logic cap_running();
  logic [31:0] control;
  control = active_reg(REG_CTRL);
  return control[CTRL_EN] && control[CTRL_CAP_EN] && (control[CTRL_PL1_EN] || control[CTRL_PL2_EN]);
endfunction

function automatic void cap_reference_off();
  cap_integrator = longint'(RATIO_ONE) << 16;
  cap_expected = RATIO_ONE;
endfunction

// One PI update of the cap. It returns the cap ratio, and the whole part of I + p and the
// integral step q that the hold decision saw.
function automatic int cap_pi_update(inout longint integrator, input longint margin, input longint kp,
                                     input longint ki, input int shift, input longint floor_ratio,
                                     output longint whole, output longint q);
  longint p;
  longint upper;
  longint ratio;
  upper = longint'(RATIO_ONE) << 16;
  p = (kp * margin) >>> shift;
  q = (ki * margin) >>> shift;
  whole = (integrator + p) >>> 16;
  if (!((whole >= RATIO_ONE && q > 0) || (whole <= floor_ratio && q < 0))) integrator += q;
  if (integrator < floor_ratio << 16) integrator = floor_ratio << 16;
  if (integrator > upper) integrator = upper;
  ratio = (integrator + p) >>> 16;
  return int'(ratio < floor_ratio ? floor_ratio : (ratio > RATIO_ONE ? RATIO_ONE : ratio));
endfunction

// Hold decision of the last reference window
longint cap_whole;
longint cap_increment;

// One window computation with the active settings of cycle w + 1. No test here commits a new
// WINDOW while the cap runs, so no window is skipped.
function automatic void cap_reference_window();
  logic [31:0] control;
  logic [31:0] gains;
  longint estimate;
  longint margin;
  longint floor_ratio;
  longint kp;
  longint ki;
  int shift;
  if (!cap_running()) begin
    cap_reference_off();
    return;
  end
  control = active_reg(REG_CTRL);
  gains = active_reg(REG_PI_GAIN);
  estimate = leakage_estimate();
  margin = 64'sh7FFF_FFFF;
  if (control[CTRL_PL1_EN]) margin = saturate_signed32(longint'(active_reg(REG_PL1)) - estimate);
  if (control[CTRL_PL2_EN]) begin
    longint second;
    second = saturate_signed32(longint'(active_reg(REG_PL2)) - estimate);
    if (!control[CTRL_PL1_EN] || second < margin) margin = second;
  end
  floor_ratio = longint'(active_reg(REG_RATIO_MIN) & 32'h1FFFF);
  floor_ratio = floor_ratio < RATIO_FLOOR ? RATIO_FLOOR : (floor_ratio > RATIO_ONE ? RATIO_ONE : floor_ratio);
  kp = longint'($signed(gains[15:0]));
  ki = longint'($signed(gains[31:16]));
  shift = int'(active_reg(REG_PI_SHIFT) & 32'h1F);
  cap_expected = cap_pi_update(cap_integrator, margin, kp, ki, shift, floor_ratio, cap_whole, cap_increment);
endfunction

// Next publish against the reference, and CAP_RATIO read after it
task automatic cap_window_check(input string what);
  wait_publish();
  cap_published = int'(trace_window_cap);
  cap_reference_window();
  check(cap_published == cap_expected,
        $sformatf("%s: cap ratio %0d published, expected %0d", what, cap_published, cap_expected));
  reg_read_check(REG_CAP_RATIO, cap_expected, 32'hFFFF_FFFF, what);
endtask

task automatic cap_windows(input int count, input string what);
  for (int n = 0; n < count; n++) cap_window_check(what);
endtask

// Constant estimate, K1 = K2 = 0 and the given gains, enabled with the cap on PL1
task automatic cap_reference_setup(input longint leakage, input int kp, input int ki, input int shift,
                                   input int ratio_min, input longint limit);
  cap_reference_off();
  reg_write(domain_reg(0, DREG_LEAKAGE), 32'(leakage));
  reg_write(REG_WINDOW, 1024);
  reg_write(REG_TAU, 0);
  reg_write(REG_PI_GAIN, (ki << 16) | (kp & 32'hFFFF));
  reg_write(REG_PI_SHIFT, shift);
  reg_write(REG_RATIO_MIN, ratio_min);
  reg_write(REG_PL1, 32'(limit));
  enable_dpc(CTRL_W'((1 << CTRL_CAP_EN) | (1 << CTRL_PL1_EN)));
endtask

// Settings moved by a commit at the next window end, which the next publish already uses
task automatic cap_commit_limit(input longint limit);
  reg_write(REG_PL1, 32'(limit));
  commit_and_wait();
endtask

// Review case P2: a long positive margin with a large KI, then a limit drop. An integrator wound
// past its clamp would keep the cap at 65536 for many windows, so the cap must fall at the first
// window under the new limit, and rise at the first window after the opposite case.
task automatic test_cap_clamp_release();
  begin_test();
  load_pi_gains();
  cap_reference_setup(100000, 0, 32767, 0, 20000, 32'hFFFF_FFFF);
  cap_windows(12, "positive margin");
  check(cap_expected == RATIO_ONE, "cap below 65536 with a positive margin");

  cap_commit_limit(99000);
  cap_window_check("first window after the drop");
  check(cap_published < RATIO_ONE, $sformatf("cap ratio %0d at the first window after the limit drop",
                                             cap_published));
  $display("cap after the limit drop: %0d at the first window", cap_published);

  // The same at the lower clamp
  cap_commit_limit(1);
  cap_windows(12, "negative margin");
  check(cap_expected == 20000, $sformatf("cap %0d, not at RATIO_MIN", cap_expected));
  cap_commit_limit(100100);
  cap_window_check("first window after the rise");
  check(cap_published > 20000, $sformatf("cap ratio %0d at the first window after the limit rise", cap_published));
  $display("cap after the limit rise: %0d at the first window", cap_published);

  // The design's gains from the same wound state
  cap_commit_limit(1);
  cap_windows(4, "negative margin");
  reg_write(REG_PI_GAIN, (pi_ki << 16) | (pi_kp & 32'hFFFF));
  reg_write(REG_PI_SHIFT, pi_shift);
  cap_commit_limit(200000);
  cap_windows(12, "design gains");
  check(cap_expected == RATIO_ONE, $sformatf("cap %0d with the design gains after 12 windows", cap_expected));
endtask

// Review case P3: a commit that turns the cap off while capped. The cap ratio is 65536 from the
// cycle after the commit's window end w + 1, so a RAMP_STEP of 65536 at RAMP_INTERVAL 1 shows
// every domain at 65536 in cycle w + 5. No publish is needed, and the skipped window of a
// WINDOW change does not delay it.
task automatic cap_off_case(input logic [CTRL_W-1:0] bits, input int window, input longint read_first,
                            input int read_value);
  longint last;
  logic [31:0] data;
  logic [31:0] status;
  reg_write(REG_CTRL, 32'(bits) | 1);
  reg_write(REG_WINDOW, window);
  last = window_end_from(cycle + 30);
  reg_write_at(last - 4, REG_COMMIT, 1);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    fork
      automatic int domain = d;
      expect_ratio_at(domain, last + 5, RATIO_ONE);
    join_none
  end
  reg_read_at(last + read_first, REG_CAP_RATIO, data);
  check(data == read_value, $sformatf("CAP_RATIO %0d in cycle w + %0d, expected %0d", data, read_first,
                                      read_value));
  wait fork;
  reg_read(REG_STATUS, status);
  check(!status[ST_CAP_LIMITING], $sformatf("STATUS 0x%08h with the cap off", status));
  reg_write(REG_STATUS, 32'(1 << ST_CAP_ACTIVE));
  cap_window_check("window of the commit");
  reg_read_check(REG_STATUS, 0, 32'((1 << ST_CAP_ACTIVE) | (1 << ST_CAP_LIMITING)), "published with the cap off");
  $display("cap off by a commit at window end %0d: CAP_RATIO %0d in w + %0d, every domain at 65536 in w + 5", last,
           data, read_first);
endtask

task automatic recap(input int windows);
  reg_write(REG_CTRL, 32'h1 | 32'(1 << CTRL_CAP_EN) | 32'(1 << CTRL_PL1_EN));
  commit_and_wait();
  cap_windows(windows, "capped again");
  check(cap_expected == 30000, $sformatf("cap %0d before the commit, expected RATIO_MIN", cap_expected));
endtask

task automatic test_cap_off_commit();
  begin_test();
  reg_write(REG_RAMP_STEP, RATIO_ONE);
  reg_write(REG_RAMP_INTERVAL, 1);
  cap_reference_setup(100000, 0, 32767, 0, 30000, 60000);
  cap_windows(4, "capping");
  check(cap_expected == 30000, $sformatf("cap %0d, not at RATIO_MIN", cap_expected));

  // CAP_EN cleared: still capped in w + 1
  cap_off_case(CTRL_W'(1 << CTRL_PL1_EN), 1024, 1, 30000);
  recap(4);

  // Both limits cleared: 65536 from w + 2
  cap_off_case(CTRL_W'(1 << CTRL_CAP_EN), 1024, 2, RATIO_ONE);
  recap(4);

  // CAP_EN cleared with a new WINDOW, whose skipped window does not keep the cap
  cap_off_case(CTRL_W'(1 << CTRL_PL1_EN), 2048, 2, RATIO_ONE);
  recap(4);
endtask

// Review case P10: the widest gains of both signs, at both margin extremes and every shift
task automatic test_cap_gain_extremes();
  int kp_values[4] = '{-32768, 32767, -32768, 32767};
  int ki_values[4] = '{32767, -32768, -32768, 32767};
  int shifts[4] = '{0, 15, 30, 31};
  begin_test();
  cap_reference_setup(0, 0, 0, 0, 1024, 0);
  foreach (kp_values[j]) begin
    foreach (shifts[k]) begin
      int shift;
      shift = shifts[k];
      reg_write(REG_PI_GAIN, (ki_values[j] << 16) | (kp_values[j] & 32'hFFFF));
      reg_write(REG_PI_SHIFT, shift);

      // Margins of -2^31 and 2^31 - 1
      reg_write(domain_reg(0, DREG_LEAKAGE), 32'hFFFF_FFFF);
      cap_commit_limit(0);
      cap_windows(2, $sformatf("KP %0d KI %0d shift %0d, margin -2^31", kp_values[j], ki_values[j], shift));
      reg_write(domain_reg(0, DREG_LEAKAGE), 0);
      cap_commit_limit(32'hFFFF_FFFF);
      cap_windows(2, $sformatf("KP %0d KI %0d shift %0d, margin 2^31 - 1", kp_values[j], ki_values[j], shift));
    end
  end

  // Random gains, shifts, floors and margins
  for (int n = 0; n < 24; n++) begin
    reg_write(REG_PI_GAIN, $urandom());
    reg_write(REG_PI_SHIFT, pick(0, 31));
    reg_write(REG_RATIO_MIN, pick(0, 70000));
    reg_write(domain_reg(0, DREG_LEAKAGE), $urandom());
    cap_commit_limit($urandom());
    cap_windows(1, $sformatf("random gains %0d", n));
  end
endtask

// Review case P11: RATIO_MIN below the floor or above 65536 acts as its clamp, in the hold
// decision as well as in the output
task automatic test_ratio_min_clamp();
  int floors[6] = '{0, 500, 1023, 65537, 131071, 40000};
  begin_test();
  reg_write(REG_RAMP_STEP, RATIO_ONE);
  reg_write(REG_RAMP_INTERVAL, 1);
  cap_reference_setup(100000, 2000, 32767, 0, 0, 1);
  foreach (floors[j]) begin
    int effective;
    effective = floors[j] < RATIO_FLOOR ? RATIO_FLOOR : (floors[j] > RATIO_ONE ? RATIO_ONE : floors[j]);
    reg_write(REG_RATIO_MIN, floors[j]);
    cap_commit_limit(1);
    cap_windows(5, $sformatf("RATIO_MIN %0d, negative margin", floors[j]));
    check(cap_expected == effective, $sformatf("RATIO_MIN %0d: cap %0d, expected %0d", floors[j], cap_expected,
                                               effective));
    cycles(10);
    for (int d = 0; d < NUM_DOMAINS; d++) reg_read_check(domain_reg(d, DREG_RATIO), effective);

    // One window of positive margin leaves the clamp at once
    cap_commit_limit(100200);
    cap_windows(1, $sformatf("RATIO_MIN %0d, positive margin", floors[j]));
    check(effective == RATIO_ONE || cap_expected > effective,
          $sformatf("RATIO_MIN %0d: cap %0d stayed at the clamp", floors[j], cap_expected));
    $display("RATIO_MIN %0d acts as %0d: cap at %0d, %0d one window after the margin turned positive", floors[j],
             effective, effective, cap_expected);
  end
endtask

// Hold at the top clamp while I itself is below it. KP 4, KI 1 and PI_SHIFT 2 make p equal to the
// margin and q a quarter of it, so a margin of 2^32 - I + offset puts I + p at 2^32 + offset.
// Offsets 0 and 65535 are the ends of the ratio step of 65536, where the integrator must hold,
// and -1 lies in the step below, where it must take I + q.
localparam longint HOLD_LEAKAGE = 64'd1 << 24;
localparam longint HOLD_DROP = 64'd1 << 22;
localparam int HOLD_KP = 4;
localparam int HOLD_KI = 1;
localparam int HOLD_SHIFT = 2;

task automatic cap_top_case(input longint offset);
  longint upper;
  longint previous;
  longint alternative;
  longint whole;
  longint step;
  logic hold;
  int alternative_cap;
  string place;
  upper = longint'(RATIO_ONE) << 16;
  hold = offset >= 0;
  place = $sformatf("I + p at 2^32 %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  previous = cap_integrator;
  check(previous < upper, "integrator at its clamp before the case");
  cap_commit_limit(HOLD_LEAKAGE + upper - previous + offset);
  cap_window_check(place);
  check(cap_whole == (hold ? RATIO_ONE : RATIO_ONE - 1) && cap_increment > 0,
        $sformatf("%s: whole part %0d with q %0d", place, cap_whole, cap_increment));
  check(cap_integrator == (hold ? previous : previous + cap_increment),
        $sformatf("%s: integrator %0d from %0d", place, cap_integrator, previous));
  check(cap_published == RATIO_ONE, $sformatf("%s: cap ratio %0d", place, cap_published));

  // A negative margin brings the output off the clamp, where the alternative outcome would show
  alternative = hold ? (previous + cap_increment > upper ? upper : previous + cap_increment) : previous;
  alternative_cap = cap_pi_update(alternative, -HOLD_DROP, HOLD_KP, HOLD_KI, HOLD_SHIFT, RATIO_FLOOR, whole, step);
  cap_commit_limit(HOLD_LEAKAGE - HOLD_DROP);
  cap_window_check($sformatf("negative margin after %s", place));
  check(alternative_cap != cap_expected,
        $sformatf("%s: cap ratio %0d whether or not the integrator held", place, cap_expected));
  $display("%s with I %0d below the clamp: integrator %0s, next cap ratio %0d, %0d had it %0s", place,
           upper - previous, hold ? "held" : "took I + q", cap_published, alternative_cap, hold ? "moved" : "held");
  cap_windows(2, "negative margin");
endtask

task automatic test_cap_hold_at_top();
  begin_test();
  cap_reference_setup(HOLD_LEAKAGE, HOLD_KP, HOLD_KI, HOLD_SHIFT, RATIO_FLOOR, HOLD_LEAKAGE - HOLD_DROP);
  cap_windows(4, "integrator below the clamp");
  cap_top_case(0);
  cap_top_case(65535);
  cap_top_case(-1);
endtask
