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
  reg_write(REG_TAU, 32'h104);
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
  horizon = 10 * 16;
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

  // Back to half load: the cap releases to the software ratio
  average.delete();
  cap.delete();
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, LOW_LOAD);
  collect_windows(horizon, average, cap);
  release_window = -1;
  for (int n = cap.size() - 1; n >= 0; n--) begin
    if (cap[n] != RATIO_ONE) break;
    release_window = n;
  end
  $display("cap release after the fall to 50%%: cap ratio 65536 from window %0d, limit %0d", release_window, horizon);
  check(release_window >= 0 && release_window < horizon, "cap not released within ten time constants");
  for (int d = 0; d < NUM_DOMAINS; d++) reg_read_check(domain_reg(d, DREG_RATIO), RATIO_ONE);
endtask

// PL1 and PL2 steps under a full load at WINDOW 1024
task automatic limit_step(input int limit_reg, input int tau, input int shift_extra, input logic [CTRL_W-1:0] bits);
  longint average[$];
  int cap[$];
  logic [31:0] data;
  longint held;
  begin_test();
  load_pi_gains();
  cap_setup(1024, cap_scale(1024), shift_extra);
  reg_write(REG_TAU, tau);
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
  limit_step(REG_PL1, 32'h104, 0, CTRL_W'((1 << CTRL_CAP_EN) | (1 << CTRL_PL1_EN)));
endtask

// The design's gains are for PL1, so PL2 with K2 = 1 takes them 16 times smaller
task automatic test_pl2_step();
  limit_step(REG_PL2, 32'h104, 4, CTRL_W'((1 << CTRL_CAP_EN) | (1 << CTRL_PL2_EN)));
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
  end
  reg_read_check(REG_STATUS, 32'(1 << ST_SATURATED), 32'(1 << ST_SATURATED), "saturated estimate");
  $display("%0d windows: estimate total %0d, measured total %0d", count, total, measured);
endtask

// Window energies against the ports, with random weights, leakage and telemetry
task automatic test_window_accuracy();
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
  end
  check(energy_checked >= 30, $sformatf("only %0d windows checked", energy_checked));
endtask
