// Closed-loop regulation tests

task automatic expect_vout(input int rail, input int code, input int tolerance, input int length = 6000);
  real mean;
  measure_vout(rail, length, mean);
  check(mean > real'(code - tolerance) * VOLT_PER_CODE && mean < real'(code + tolerance) * VOLT_PER_CODE,
        $sformatf("rail %0d mean output %0.4f V, expected %0.4f V within %0d codes", rail, mean,
                  real'(code) * VOLT_PER_CODE, tolerance));
endtask

task automatic test_soft_start_regulates();
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1540, 1660);
  cycles(20000);
  expect_vout(0, 1600, 10);
  window_off(0);
endtask

task automatic test_load_steps_and_slew();
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1440, 1760);

  // Load steps up, down and a ramp
  u_plant.set_load(0, 40.0, 0.0);
  cycles(30000);
  u_plant.set_load(0, 10.0, 0.0);
  cycles(30000);
  u_plant.set_load(0, 70.0, 0.002);
  cycles(40000);

  // Slew up by 100 codes and back, windows widened with each target
  wr(rail_reg(0, RREG_VTARGET), 1700);
  wr(rail_reg(0, RREG_OV), (1800 << 16) | 1900);
  wr(rail_reg(0, RREG_UV), (4 << 16) | 1500);
  window(0, 1440, 1860);
  commit(0);
  wait_status(0, STATUS_SLEW_DONE_BIT, 1, 1, 40000, "slew done");
  cycles(20000);
  window(0, 1640, 1760);
  cycles(10000);
  window(0, 1440, 1860);
  wr(rail_reg(0, RREG_VTARGET), 1600);
  wr(rail_reg(0, RREG_OV), (1700 << 16) | 1800);
  wr(rail_reg(0, RREG_UV), (4 << 16) | 1400);
  commit(0);
  wait_status(0, STATUS_SLEW_DONE_BIT, 1, 1, 40000, "slew done");
  cycles(20000);
  window(0, 1540, 1660);
  cycles(10000);
  window(0, 1440, 1760);
  u_plant.set_load(0, 0.0, 0.0);
  cycles(20000);
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the load steps and slews");
endtask

