// Sample grid under shedding, sharing per phase count, dead-phase detection limits

function automatic logic [NUM_PHASES-1:0] lowest_phases(input int count);
  logic [NUM_PHASES-1:0] mask;
  mask = '0;
  for (int p = 0; p < count && p < NUM_PHASES; p++) mask[p] = 1'b1;
  return mask;
endfunction

function automatic int phase_ctrl_word(input logic auto_on, input int debounce, input int phase_max);
  return (32'(auto_on) << 24) | (4 << 16) | (debounce << 8) | (phase_max << 4) | 1;
endfunction

// Voltage requests of rail 0, counted between boundaries. The first boundary is taken from the
// port grid and every later one follows request_period cycles after it.
logic watch_requests = 1'b0;
logic requests_armed = 1'b0;
int requests_expected = 0;
int requests_per_period = 0;
int request_step = 0;
int request_period = 0;
int request_errors = 0;
longint request_last = -1;
longint request_boundary = -1;

always @(posedge clk) begin
  if (!rst_n || !watch_requests) begin
    requests_armed = 1'b0;
    requests_per_period = 0;
    request_last = -1;
    request_boundary = -1;
  end else begin
    if (request_boundary < 0 && grid_count[0] == 0) request_boundary = u_trace.cycle;
    if (request_boundary >= 0 && u_trace.cycle == request_boundary) begin
      request_boundary += request_period;
      if (requests_armed && requests_per_period != requests_expected) begin
        errors++;
        if (request_errors++ < 10)
          $display("ERROR rail 0: %0d voltage requests in the period ending at cycle %0d, expected %0d",
                   requests_per_period, u_trace.cycle, requests_expected);
      end
      requests_armed = 1'b1;
      requests_per_period = 0;
    end
    if (vadc_start[0]) begin
      requests_per_period++;
      if (request_last >= 0) begin
        int gap;
        int last_gap;
        gap = int'(u_trace.cycle - request_last);
        last_gap = request_period - (requests_expected - 1) * request_step;
        if (gap != request_step && gap != last_gap) begin
          errors++;
          if (request_errors++ < 10)
            $display("ERROR rail 0: voltage requests %0d cycles apart at cycle %0d, expected %0d or %0d", gap,
                     u_trace.cycle, request_step, last_gap);
        end
      end
      request_last = u_trace.cycle;
    end
  end
end

// Isolated phases must stay off, watched every cycle
logic [NUM_PHASES-1:0] hold_off = '0;

always @(posedge clk) begin
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (rst_n && hold_off[p] && (pwm_high[p] || pwm_low[p] || stage_en[p])) begin
      errors++;
      $display("ERROR isolated phase %0d drives at cycle %0d: high %b low %b enable %b", p, u_trace.cycle,
               pwm_high[p], pwm_low[p], stage_en[p]);
      hold_off[p] = 1'b0;
    end
  end
end

task automatic expect_isolated(input int phase, input logic expected, input string where);
  logic [31:0] data;
  rd(phase_reg(phase, PREG_STATUS), data);
  if (expected)
    check(data[2:0] == PHASE_ISOLATED && data[7:4] == FAULT_DEAD,
          $sformatf("%s: phase %0d state %0d cause %0d, expected isolated as dead", where, phase, data[2:0], data[7:4]));
  else
    check(data[2:0] != PHASE_ISOLATED,
          $sformatf("%s: phase %0d isolated with cause %0d", where, phase, data[7:4]));
endtask

// Plant current of rail 0 over the port-grid periods, and its value at the first enable rise of a
// phase above PHASE_MIN. The sized add counts the rail current of the boundary that decides it, a
// sum of period averages, so the two periods before that boundary bound it.
logic watch_add = 1'b0;
real add_period_sum = 0.0;
int add_period_cycles = 0;
real add_period_mean = 0.0;
real add_period_mean_before = 0.0;
real add_low = 0.0;
real add_high = 0.0;
longint add_rise = -1;
logic [NUM_PHASES-1:0] add_enable_q = '0;

always @(posedge clk) begin
  if (!rst_n || !watch_add) begin
    add_period_sum = 0.0;
    add_period_cycles = 0;
    add_rise = -1;
  end else begin
    real total;
    total = 0.0;
    for (int p = 0; p < NUM_PHASES; p++) total += u_plant.current[p];
    if (grid_boundary[0] && add_period_cycles > 0) begin
      add_period_mean_before = add_period_mean;
      add_period_mean = add_period_sum / real'(add_period_cycles);
      add_period_sum = 0.0;
      add_period_cycles = 0;
    end
    add_period_sum += total;
    add_period_cycles++;
    if (add_rise < 0 && (stage_en & ~add_enable_q & ~lowest_phases(3)) != '0) begin
      add_rise = u_trace.cycle;
      add_low = add_period_mean < add_period_mean_before ? add_period_mean : add_period_mean_before;
      add_high = add_period_mean > add_period_mean_before ? add_period_mean : add_period_mean_before;
    end
  end
  add_enable_q <= stage_en;
end

// Shed from twelve phases to three at light load, then a load step while the add debounce runs.
// The grid must keep twelve requests per period all along.
task automatic test_shed_12_to_3_then_load_step();
  localparam real ADD_AMPS = 30.0;
  localparam real SHED_AMPS = 20.0;
  localparam real LIGHT_AMPS = 50.0;
  localparam real HEAVY_AMPS = 140.0;
  localparam int DEBOUNCE = 8;
  localparam int PERIOD = 600;
  // Margin on the plant current for the current ADC codes and the staggered period averages
  localparam real MARGIN = 3.0;
  int waited;
  int count;
  int fewest;
  int most;

  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0, PERIOD);
  wr(rail_reg(0, RREG_PHASE_LEVEL), (int'(SHED_AMPS * 16.0) << 16) | int'(ADD_AMPS * 16.0));
  commit(0);
  u_plant.set_load(0, LIGHT_AMPS, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  expect_count(0, 12, "before AUTO");
  rd_expect(rail_reg(0, RREG_STATUS), 12 << 20, 32'h00F0_0000);

  request_step = (PERIOD * int'(recip(4'(12)))) >> 16;
  request_period = PERIOD;
  requests_expected = 12;
  watch_requests = 1'b1;
  window(0, 1300, 1800);
  add_shed_monitor('1, PERIOD);

  // Shedding down to three
  wr(rail_reg(0, RREG_PHASE_CTRL), phase_ctrl_word(1'b1, DEBOUNCE, 12));
  commit(0);
  waited = 0;
  count = 12;
  while (count != 3 && waited < 200 * PERIOD) begin
    read_active_count(0, count);
    cycles(20);
    waited += 23;
  end
  expect_count(0, 3, "after shedding at light load");
  $display("shed 12 to 3 in %0d cycles", waited);

  // Load step while the rail runs on three phases. The add is decided on the rail current of its
  // boundary, which is still above the load while the output recovers.
  watch_add = 1'b1;
  u_plant.set_load(0, HEAVY_AMPS, 0.0);
  cycles((DEBOUNCE / 2) * PERIOD);
  expect_count(0, 3, "inside the add debounce");
  cycles(150000);
  check(add_rise >= 0, "no phase added after the load step");
  fewest = sized_count(add_low - MARGIN, ADD_AMPS, 12);
  most = sized_count(add_high + MARGIN, ADD_AMPS, 12);
  read_active_count(0, count);
  check(count >= fewest && count <= most,
        $sformatf("%0d phases at %0.0f A, expected %0d to %0d for a plant current of %0.1f to %0.1f A at the deciding boundary",
                  count, HEAVY_AMPS, fewest, most, add_low, add_high));
  $display("sized add at cycle %0d: plant current %0.1f to %0.1f A, %0d phases", add_rise, add_low, add_high, count);
  watch_add = 1'b0;
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the load step");
  $display("rail 0 between %0.4f and %0.4f V", vout_min[0], vout_max[0]);
  window_off(0);
  watch_requests = 1'b0;
endtask

// Sharing with N active phases out of twelve assigned, so the loop keeps its sample grid.
// ADC intervals of 10 and 16 cycles alternate, so every phase sees its own capture offset.
task automatic share_with_count(input int count, input real fraction, output real worst);
  localparam int PERIOD = 600;
  real mean[NUM_PHASES];
  real rail_mean;
  real load;
  logic [NUM_PHASES-1:0] mask;
  mask = lowest_phases(count);

  apply_reset();
  for (int p = 0; p < NUM_PHASES; p++) iadc_interval[p] = (p % 2 == 0) ? 10 : 16;
  setup_phases(3);
  setup_map('1, '0);
  setup_rail(0, PERIOD);
  wr(rail_reg(0, RREG_PHASE_CTRL), phase_ctrl_word(1'b0, 4, count));
  commit(0);
  load = fraction * PHASE_RATING * real'(count);
  u_plant.set_load(0, load, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);
  expect_count(0, count, "before sharing");

  // Sharing on from zero trims
  wr(rail_reg(0, RREG_SHARE), share_word(1'b1));
  commit(0);
  cycles(200 * PERIOD);

  measure_currents(10 * PERIOD, mean);
  rail_mean = 0.0;
  for (int p = 0; p < count; p++) rail_mean += mean[p];
  rail_mean /= real'(count);
  worst = 0.0;
  for (int p = 0; p < count; p++) begin
    real error;
    error = (mean[p] - rail_mean) / PHASE_RATING;
    if (error < 0.0) error = -error;
    if (error > worst) worst = error;
    check(error <= 0.03, $sformatf("N %0d load %0.0f A: phase %0d averages %0.2f A against the rail mean %0.2f A", count,
                                   load, p, mean[p], rail_mean));
  end
  for (int p = count; p < NUM_PHASES; p++)
    check(!stage_en[p], $sformatf("N %0d: phase %0d enabled beyond PHASE_MAX", count, p));
  $display("sharing N %0d load %0.0f A: worst phase %0.2f%% of rating from the mean", count, load, 100.0 * worst);
endtask

task automatic test_sharing_phase_counts();
  int counts[4] = '{2, 4, 6, 12};
  real worst;
  foreach (counts[k]) share_with_count(counts[k], 0.6, worst);
endtask

// Light load at 2 MHz puts the on-time near MIN_ON. DEAD_RIPPLE is half the smallest
// capture difference expected from the plant, after the off-slope lost over one 16-cycle
// ADC interval on each capture. DEAD_MIN_ON equals MIN_ON so that every pulse is judged.
task automatic test_min_duty_2mhz_no_false_dead();
  localparam int PERIOD = 300;
  localparam int ON_COUNTS = 20;
  localparam int MIN_ON = 16;
  localparam int VICTIM = 4;
  localparam real VOUT = 0.8;
  real ripple;
  real slope_loss;
  int dead_ripple;
  int high_cycles;
  real on_time;
  logic [NUM_PHASES-1:0] mask;
  logic [NUM_PHASES-1:0] isolated;
  mask = lowest_phases(6);

  ripple = (VIN - VOUT) / (INDUCTANCE * (1.0 + MISMATCH)) * real'(ON_COUNTS) * TIME_STEP / AMP_PER_CODE;
  slope_loss = 2.0 * VOUT / (INDUCTANCE * (1.0 - MISMATCH)) * 16.0 * TIME_STEP / AMP_PER_CODE;
  dead_ripple = int'((ripple - slope_loss) / 2.0);
  $display("ripple %0.1f codes, off-slope loss %0.1f codes, DEAD_RIPPLE %0d, DEAD_MIN_ON %0d", ripple, slope_loss,
           dead_ripple, MIN_ON);

  apply_reset();
  for (int p = 0; p < NUM_PHASES; p++) iadc_interval[p] = (p % 2 == 0) ? 16 : 10;
  setup_phases(3);
  setup_map(mask, '0);
  setup_rail(0, PERIOD);
  wr(REG_DEAD_CFG, (MIN_ON << 16) | dead_ripple);
  u_plant.set_load(0, 6.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);
  window(0, 1300, 1800);

  // On-time of phase 0 over 16 periods
  high_cycles = 0;
  for (int k = 0; k < 16 * PERIOD; k++) begin
    @(posedge clk);
    if (pwm_high[0]) high_cycles++;
  end
  on_time = real'(high_cycles) / 16.0;
  $display("phase 0 on-time %0.2f counts", on_time);
  check(on_time >= real'(MIN_ON) && on_time <= real'(ON_COUNTS + 4), $sformatf("on-time %0.2f counts, not near MIN_ON", on_time));

  // Long run, no isolation
  arm_irq(1 << IRQ_PHASE_ISO_BIT);
  for (int k = 0; k < 400 && !irq; k++) cycles(PERIOD);
  read_isolated(isolated);
  check((isolated & mask) == '0, $sformatf("healthy phases isolated: %03h", isolated & mask));
  for (int p = 0; p < 6; p++) expect_isolated(p, 1'b0, "after 400 periods");
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after 400 periods");

  // The same settings catch a real dead phase
  u_plant.dead[VICTIM] = 1'b1;
  cycles(2 * PERIOD);
  check(!pwm_high[VICTIM] && !pwm_low[VICTIM] && !stage_en[VICTIM],
        $sformatf("dead phase %0d not isolated within two periods", VICTIM));
  u_plant.dead[VICTIM] = 1'b0;
  cycles(PERIOD);
  expect_isolated(VICTIM, 1'b1, "after the dead phase");
  window_off(0);
endtask

// Dead phase (stage stops switching, no flag) injected at a point of the rail period, in
// quarters. Six phases run; at 400 kHz all twelve are assigned for a better loop margin.
// UV sits at 1000 codes because the soft-start lag at 2 MHz reaches below 1300 on entry to
// run, and the window below is the tighter check.
task automatic dead_phase_at(input int period, input int quarter);
  localparam int VICTIM = 2;
  logic [NUM_PHASES-1:0] mask;
  logic [NUM_PHASES-1:0] rest;
  longint injected;
  longint off_at;
  logic [31:0] data;
  mask = lowest_phases(6);
  rest = mask;
  rest[VICTIM] = 1'b0;

  apply_reset();
  setup_phases();
  setup_map(period == 1500 ? '1 : mask, '0);
  setup_rail(0, period, 1600, 1748, 1800, 1000);
  if (period == 1500) begin
    wr(rail_reg(0, RREG_PHASE_CTRL), phase_ctrl_word(1'b0, 4, 6));
    commit(0);
  end
  wr(REG_DEAD_CFG, (16 << 16) | 10);
  u_plant.set_load(0, 60.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(60000);
  check_no_isolation(mask, "before the failure");
  window(0, 1480, 1720);

  // Failure at the chosen point
  wait_grid(0, quarter * period / 4);
  injected = u_trace.cycle;
  u_plant.dead[VICTIM] = 1'b1;

  // Off within two periods and held off from then on
  off_at = -1;
  while (u_trace.cycle < injected + 2 * period) begin
    @(posedge clk);
    if (!pwm_high[VICTIM] && !pwm_low[VICTIM] && !stage_en[VICTIM]) begin
      off_at = u_trace.cycle;
      break;
    end
  end
  check(off_at >= 0, $sformatf("P %0d quarter %0d: phase %0d still driven two periods after it died", period, quarter,
                               VICTIM));
  if (off_at >= 0) hold_off[VICTIM] = 1'b1;
  $display("P %0d quarter %0d: phase %0d off %0d cycles after it died", period, quarter, VICTIM, off_at - injected);

  // Re-interleaved within four periods, then one pulse per period
  while (u_trace.cycle < injected + 4 * period) @(posedge clk);
  check_reinterleaved(rest, period);
  check_reinterleaved(rest, period);
  cycles(4 * period);
  check_reinterleaved(rest, period);

  // Cause gone, still off until the clear
  u_plant.dead[VICTIM] = 1'b0;
  cycles(10 * period);
  expect_isolated(VICTIM, 1'b1, $sformatf("P %0d quarter %0d", period, quarter));
  expect_state(0, RAIL_RUN, PROT_NORMAL, $sformatf("P %0d quarter %0d", period, quarter));
  window_off(0);
  hold_off[VICTIM] = 1'b0;
  wr(REG_PHASE_ISO, 1 << VICTIM);
  cycles(10);
  rd(phase_reg(VICTIM, PREG_STATUS), data);
  check(data[2:0] == PHASE_OFF, $sformatf("phase %0d state %0d after the clear, expected off", VICTIM, data[2:0]));
endtask

task automatic test_dead_phase_points_of_period();
  for (int quarter = 0; quarter < 4; quarter++) begin
    dead_phase_at(1500, quarter);
    dead_phase_at(300, quarter);
  end
endtask