// Duty limited to below what 0.8 V needs, then the limit is lifted
task automatic test_duty_clamp_windup();
  int clamp;
  int held;
  int above;
  int total;
  real clamped_volts;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0, 600, 1600, 3500, 1800, 400);
  clamp = 3600;
  wr(rail_reg(0, RREG_DUTY_LIMIT), clamp << 16);
  commit(0);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  cycles(60000);

  // No duty passes the clamp, and most sit on it. The filter's difference terms can
  // pull single duties below the clamp, so the model checks each one.
  held = 0;
  above = 0;
  total = 0;
  for (int k = 0; k < 30000; k++) begin
    @(posedge clk);
    if (duty_valid[0]) begin
      total++;
      if (duty[0] == 16'(clamp)) held++;
      if (duty[0] > 16'(clamp)) above++;
    end
  end
  check(held * 10 >= total, $sformatf("only %0d of %0d duties at the clamp", held, total));
  check(above == 0, $sformatf("%0d duties above the clamp of %0d", above, clamp));
  clamped_volts = u_plant.vout[0];
  check(clamped_volts < 0.72, $sformatf("output %0.4f V while clamped, expected it held low", clamped_volts));

  // Release, the output must recover without winding past OV
  wr(rail_reg(0, RREG_DUTY_LIMIT), (coef_dmax << 16) | coef_dmin);
  commit(0);
  // The frozen history answers the whole error at once when the limit is lifted
  window(0, 1000, 1640);
  cycles(60000);
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the release");
endtask

// Period commit in the middle of a period, both directions
// Every phase stays assigned so the sample grid is S = NUM_PHASES, PHASE_MAX limits N.
task automatic freq_change(input int phases);
  logic [NUM_PHASES-1:0] mask;
  mask = '0;
  for (int p = 0; p < phases; p++) mask[p] = 1'b1;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0, 1500);
  wr(rail_reg(0, RREG_PHASE_CTRL), (4 << 16) | (4 << 8) | (phases << 4) | 1);
  commit(0);
  u_plant.set_load(0, 5.0 * phases, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();

  for (int round = 0; round < 4; round++) begin
    int from;
    int to;
    from = (round % 2 == 0) ? 1500 : 300;
    to = (round % 2 == 0) ? 300 : 1500;

    // Request lands at a different point of the period each round
    wait_grid(0, (from / 3 + round * 97) % from);
    wr(rail_reg(0, RREG_PERIOD), to);
    window(0, 1400, 1800);
    commit(0);
    cycles(12 * 1500);
    expect_state(0, RAIL_RUN, PROT_NORMAL, $sformatf("after the change to %0d", to));
  end
  window_off(0);
endtask

task automatic test_freq_change_n4();
  freq_change(4);
endtask

task automatic test_freq_change_n12();
  freq_change(NUM_PHASES);
endtask

// Use case 1, rail 1 busy or idle while rail 0 regulates at a fixed load
task automatic rail_isolation(input logic busy);
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  setup_rail(1);
  u_plant.set_load(0, 30.0, 0.0);
  enable_rail(0);
  if (busy) enable_rail(1);
  cycles(100000);

  if (busy) begin
    // Add and shed on rail 1 from here on
    wr(rail_reg(1, RREG_PHASE_LEVEL), (int'(20.0 * 16.0) << 16) | int'(30.0 * 16.0));
    wr(rail_reg(1, RREG_PHASE_CTRL), (1 << 24) | (4 << 16) | (8 << 8) | (6 << 4) | 1);
    commit(1);
    add_shed_monitor(rail_phases(1), 600);

    // Load steps, sheds at 5 A and an add at 60 A
    u_plant.set_load(1, 5.0, 0.0);
    cycles(40000);
    u_plant.set_load(1, 60.0, 0.0);
    cycles(20000);
    u_plant.set_load(1, 5.0, 0.0);
    cycles(20000);

    // Bank swap to a rescaled bank 0
    write_bank(1, 0, 7, 8);
    wr(rail_reg(1, RREG_BANK), 0);
    commit(1);
    cycles(20000);

    // Voltage slews
    wr(rail_reg(1, RREG_VTARGET), 1700);
    wr(rail_reg(1, RREG_OV), (1800 << 16) | 1900);
    commit(1);
    cycles(30000);
    wr(rail_reg(1, RREG_VTARGET), 1500);
    wr(rail_reg(1, RREG_UV), (4 << 16) | 1300);
    commit(1);
    cycles(30000);

    // Stage fault on rail 1, cleared later
    add_shed_monitor_off(rail_phases(1));
    u_plant.fault_flag[NUM_PHASES - 1] = 1'b1;
    cycles(10000);
    u_plant.fault_flag[NUM_PHASES - 1] = 1'b0;
    wr(REG_PHASE_ISO, 1 << (NUM_PHASES - 1));
    cycles(20000);

    // One high sample trips OV on rail 1, which goes through crowbar and hiccup
    vadc_external[1] <= 1'b1;
    wait (vadc_start[1]);
    inject_sample(1, 2000);
    vadc_external[1] <= 1'b0;
    cycles(30000);
  end else begin
    cycles(200000);
  end

  window(0, 1560, 1640);
  cycles(5000);
  window_off(0);
endtask

task automatic test_rail_isolation_busy();
  rail_isolation(1'b1);
endtask

task automatic test_rail_isolation_idle();
  rail_isolation(1'b0);
endtask

// Small build or large, every phase of rail 0 regulating
task automatic test_all_phases_regulate();
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  u_plant.set_load(0, 10.0 * NUM_PHASES, 0.001);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1500, 1700);
  cycles(20000);
  window_off(0);
  for (int p = 0; p < NUM_PHASES; p++) check(pulse_count[p] > 50, $sformatf("phase %0d gave %0d pulses", p, pulse_count[p]));
endtask

// Design review: coefficient writes to both banks before, at and after a swap boundary
task automatic test_bank_swap_coef_writes();
  logic [31:0] status;
  logic [31:0] rdata;
  logic err;
  int accepted_old;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  u_plant.set_load(0, 30.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();

  // Bank 0 is free while bank 1 runs
  write_bank(0, 0, 7, 8);
  wr_refused(coef_reg(0, 1, 0), 32'(coef_set[0]));

  // Swap requested mid-period, then writes to both banks around the boundary
  for (int round = 0; round < 3; round++) begin
    int old_bank;
    int new_bank;
    old_bank = (round % 2 == 0) ? 1 : 0;
    new_bank = 1 - old_bank;
    wait_grid(0, 150 + 200 * round);
    wr(rail_reg(0, RREG_BANK), new_bank);
    wr(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);
    accepted_old = 0;
    for (int k = 0; k < 200; k++) begin
      apb_transfer(1'b1, coef_reg(0, k % 2, (k / 2) % NUM_COEFS), 32'(coef_set[(k / 2) % NUM_COEFS] * 3 / 4), 4'hF,
                   rdata, err);
      if (!err && (k % 2) == new_bank) check(0, $sformatf("write to bank %0d accepted during the swap to it", new_bank));
      if (!err && (k % 2) == old_bank) accepted_old++;
    end
    rd(rail_reg(0, RREG_STATUS), status);
    check(status[STATUS_SWAP_DONE_BIT] && status[STATUS_ACTIVE_BANK_BIT] == new_bank[0],
          $sformatf("status 0x%08h after the swap to bank %0d", status, new_bank));
    check(accepted_old > 0, "old bank never writable again after the swap");

    // Old bank rewritten in full for the next round
    write_bank(0, old_bank, 7 + round, 8);
    cycles(3000);
  end
  window(0, 1500, 1700);
  cycles(3000);
  window_off(0);
endtask

// Use case 4: a recorded sense sequence replayed open loop through the ADC port
function automatic int rail_offset_of(input string name);
  case (name)
    "PERIOD": return RREG_PERIOD;
    "VTARGET": return RREG_VTARGET;
    "SLEW": return RREG_SLEW;
    "DROOP": return RREG_DROOP;
    "DUTY_LIMIT": return RREG_DUTY_LIMIT;
    "BOOST": return RREG_BOOST;
    "OV": return RREG_OV;
    "UV": return RREG_UV;
    "PWM_TIMING": return RREG_PWM_TIMING;
    "PWM_MODE": return RREG_PWM_MODE;
    "PHASE_CTRL": return RREG_PHASE_CTRL;
    "SHARE": return RREG_SHARE;
    "BANK": return RREG_BANK;
    "VTRIM": return RREG_VTRIM;
    default: return -1;
  endcase
endfunction

function automatic int parse_number(input string text);
  if (text.len() > 2 && text.substr(0, 1) == "0x") return text.substr(2, text.len() - 1).atohex();
  return text.atoi();
endfunction

task automatic test_replay_case();
  string path;
  string line;
  string kind;
  string name;
  int fd;
  int value;
  int regs_offset[$];
  int regs_value[$];
  int coefs[2][NUM_COEFS];
  logic has_bank[2];
  int action_sample[$];
  string action_text[$];
  int raw[$];
  int target;
  real load;

  if (!$value$plusargs("CASE=%s", path)) begin
    check(0, "no case file given with +CASE");
    return;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    check(0, $sformatf("cannot open %s", path));
    return;
  end
  has_bank = '{1'b0, 1'b0};
  while (!$feof(fd)) begin
    if ($fgets(line, fd) == 0) break;
    if (line.len() < 2 || line[0] == "#") continue;
    void'($sscanf(line, "%s", kind));
    if (kind == "reg") begin
      string text;
      void'($sscanf(line, "%s %s %s", kind, name, text));
      value = parse_number(text);
      if (rail_offset_of(name) < 0) check(0, $sformatf("unknown register %s", name));
      else begin
        regs_offset.push_back(rail_offset_of(name));
        regs_value.push_back(value);
      end
    end else if (kind == "coef") begin
      int bank;
      int c[NUM_COEFS];
      void'($sscanf(line, "%s %d %d %d %d %d %d %d %d", kind, bank, c[0], c[1], c[2], c[3], c[4], c[5], c[6]));
      for (int k = 0; k < NUM_COEFS; k++) coefs[bank][k] = c[k];
      has_bank[bank] = 1'b1;
    end else if (kind == "at") begin
      int sample;
      int skip;
      void'($sscanf(line, "%s %d", kind, sample));
      skip = 3;
      while (skip < line.len() && line[skip] != " ") skip++;
      action_sample.push_back(sample);
      while (line.len() > 0 && (line[line.len() - 1] == "\n" || line[line.len() - 1] == " ")) line = line.substr(0, line.len() - 2);
      action_text.push_back(line.substr(skip + 1, line.len() - 1));
    end else if (kind == "v") begin
      int code;
      void'($sscanf(line, "%s %d %d %f", kind, code, target, load));
      raw.push_back(code);
    end
  end
  $fclose(fd);
  check(raw.size() > 0, "case without samples");

  apply_reset();
  setup_phases();
  setup_map('1, '0);

  // Bank 0 is active after reset, so it is loaded through a swap to bank 1
  for (int k = 0; k < NUM_COEFS; k++) wr(coef_reg(0, 1, k), 32'(has_bank[1] ? coefs[1][k] : coefs[0][k]));
  wr(rail_reg(0, RREG_BANK), 1);
  commit(0);
  for (int k = 0; k < NUM_COEFS; k++) wr(coef_reg(0, 0, k), 32'(coefs[0][k]));
  wr(rail_reg(0, RREG_VADC_TIMEOUT), 200);
  foreach (regs_offset[k]) wr(rail_reg(0, 8'(regs_offset[k])), regs_value[k]);
  commit(0);
  if (has_bank[1]) for (int k = 0; k < NUM_COEFS; k++) wr(coef_reg(0, 1, k), 32'(coefs[1][k]));

  // Every request is answered with the next recorded code
  vadc_external[0] <= 1'b1;
  enable_rail(0);
  for (int n = 0; n < raw.size(); n++) begin
    foreach (action_sample[k]) begin
      if (action_sample[k] == n) begin
        string action;
        action = action_text[k];
        if (action == "commit") begin
          wr(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);
        end else if (action.substr(0, 3) == "reg ") begin
          string text;
          void'($sscanf(action, "%s %s %s", kind, name, text));
          value = parse_number(text);
          wr(rail_reg(0, 8'(rail_offset_of(name))), value);
        end else begin
          check(0, $sformatf("unknown action '%s'", action));
        end
      end
    end
    while (!vadc_start[0]) @(posedge clk);
    cycles(6);
    inject_sample(0, raw[n]);
  end
  cycles(100);
  vadc_external[0] <= 1'b0;
endtask

// Commit timing after a change of P, at o_irq and in STATUS

longint timing_clock = 0;
longint timing_boundaries[$];
longint timing_request = -1;
longint timing_irq_rise = -1;
longint timing_last_pending = -1;
longint timing_first_clear = -1;
logic timing_irq_q = 1'b0;

// Cycles as the trace counts them. A boundary is the cycle before its request, and a read or write
// is judged in its first access cycle, the cycle before it completes.
always @(posedge clk) begin
  if (!rst_n) begin
    timing_clock = 0;
    timing_boundaries.delete();
    timing_request = -1;
    timing_irq_rise = -1;
    timing_last_pending = -1;
    timing_first_clear = -1;
    timing_irq_q = 1'b0;
  end else begin
    if (vadc_start[0] && grid_boundary[0]) timing_boundaries.push_back(timing_clock - 1);
    if (irq && !timing_irq_q) timing_irq_rise = timing_clock;
    if (psel && penable && pready && !pslverr && paddr == rail_reg(0, RREG_CTRL) && pwrite && pstrb[1] &&
        pwdata[CTRL_COMMIT_BIT])
      timing_request = timing_clock - 1;
    if (psel && penable && pready && !pwrite && paddr == rail_reg(0, RREG_STATUS)) begin
      if (prdata[STATUS_COMMIT_PENDING_BIT]) timing_last_pending = timing_clock - 1;
      else if (timing_first_clear < 0) timing_first_clear = timing_clock - 1;
    end
    timing_irq_q = irq;
    timing_clock++;
  end
end

function automatic logic timing_seen(input longint boundary);
  foreach (timing_boundaries[k]) if (timing_boundaries[k] == boundary) return 1'b1;
  return 1'b0;
endfunction

// A commit of rail 0 must move at the first boundary after both the request and ready, on the grid
// of P from base. COMMIT_PENDING falls in the cycle after that boundary, the commit-done bit follows
// a cycle later and o_irq one more, so o_irq rises exactly 3 cycles after the boundary.
task automatic timed_commit(input longint base, input int period, input longint ready, input string what,
                            output longint moved);
  logic [31:0] status;
  longint request;
  longint threshold;
  longint expected;
  longint limit;

  timing_irq_rise = -1;
  timing_last_pending = -1;
  timing_first_clear = -1;
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);
  request = timing_request;
  threshold = request > ready ? request : ready;
  expected = base + longint'(period) * ((threshold - base) / period + 1);
  check(expected - threshold >= 8,
        $sformatf("%s: the commit waits for cycle %0d, only %0d cycles before the boundary at %0d", what, threshold,
                  expected - threshold, expected));

  // Poll STATUS back to back
  limit = expected + 3000;
  apb_back_to_back = 1'b1;
  do rd(rail_reg(0, RREG_STATUS), status); while (status[STATUS_COMMIT_PENDING_BIT] && timing_clock < limit);
  apb_back_to_back = 1'b0;
  for (int k = 0; k < 8 && timing_irq_rise < 0; k++) @(posedge clk);
  cycles(2);

  $display("%s: requested %0d cycles after the base boundary, o_irq at +%0d, expected +%0d", what, request - base,
           timing_irq_rise - base, expected + 3 - base);
  check(!status[STATUS_COMMIT_PENDING_BIT], $sformatf("%s: commit still pending %0d cycles after the request", what,
                                                       timing_clock - request));
  check(timing_irq_rise == expected + 3,
        $sformatf("%s: o_irq rose %0d cycles after the base boundary, expected %0d (boundary +%0d)", what,
                  timing_irq_rise - base, expected + 3 - base, expected - base));
  check(timing_last_pending < expected + 1 && timing_first_clear >= expected + 1,
        $sformatf("%s: COMMIT_PENDING last seen at +%0d and first clear at +%0d, expected to fall at +%0d", what,
                  timing_last_pending - base, timing_first_clear - base, expected + 1 - base));
  check(timing_seen(expected), $sformatf("%s: no boundary request at +%0d", what, expected + 1 - base));
  moved = expected;
  wr(REG_IRQ_STATUS, 1 << IRQ_COMMIT_DONE_LSB);
endtask

// P goes from 1500 to a short period at boundary B, and the phases finish their 1500-count periods
// until B + (N - 1) * step(N). Commits that leave P alone still move at the next boundary, and one
// that changes P back to 1500 waits for the first boundary after the last slot has started.
task automatic period_change_round(input int short_period, input logic leave_alone);
  logic [NUM_PHASES-1:0] all_phases;
  longint previous;
  longint base;
  longint last_start;
  longint moved;
  int step;
  all_phases = '1;

  // Slots in place at 1500 before the change
  check_reinterleaved(all_phases, 1500);
  step = (1500 * (65536 / NUM_PHASES)) >> 16;

  // Short P from the next boundary on
  wait_grid(0, 700);
  previous = timing_boundaries[$];
  wr(rail_reg(0, RREG_PERIOD), short_period);
  timed_commit(previous, 1500, -1, $sformatf("P 1500 to %0d", short_period), base);
  last_start = base + (NUM_PHASES - 1) * step;

  // P left alone
  if (leave_alone) begin
    timed_commit(base, short_period, -1, "nothing changed", moved);
    wr(rail_reg(0, RREG_PERIOD), short_period);
    wr(rail_reg(0, RREG_SLEW), 2000);
    timed_commit(base, short_period, -1, "PERIOD rewritten and SLEW changed", moved);
  end

  // P back to 1500
  wr(rail_reg(0, RREG_PERIOD), 1500);
  timed_commit(base, short_period, last_start, $sformatf("P %0d to 1500", short_period), moved);
endtask

task automatic test_commit_after_period_change();
  int settled;

  // Rail 0 on every phase at 1500
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0, 1500);
  wr(rail_reg(0, RREG_PHASE_CTRL), (4 << 16) | (4 << 8) | (NUM_PHASES << 4) | 1);
  commit(0);

  u_plant.set_load(0, 5.0 * NUM_PHASES, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle_to_target(0, 150000, "before the commits", settled);

  window(0, 1400, 1800);
  arm_irq(1 << IRQ_COMMIT_DONE_LSB);

  period_change_round(300, 1'b1);
  cycles(3 * 1500);
  period_change_round(400, 1'b0);
  cycles(3 * 1500);

  window_off(0);
  $display("rail 0 between %0.4f V and %0.4f V through the commits", vout_min[0], vout_max[0]);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the commits");
endtask
