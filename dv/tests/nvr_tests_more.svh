// Random traffic, protection corners, interrupts, telemetry and mode-change tests

// Seeds

int random_seed = 1;

task automatic seed_random();
  if (!$value$plusargs("SEED=%d", random_seed)) random_seed = 1;
  void'($urandom(random_seed));
  $display("seed %0d", random_seed);
endtask

function automatic int pick(input int low, input int high);
  return low + int'($urandom_range(high - low, 0));
endfunction

function automatic real magnitude(input real value);
  return value < 0.0 ? -value : value;
endfunction

// Port history for the checkers below, kept here so they do not race the trace writer
logic [NUM_PHASES-1:0] high_seen = '0;
always @(posedge clk) high_seen <= pwm_high;

// Address decode from the register map

function automatic logic is_mapped(input logic [11:0] addr);
  int index;
  int offset;
  if (addr[1:0] != 2'b00) return 1'b0;
  if (addr < RAIL_BASE) return addr <= REG_TIME;
  if (addr < COEF_BASE) begin
    index = int'(addr - RAIL_BASE) / int'(RAIL_STRIDE);
    offset = int'(addr - RAIL_BASE) % int'(RAIL_STRIDE);
    return index < NUM_RAILS && offset <= int'(RREG_FEEDFORWARD);
  end
  if (addr < PHASE_BASE) begin
    index = int'(addr - COEF_BASE) / int'(COEF_RAIL_STRIDE);
    offset = (int'(addr - COEF_BASE) % int'(COEF_BANK_STRIDE)) / 4;
    return index < NUM_RAILS && offset < NUM_COEFS;
  end
  index = int'(addr - PHASE_BASE) / int'(PHASE_STRIDE);
  offset = int'(addr - PHASE_BASE) % int'(PHASE_STRIDE);
  return index < NUM_PHASES && offset <= int'(PREG_TRIM);
endfunction

function automatic logic is_read_only(input logic [11:0] addr);
  int offset;
  if (addr == REG_ID || addr == REG_BUILD || addr == REG_FAULT_LOG || addr == REG_TIME) return 1'b1;
  if (addr == REG_PHASE_RAIL) return NUM_RAILS == 1;
  if (addr >= RAIL_BASE && addr < COEF_BASE) begin
    offset = int'(addr - RAIL_BASE) % int'(RAIL_STRIDE);
    return offset == int'(RREG_STATUS) || (offset >= int'(RREG_TELEM_V) && offset <= int'(RREG_WINDOW));
  end
  if (addr >= PHASE_BASE) begin
    offset = int'(addr - PHASE_BASE) % int'(PHASE_STRIDE);
    return offset >= int'(PREG_STATUS);
  end
  return 1'b0;
endfunction

function automatic logic [11:0] random_address();
  case (pick(0, 9))
    0: return 12'(pick(0, 15) * 4);
    1, 2: return rail_reg(pick(0, NUM_RAILS), 8'(pick(0, 27) * 4));
    3: return coef_reg(pick(0, NUM_RAILS), pick(0, 1), pick(0, 8));
    4, 5: return phase_reg(pick(0, NUM_PHASES), 5'(pick(0, 7) * 4));
    6: return 12'(pick(0, 1023) * 4);
    7: return 12'(pick(0, 4095));
    8: return rail_reg(0, 8'(pick(0, 25) * 4)) | 12'(pick(1, 3));
    default: return 12'(pick(0, 11) * 4);
  endcase
endfunction

// One transfer checked against the map. The model checks the rest from the trace.
task automatic checked_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic err);
  logic [31:0] rdata;
  apb_transfer(write, addr, data, strb, rdata, err);
  if (!is_mapped(addr)) begin
    check(err, $sformatf("%s of unmapped 0x%03h gave no PSLVERR", write ? "write" : "read", addr));
    if (!write) check(rdata == 0, $sformatf("refused read of 0x%03h returned 0x%08h", addr, rdata));
  end else if (!write) begin
    check(!err, $sformatf("read of 0x%03h refused", addr));
  end else if (is_read_only(addr)) begin
    check(err, $sformatf("write 0x%08h to read-only 0x%03h accepted", data, addr));
  end
endtask

// A map write is refused when a phase that changes moves to or from a rail that is on
function automatic logic map_write_refused(input logic [NUM_PHASES-1:0] old_assign, input logic [NUM_PHASES-1:0] old_rail,
                                           input logic [NUM_PHASES-1:0] new_assign, input logic [NUM_PHASES-1:0] new_rail,
                                           input logic [1:0] rails_on);
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (old_assign[p] != new_assign[p] || old_rail[p] != new_rail[p]) begin
      if (old_assign[p] && rails_on[NUM_RAILS > 1 ? old_rail[p] : 0]) return 1'b1;
      if (new_assign[p] && rails_on[NUM_RAILS > 1 ? new_rail[p] : 0]) return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic random_map_write(inout logic [NUM_PHASES-1:0] assign_now, input logic [1:0] rails_on,
                                input logic keep_running);
  logic [11:0] addr;
  logic [31:0] data;
  logic [3:0] strb;
  logic [NUM_PHASES-1:0] new_assign;
  logic [NUM_PHASES-1:0] new_rail;
  logic [NUM_PHASES-1:0] mask;
  logic err;
  addr = pick(0, 1) == 0 ? REG_PHASE_ASSIGN : REG_PHASE_RAIL;
  data = $urandom;
  strb = 4'(pick(0, 15));
  mask = NUM_PHASES'(strobe_mask(strb));

  // Half of them leave the running rail alone and so should be accepted
  if (keep_running) begin
    logic [NUM_PHASES-1:0] running;
    running = assign_now & ~map_rail;
    if (NUM_RAILS == 1) running = assign_now;
    if (addr == REG_PHASE_ASSIGN) data = data | 32'(running);
    else data = data & ~32'(running);
  end
  new_assign = assign_now;
  new_rail = map_rail;
  if (addr == REG_PHASE_ASSIGN) new_assign = (assign_now & ~mask) | (NUM_PHASES'(data) & mask);
  else if (NUM_RAILS > 1) new_rail = (map_rail & ~mask) | (NUM_PHASES'(data) & mask);
  checked_transfer(1'b1, addr, data, strb, err);
  if (addr == REG_PHASE_RAIL && NUM_RAILS == 1) return;
  check(err == map_write_refused(assign_now, map_rail, new_assign, new_rail, rails_on),
        $sformatf("map write 0x%08h strobes %b to 0x%03h with rails on %b: PSLVERR %0d", data, strb, addr, rails_on, err));
  if (!err && addr == REG_PHASE_ASSIGN) assign_now = new_assign;
endtask

// With every rail off anything goes except setting EN
task automatic random_traffic_off(input int count);
  logic [NUM_PHASES-1:0] assign_now;
  logic err;
  assign_now = '1;
  for (int n = 0; n < count; n++) begin
    logic [11:0] addr;
    logic [31:0] data;
    logic write;
    if (pick(0, 9) == 0) begin
      random_map_write(assign_now, 2'b00, 1'b0);
      continue;
    end
    addr = random_address();
    write = pick(0, 1);
    data = $urandom;
    if (pick(0, 3) == 0) data = data & 32'h0000_0FFF;
    if (addr >= RAIL_BASE && addr < COEF_BASE && (addr - RAIL_BASE) % RAIL_STRIDE == 0) data[CTRL_EN_BIT] = 1'b0;
    checked_transfer(write, addr, data, 4'(pick(0, 15)), err);
  end
endtask

// With rail 0 running, refused and legal accesses that leave its regulation alone
task automatic random_traffic_on(input int count);
  logic [NUM_PHASES-1:0] assign_now;
  logic [1:0] rails_on;
  logic err;
  assign_now = '1;
  rails_on = 2'b01;
  for (int n = 0; n < count; n++) begin
    int op;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    op = pick(0, 99);
    strb = 4'(pick(0, 15));
    data = $urandom;
    if (op < 25) begin
      checked_transfer(1'b0, random_address(), 0, 4'h0, err);
    end else if (op < 35) begin
      addr = random_address();
      for (int k = 0; k < 20 && is_mapped(addr) && !is_read_only(addr); k++) addr = random_address();
      if (!is_mapped(addr) || is_read_only(addr)) checked_transfer(1'b1, addr, data, strb, err);
    end else if (op < 45) begin
      random_map_write(assign_now, rails_on, pick(0, 1));
    end else if (op < 55 && NUM_RAILS > 1) begin

      // Rail 1 is off, so its shadow and commit act at once. EN is tried only without a healthy phase.
      addr = rail_reg(1, 8'(pick(1, 17) * 4));
      checked_transfer(1'b1, addr, data, strb, err);
      if (pick(0, 3) == 0) checked_transfer(1'b1, rail_reg(1, RREG_CTRL), 1 << CTRL_COMMIT_BIT, 4'hF, err);
      if ((assign_now & map_rail) == '0) begin
        checked_transfer(1'b1, rail_reg(1, RREG_CTRL), 1 << CTRL_EN_BIT, 4'hF, err);
        check(err, "EN accepted on rail 1 with no healthy assigned phase");
      end
    end else if (op < 70) begin

      // Rail 0 shadow rewritten with its own value, the target moved a little, then a commit
      int index;
      index = pick(2, 16);
      data = shadow[0][index];
      if (index == RREG_VTARGET / 4) data = pick(1590, 1610);
      checked_transfer(1'b1, rail_reg(0, 8'(index * 4)), data, index == RREG_VTARGET / 4 ? 4'hF : strb, err);
      if (pick(0, 2) == 0) begin
        checked_transfer(1'b1, rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1, strb | 4'b0011, err);
        check(!err, "commit request on the running rail refused");
        index = pick(2, 16);
        checked_transfer(1'b1, rail_reg(0, 8'(index * 4)), shadow[0][index], 4'hF, err);
      end
    end else if (op < 80) begin
      checked_transfer(1'b1, coef_reg(pick(0, NUM_RAILS - 1), pick(0, 1), pick(0, NUM_COEFS - 1)), data, strb, err);
    end else if (op < 88) begin
      case (pick(0, 3))
        0: addr = REG_IRQ_MASK;
        1: addr = REG_IRQ_STATUS;
        2: addr = REG_FAULT_LOG_STATUS;
        default: addr = REG_PHASE_ISO;
      endcase
      checked_transfer(1'b1, addr, data, strb, err);
      check(!err, $sformatf("write to 0x%03h refused", addr));
    end else if (op < 95) begin
      int phase;
      phase = pick(0, NUM_PHASES - 1);
      if (assign_now[phase] && (NUM_RAILS == 1 || !map_rail[phase])) begin
        if (pick(0, 1) == 0) addr = phase_reg(phase, PREG_WEIGHT);
        else begin
          addr = phase_reg(phase, PREG_ITRIM);
          data = (IADC_GAIN_TRIM << 16) | IADC_ZERO;
        end
      end else begin
        addr = phase_reg(phase, 5'(pick(0, 2) * 4));
      end
      checked_transfer(1'b1, addr, data, strb, err);
      check(!err, $sformatf("write to phase register 0x%03h refused", addr));
    end else begin
      checked_transfer(1'b1, rail_reg(0, RREG_TELEM_CFG), data, strb, err);
      if (NUM_RAILS > 1) checked_transfer(1'b1, rail_reg(1, 8'(pick(17, 19) * 4)), data, strb, err);
    end
  end
endtask

task automatic test_random_registers();
  seed_random();
  apply_reset();
  random_traffic_off(1500);

  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1500, 1700);
  random_traffic_on(1500);
  cycles(3000);
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the random traffic");
endtask

// Random loads through the plant with every monitor on

task automatic test_random_loads();
  int low;
  int high;
  real level[NUM_RAILS];
  seed_random();
  apply_reset();
  setup_phases();
  setup_default_map();
  for (int r = 0; r < NUM_RAILS; r++) setup_rail(r);
  for (int r = 0; r < NUM_RAILS; r++) begin
    level[r] = 10.0;
    u_plant.set_load(r, level[r], 0.0);
    enable_rail(r);
  end
  wait_state(0, RAIL_RUN);
  if (NUM_RAILS > 1) wait_state(1, RAIL_RUN);
  settle(NUM_PHASES < 12 ? 80000 : 30000);
  for (int r = 0; r < NUM_RAILS; r++) window(r, 1440, 1760);

  // Steps of at most 30 A between 5 and 65 A, as steps or ramps
  for (int step = 0; step < 10; step++) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      real slope;
      low = int'(level[r]) - 30 < 5 ? 5 : int'(level[r]) - 30;
      high = int'(level[r]) + 30 > 65 ? 65 : int'(level[r]) + 30;
      level[r] = real'(pick(low, high));
      slope = pick(0, 2) == 0 ? 0.0 : real'(pick(1, 10)) * 0.001;
      u_plant.set_load(r, level[r], slope);
    end
    cycles(pick(8000, 20000));
  end
  u_plant.set_load(0, 5.0, 0.0);
  cycles(20000);
  for (int r = 0; r < NUM_RAILS; r++) begin
    window_off(r);
    expect_state(r, RAIL_RUN, PROT_NORMAL, "after the random loads");
    $display("rail %0d output between %0.4f and %0.4f V", r, vout_min[r], vout_max[r]);
  end
  for (int p = 0; p < NUM_PHASES; p++) check(pulse_count[p] > 100, $sformatf("phase %0d gave %0d pulses", p, pulse_count[p]));
endtask

// Cycle-by-cycle overcurrent

task automatic read_field(input logic [11:0] addr, output int value);
  logic [31:0] data;
  rd(addr, data);
  value = int'(data);
endtask

task automatic expect_no_isolation(input string where);
  logic [31:0] data;
  rd(REG_PHASE_ISO, data);
  check(data == 0, $sformatf("%s: PHASE_ISO 0x%03h", where, data));
  rd(REG_FAULT_LOG_STATUS, data);
  check(data[4:0] == 0, $sformatf("%s: %0d fault records", where, data[4:0]));
  expect_state(0, RAIL_RUN, PROT_NORMAL, where);
endtask

// Rises and width of the first pulse of a phase over one period from now. The caller waits
// for the phase's slot offset on the port grid first, so the window is its own period.
task automatic next_period_pulses(input int phase, input int period, output int rises, output int width);
  longint rise_at;
  rises = 0;
  width = 0;
  rise_at = -1;
  for (int k = 0; k < period; k++) begin
    @(posedge clk);
    if (pwm_high[phase] && !high_seen[phase]) begin
      rises++;
      if (rise_at < 0) rise_at = u_trace.cycle;
    end
    if (!pwm_high[phase] && rise_at >= 0 && width == 0) width = int'(u_trace.cycle - rise_at);
  end
endtask

task automatic test_overcurrent_cycle_by_cycle();
  int victim;
  int count_before;
  int count_after;
  int rises;
  int width;
  int natural;
  int offset;
  longint rise_at;
  logic [NUM_PHASES-1:0] others;
  victim = 1;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  iadc_interval[victim] = 2;
  wr(phase_reg(victim, PREG_OC_LIMIT), 900);
  others = rail_phases(0);
  others[victim] = 1'b0;
  u_plant.set_load(0, 30.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1500, 1700);

  // Slot 1 of the six phases of rail 0
  offset = (600 * int'(recip(4'($countones(rail_phases(0)))))) >> 16;

  for (int round = 0; round < 3; round++) begin

    // Natural width of an undisturbed pulse
    wait_grid(0, offset);
    next_period_pulses(victim, 600, rises, natural);
    check(rises == 1 && natural > 30, $sformatf("undisturbed period: %0d rises, width %0d", rises, natural));
    read_field(phase_reg(victim, PREG_OC_COUNT), count_before);

    // Over the limit past the blanking time: the pulse ends early
    wait (pwm_high[victim]);
    rise_at = u_trace.cycle;
    cycles(24);
    iadc_forced[victim] = 1000;
    wait (!pwm_high[victim]);
    width = int'(u_trace.cycle - rise_at);
    check(width >= 24 && width < natural - 4, $sformatf("cut pulse %0d counts wide, natural width %0d", width, natural));
    cycles(4);
    iadc_forced[victim] = -1;
    check(!pwm_high[victim], "pulse rose again after the overcurrent cut");
    wait_grid(0, offset);
    next_period_pulses(victim, 600, rises, width);
    check(rises == 1 && width >= natural - 4, $sformatf("period after a cut: %0d rises, width %0d", rises, width));
    read_field(phase_reg(victim, PREG_OC_COUNT), count_after);
    check(count_after == count_before + 1, $sformatf("OC_COUNT %0d after a cut pulse, expected %0d", count_after, count_before + 1));

    // Over the limit in the off-time before the rise: no pulse in this period only
    wait_grid(0, offset);
    cycles(60);
    iadc_forced[victim] = 1000;
    cycles(40);
    iadc_forced[victim] = -1;
    rises = 0;
    for (int k = 100; k < 600; k++) begin
      @(posedge clk);
      if (pwm_high[victim]) rises++;
    end
    check(rises == 0, $sformatf("rise not held in the period with an off-time overcurrent, high for %0d cycles", rises));
    next_period_pulses(victim, 600, rises, width);
    check(rises == 1 && width >= natural - 4, $sformatf("period after a held rise: %0d rises, width %0d", rises, width));
    read_field(phase_reg(victim, PREG_OC_COUNT), count_before);
    check(count_before == count_after + 1, $sformatf("OC_COUNT %0d after a held rise, expected %0d", count_before, count_after + 1));
    expect_no_isolation($sformatf("round %0d", round));
  end

  // A long overcurrent counts once per period and still isolates nothing
  read_field(phase_reg(victim, PREG_OC_COUNT), count_before);
  wait_grid(0, offset);
  cycles(10);
  iadc_forced[victim] = 1000;
  repeat (5) wait_grid(0, offset);
  iadc_forced[victim] = -1;
  cycles(10);
  read_field(phase_reg(victim, PREG_OC_COUNT), count_after);
  check(count_after - count_before >= 4 && count_after - count_before <= 6, $sformatf("OC_COUNT rose by %0d over five periods of overcurrent",
                                                               count_after - count_before));
  cycles(3000);
  expect_no_isolation("after five periods");
  window_off(0);
endtask

// Overcurrent codes in the off-time after the fall

localparam int OVERCURRENT_LIMIT = 800;
localparam int OVERCURRENT_CODE = OVERCURRENT_LIMIT + 1;
localparam int OVERCURRENT_MARGIN = 16;

// One period of a phase at its ports, entered at the count before its slot offset. With after_fall
// the code goes over the limit from a strobe interval past the fall, which keeps the peak capture a
// real sample, to a margin before the next start. A nonzero before_rise forces it instead from a
// margin past the start to a margin before that count.
task automatic overcurrent_period(input int phase, input logic after_fall, input int before_rise,
                                  output int rises, output int rise_at, output int width, output int strobes,
                                  output int first_strobe, output int last_strobe);
  int period;
  int latency;
  int force_on;
  int force_off;
  logic high_before;
  period = active[0][RREG_PERIOD/4] & 32'h7FF;
  latency = iadc_latency[phase];
  rises = 0;
  rise_at = -1;
  width = 0;
  strobes = 0;
  first_strobe = -1;
  last_strobe = -1;
  force_on = -1;
  force_off = -1;
  if (after_fall) force_off = period - OVERCURRENT_MARGIN - latency - 1;
  if (before_rise > 0) begin
    force_on = OVERCURRENT_MARGIN;
    force_off = before_rise - OVERCURRENT_MARGIN - latency - 1;
  end
  high_before = pwm_high[phase];

  for (int k = 0; k < period; k++) begin
    @(posedge clk);

    // Pulse edges
    if (pwm_high[phase] && !high_before) begin
      rises++;
      if (rise_at < 0) rise_at = k;
    end
    if (!pwm_high[phase] && high_before && rise_at >= 0 && width == 0) begin
      width = k - rise_at;
      if (after_fall) force_on = k + iadc_interval[phase] + latency + 4;
    end
    high_before = pwm_high[phase];

    // Over-limit strobes
    if (iadc_valid[phase] && int'(iadc_data[phase]) > OVERCURRENT_LIMIT) begin
      strobes++;
      if (first_strobe < 0) first_strobe = k;
      last_strobe = k;
    end

    if (k == force_on) iadc_forced[phase] = OVERCURRENT_CODE;
    if (k == force_off) iadc_forced[phase] = -1;
  end
  iadc_forced[phase] = -1;
endtask

task automatic test_overcurrent_after_fall();
  int period;
  int slots;
  int step;
  int victims[2];
  int phase;
  int start;
  int count_before;
  int count_after;
  int rises;
  int rise_at;
  int width;
  int strobes;
  int first_strobe;
  int last_strobe;
  int natural_rise;
  int natural_width;
  apply_reset();
  setup_phases(2);
  setup_default_map();
  setup_rail(0);
  period = active[0][RREG_PERIOD/4] & 32'h7FF;

  // Slot 1 and the last slot of rail 0, whose period runs across the boundary
  slots = $countones(rail_phases(0));
  step = (period * (65536 / slots)) >> 16;
  victims = '{1, slots - 1};

  // A fast ADC on one victim puts many strobes in each window, the other keeps the default
  iadc_interval[victims[0]] = 3;
  foreach (victims[v]) wr(phase_reg(victims[v], PREG_OC_LIMIT), OVERCURRENT_LIMIT);
  u_plant.set_load(0, 30.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);
  window(0, 1500, 1700);

  for (int v = 0; v < 2; v++) begin
    phase = victims[v];
    start = (phase * step + period - 1) % period;
    read_field(phase_reg(phase, PREG_OC_COUNT), count_before);
    check(count_before == 0, $sformatf("phase %0d: OC_COUNT %0d before any forced code", phase, count_before));

    // Undisturbed period
    wait_grid(0, start);
    overcurrent_period(phase, 1'b0, 0, rises, natural_rise, natural_width, strobes, first_strobe, last_strobe);
    check(rises == 1 && natural_width > 20 && strobes == 0,
          $sformatf("phase %0d undisturbed: %0d rises, width %0d, %0d over-limit strobes", phase, rises,
                    natural_width, strobes));
    $display("phase %0d rises at count %0d of its period, %0d counts wide", phase, natural_rise, natural_width);

    // Four periods over the limit after the fall, then one clean
    for (int n = 0; n <= 4; n++) begin
      overcurrent_period(phase, n < 4, 0, rises, rise_at, width, strobes, first_strobe, last_strobe);
      check(rises == 1 && rise_at >= natural_rise - 4 && rise_at <= natural_rise + 4 &&
            width >= natural_width - 4 && width <= natural_width + 4,
            $sformatf("phase %0d period %0d: %0d rises, rise at %0d and width %0d, natural %0d and %0d", phase, n,
                      rises, rise_at, width, natural_rise, natural_width));
      check(rise_at == period / 2 - (width + 1) / 2,
            $sformatf("phase %0d period %0d: a pulse %0d wide rises at count %0d, centred at %0d", phase, n, width,
                      rise_at, period / 2 - (width + 1) / 2));
      if (n < 4)
        check(strobes >= 4 && first_strobe > rise_at + width + iadc_interval[phase] &&
              last_strobe < period - OVERCURRENT_MARGIN / 2,
              $sformatf("phase %0d period %0d: %0d over-limit strobes from %0d to %0d, fall at %0d", phase, n, strobes,
                        first_strobe, last_strobe, rise_at + width));
      else check(strobes == 0, $sformatf("phase %0d: %0d over-limit strobes after the release", phase, strobes));
    end
    read_field(phase_reg(phase, PREG_OC_COUNT), count_after);
    check(count_after == count_before,
          $sformatf("phase %0d: OC_COUNT %0d after codes in the off-time, expected %0d", phase, count_after,
                    count_before));

    // Same code before the rise
    read_field(phase_reg(phase, PREG_OC_COUNT), count_before);
    wait_grid(0, start);
    overcurrent_period(phase, 1'b0, natural_rise, rises, rise_at, width, strobes, first_strobe, last_strobe);
    check(rises == 0 && strobes >= 4 && first_strobe >= OVERCURRENT_MARGIN &&
          last_strobe < natural_rise - OVERCURRENT_MARGIN / 2,
          $sformatf("phase %0d before the rise: %0d rises, %0d over-limit strobes from %0d to %0d, rise due at %0d",
                    phase, rises, strobes, first_strobe, last_strobe, natural_rise));
    overcurrent_period(phase, 1'b0, 0, rises, rise_at, width, strobes, first_strobe, last_strobe);
    check(rises == 1 && width >= natural_width - 4 && strobes == 0,
          $sformatf("phase %0d after a held rise: %0d rises, width %0d, natural %0d", phase, rises, width,
                    natural_width));
    read_field(phase_reg(phase, PREG_OC_COUNT), count_after);
    check(count_after == count_before + 1,
          $sformatf("phase %0d: OC_COUNT %0d after a held rise, expected %0d", phase, count_after,
                    count_before + 1));
  end

  expect_no_isolation("after the off-time overcurrent");
endtask

// Voltage and current ADC timeouts, hiccup, retry limit and latch-off

// A restart shows at the ports as the enables of rail 0 rising again after at least 64 cycles
// all low, once the first soft start since EN was set has begun
int restarts_seen = 0;
int vadc_requests = 0;
logic rail0_started = 1'b0;
int rail0_idle = 0;
always @(posedge clk) begin
  if (!rst_n || !rail_enabled(0)) begin
    restarts_seen <= 0;
    rail0_started <= 1'b0;
    rail0_idle <= 0;
    if (!rst_n) vadc_requests <= 0;
  end else begin
    if ((stage_en & rail_phases(0)) == '0) begin
      rail0_idle <= rail0_idle + 1;
    end else begin
      if (rail0_started && rail0_idle >= 64) restarts_seen <= restarts_seen + 1;
      rail0_started <= 1'b1;
      rail0_idle <= 0;
    end
  end
  if (rst_n && vadc_start[0]) vadc_requests <= vadc_requests + 1;
end

task automatic wait_restarts(input int count, input int limit);
  for (int k = 0; k < limit && restarts_seen < count; k++) @(posedge clk);
  check(restarts_seen >= count, $sformatf("%0d restarts seen, expected %0d", restarts_seen, count));
endtask

// Wait for the output to fall below 2 mV before a soft start. A start into a charged output
// begins with a negative error on cleared history, and the difference terms then drive the
// duty up and the output into OV, which hiccup_restart_recovers covers on its own.
task automatic wait_discharged();
  for (int k = 0; k < 300000 && u_plant.vout[0] > 0.002; k++) @(posedge clk);
  check(u_plant.vout[0] <= 0.002, $sformatf("output still at %0.3f V", u_plant.vout[0]));
endtask

// Voltage requests of rail 0 not yet answered at the ports, oldest first, and the oldest one at
// the last rise of o_irq. A restart begins with nothing outstanding, so the requests from before
// it are dropped, except those of the last 4 cycles before the enables rise, which can only
// make a timeout look later.
longint vadc_waiting[$];
longint vadc_clock = 0;
longint irq_request = -1;
longint irq_rise = -1;
logic irq_q = 1'b0;
always @(posedge clk) begin
  if (!rst_n) begin
    vadc_waiting.delete();
    vadc_clock = 0;
    irq_request = -1;
    irq_rise = -1;
    irq_q = 1'b0;
  end else begin
    if (vadc_valid[0] && vadc_waiting.size() > 0) void'(vadc_waiting.pop_front());
    if (vadc_start[0]) vadc_waiting.push_back(vadc_clock);
    if (rail0_started && rail0_idle >= 64 && (stage_en & rail_phases(0)) != '0)
      while (vadc_waiting.size() > 0 && vadc_waiting[0] < vadc_clock - 4) void'(vadc_waiting.pop_front());
    if (irq && !irq_q) begin
      irq_rise = vadc_clock;
      irq_request = vadc_waiting.size() > 0 ? vadc_waiting[0] : -1;
    end
    irq_q = irq;
    vadc_clock++;
  end
end

// A silent voltage ADC faults the rail VADC_TIMEOUT + 1 cycles after its oldest unanswered
// request, and o_irq follows through IRQ_STATUS
task automatic expect_vadc_timeout(input string where);
  int waited;
  int requests;
  int timeout;
  int delay;
  requests = vadc_requests;
  timeout = active[0][RREG_VADC_TIMEOUT/4] & 32'hFFF;
  wait_fault(600, waited);
  check(irq, $sformatf("%s: no voltage ADC timeout within 600 cycles, %0d requests unanswered", where,
                       vadc_requests - requests));
  if (!irq) return;
  @(posedge clk);
  check(irq_request >= 0, $sformatf("%s: o_irq rose with no voltage request outstanding", where));
  delay = int'(irq_rise - irq_request);
  check(delay >= timeout + 1 && delay <= timeout + 40,
        $sformatf("%s: o_irq rose %0d cycles after the oldest unanswered request, VADC_TIMEOUT %0d", where, delay,
                  timeout));
  $display("%s: o_irq rose %0d cycles after the oldest unanswered request", where, delay);
endtask

task automatic fault_rail_setup(input logic latch, input int retry);
  logic [31:0] records[$];
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0, 600, 1600, 4000, 1800, 800);
  wr(rail_reg(0, RREG_HICCUP), (retry << 16) | 2);
  u_plant.set_load(0, 20.0, 0.0);
  wr(rail_reg(0, RREG_CTRL), (32'(latch) << CTRL_LATCH_MODE_BIT) | 1);
  wait_state(0, RAIL_RUN);
  cycles(5000);
  read_log(records);
  wr(REG_IRQ_STATUS, 32'hFFF);
  wr(REG_IRQ_MASK, 1 << IRQ_RAIL_FAULT_LSB);
endtask

function automatic int count_records(input logic [31:0] records[$], input int code);
  int total;
  total = 0;
  foreach (records[k]) if (records[k][LOG_VALID_BIT] && int'(records[k][27:24]) == code) total++;
  return total;
endfunction

task automatic expect_rail_status(input int state, input int prot, input string where);
  logic [31:0] data;
  rd(rail_reg(0, RREG_STATUS), data);
  check(int'(data[2:0]) == state && int'(data[5:4]) == prot,
        $sformatf("%s: rail state %0d prot %0d, expected %0d and %0d", where, data[2:0], data[5:4], state, prot));
endtask

// The rail fault interrupt of rail 0 is the only one unmasked, and its status bit is clear on entry
task automatic wait_fault(input int limit, output int waited);
  waited = 0;
  while (!irq && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic test_vadc_timeout_hiccup();
  logic [31:0] records[$];
  logic [31:0] data;
  int waited;
  fault_rail_setup(1'b0, 2);

  // No answer: the oldest request times out after VADC_TIMEOUT cycles
  vadc_answer[0] = 1'b0;
  expect_vadc_timeout("running rail");
  cycles(20);
  expect_rail_status(RAIL_FAULT, PROT_HICCUP, "after the timeout");
  check((pwm_high & rail_phases(0)) == '0 && (pwm_low & rail_phases(0)) == '0, "phases driven in hiccup");
  rd(rail_reg(0, RREG_FAULT_STATUS), data);
  check(data[3:0] == FAULT_VADC_TIMEOUT, $sformatf("last fault %0d, expected the voltage ADC timeout", data[3:0]));
  rd_expect(REG_IRQ_STATUS, (1 << IRQ_RAIL_FAULT_LSB) | (1 << IRQ_LOG_BIT), (1 << IRQ_RAIL_FAULT_LSB) | (1 << IRQ_LOG_BIT));

  // Two restarts time out again, the third would exceed RETRY_LIMIT and latches. The fault
  // interrupt is cleared before each wait, because the wait ends on its next rise.
  wr(REG_IRQ_STATUS, 1 << IRQ_RAIL_FAULT_LSB);
  wait_restarts(1, 2048 + 500);
  cycles(5);
  expect_rail_status(RAIL_SOFT_START, PROT_NORMAL, "first restart");
  expect_vadc_timeout("first restart");
  wr(REG_IRQ_STATUS, 1 << IRQ_RAIL_FAULT_LSB);
  wait_restarts(2, 2048 + 500);
  expect_vadc_timeout("second restart");
  cycles(20);
  rd(rail_reg(0, RREG_FAULT_STATUS), data);
  check(data[11:8] == 2, $sformatf("%0d consecutive restarts, expected 2", data[11:8]));
  wr(REG_IRQ_STATUS, 1 << IRQ_RAIL_FAULT_LSB);
  cycles(2 * 2048 + 500);
  check(restarts_seen == 2, $sformatf("%0d restarts with RETRY_LIMIT 2", restarts_seen));
  expect_rail_status(RAIL_FAULT, PROT_LATCHED, "after the retry limit");
  rd_expect(REG_IRQ_STATUS, 1 << IRQ_RAIL_FAULT_LSB, 1 << IRQ_RAIL_FAULT_LSB);
  read_log(records);
  check(count_records(records, FAULT_VADC_TIMEOUT) == 3, $sformatf("%0d timeout records, expected 3",
                                                                     count_records(records, FAULT_VADC_TIMEOUT)));
  check(count_records(records, FAULT_RETRY_LIMIT) == 1, "no retry-limit record");
  check(records.size() > 0 && records[records.size() - 1][27:24] == FAULT_RETRY_LIMIT, "retry-limit record not last");

  // Fault clear leaves the latched state and the rail comes up again
  cycles(5000);
  check(restarts_seen == 2, "latched rail restarted by itself");
  wait_discharged();
  vadc_answer[0] = 1'b1;
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_FAULT_CLEAR_BIT) | 1);
  cycles(100);
  expect_rail_status(RAIL_SOFT_START, PROT_NORMAL, "after the fault clear");
  rd(rail_reg(0, RREG_FAULT_STATUS), data);
  check(data[11:8] == 0, $sformatf("%0d restarts counted after the fault clear", data[11:8]));
  wait_state(0, RAIL_RUN);
  cycles(3000);
  expect_rail_status(RAIL_RUN, PROT_NORMAL, "after recovery");
endtask

task automatic test_vadc_timeout_latch();
  logic [31:0] records[$];
  fault_rail_setup(1'b1, 0);
  vadc_answer[0] = 1'b0;
  expect_vadc_timeout("running rail");
  cycles(20);
  expect_rail_status(RAIL_FAULT, PROT_LATCHED, "latch mode after the timeout");
  cycles(3 * 2048);
  check(restarts_seen == 0, "latched rail restarted");
  read_log(records);
  check(records.size() == 1 && count_records(records, FAULT_VADC_TIMEOUT) == 1,
        $sformatf("%0d records, expected one timeout record", records.size()));
  rd_expect(REG_IRQ_STATUS, 1 << IRQ_RAIL_FAULT_LSB, 1 << IRQ_RAIL_FAULT_LSB);
  wr(REG_IRQ_STATUS, 1 << IRQ_RAIL_FAULT_LSB);

  // A clear with the ADC still silent restarts and latches again
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_FAULT_CLEAR_BIT) | (1 << CTRL_LATCH_MODE_BIT) | 1);
  cycles(5);
  expect_rail_status(RAIL_SOFT_START, PROT_NORMAL, "first fault clear");
  expect_vadc_timeout("after the fault clear");
  cycles(20);
  expect_rail_status(RAIL_FAULT, PROT_LATCHED, "silent ADC after the clear");

  wait_discharged();
  vadc_answer[0] = 1'b1;
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_FAULT_CLEAR_BIT) | (1 << CTRL_LATCH_MODE_BIT) | 1);
  wait_state(0, RAIL_RUN);
  cycles(3000);
  expect_rail_status(RAIL_RUN, PROT_NORMAL, "after recovery");
endtask

task automatic iadc_timeout_all(input logic latch);
  logic [31:0] records[$];
  logic [31:0] data;
  logic [NUM_PHASES-1:0] mask;
  int victim;
  fault_rail_setup(latch, 0);
  mask = rail_phases(0);

  // One silent phase is isolated, the rail runs on
  victim = 2;
  iadc_silent[victim] = 1'b1;
  cycles(64 + 40);
  check(!pwm_high[victim] && !pwm_low[victim] && !stage_en[victim], "silent phase still driven");
  rd(phase_reg(victim, PREG_STATUS), data);
  check(data[2:0] == PHASE_ISOLATED && data[7:4] == FAULT_IADC_TIMEOUT,
        $sformatf("silent phase status 0x%02h, expected isolated by the current ADC timeout", data[7:0]));
  rd_expect(REG_IRQ_STATUS, (1 << IRQ_PHASE_ISO_BIT) | (1 << IRQ_LOG_BIT), (1 << IRQ_PHASE_ISO_BIT) | (1 << IRQ_LOG_BIT));
  wr(REG_PHASE_ISO, 1 << victim);
  cycles(10);
  rd_expect(REG_PHASE_ISO, 1 << victim);
  iadc_silent[victim] = 1'b0;
  cycles(40);
  wr(REG_PHASE_ISO, 1 << victim);
  cycles(10);
  rd_expect(REG_PHASE_ISO, 0);
  read_log(records);
  check(records.size() == 1 && has_record(records, FAULT_IADC_TIMEOUT, 0, victim),
        $sformatf("%0d records after one silent phase", records.size()));
  expect_rail_status(RAIL_RUN, PROT_NORMAL, "one silent phase");

  // Every phase silent gives no phase left, then a latch by retry limit or at once
  for (int p = 0; p < NUM_PHASES; p++) if (mask[p]) iadc_silent[p] = 1'b1;
  cycles(400);
  expect_rail_status(RAIL_FAULT, latch ? PROT_LATCHED : PROT_HICCUP, "all phases silent");
  cycles(2048 + 500);
  expect_rail_status(RAIL_FAULT, PROT_LATCHED, "after the hiccup time");
  check(restarts_seen == 0, "restart with no healthy phase");
  read_log(records);
  check(count_records(records, FAULT_IADC_TIMEOUT) == $countones(mask),
        $sformatf("%0d current ADC timeout records", count_records(records, FAULT_IADC_TIMEOUT)));
  check(count_records(records, FAULT_NO_PHASE) == 1, "no no-phase record");
  check(count_records(records, FAULT_RETRY_LIMIT) == (latch ? 0 : 1),
        $sformatf("%0d retry-limit records", count_records(records, FAULT_RETRY_LIMIT)));

  // Phases cleared once their ADCs run, then the fault clear
  for (int p = 0; p < NUM_PHASES; p++) iadc_silent[p] = 1'b0;
  cycles(40);
  wr(REG_PHASE_ISO, 32'(mask));
  cycles(10);
  rd_expect(REG_PHASE_ISO, 0);
  wait_discharged();
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_FAULT_CLEAR_BIT) | (32'(latch) << CTRL_LATCH_MODE_BIT) | 1);
  wait_state(0, RAIL_RUN);
  cycles(3000);
  expect_rail_status(RAIL_RUN, PROT_NORMAL, "after recovery");
endtask

task automatic test_iadc_timeout_hiccup();
  iadc_timeout_all(1'b0);
endtask

task automatic test_iadc_timeout_latch();
  iadc_timeout_all(1'b1);
endtask

// A hiccup restart after a single OV sample, into the output that is still charged
task automatic test_hiccup_restart_recovers();
  logic [31:0] records[$];
  int state;
  int prot;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  wr(rail_reg(0, RREG_HICCUP), 4);
  set_vin_gain(0, VIN);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  answer_codes(0, 1850, 1);
  wait_restarts(1, 4096 + 2000);
  $display("restart with the output at %0.4f V", u_plant.vout[0]);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  for (int k = 0; k < 120000 && !irq; k += 53) begin
    read_rail_state(0, state, prot);
    if (state == RAIL_RUN) break;
    cycles(50);
  end
  check(!irq, $sformatf("rail faulted again in the soft start after the hiccup, output %0.4f V", u_plant.vout[0]));
  window(0, 1500, 1700);
  cycles(40000);
  window_off(0);
  read_rail_state(0, state, prot);
  check(restarts_seen == 1 && state == RAIL_RUN, $sformatf("%0d restarts, rail state %0d", restarts_seen, state));
  read_log(records);
  check(records.size() == 1 && count_records(records, FAULT_OV) == 1, $sformatf("%0d records, expected the OV alone",
                                                                               records.size()));
endtask

// Interrupts

// A write driven by hand so that the cycle it takes effect is known. The caller is on a
// clock edge, and the write acts on the third edge from there, which is returned.
task automatic timed_write(input logic [11:0] addr, input logic [31:0] data, output longint effect_cycle);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= addr;
  pwdata <= data;
  pstrb <= 4'hF;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  @(posedge clk);
  check(pready && !pslverr, $sformatf("timed write to 0x%03h did not complete cleanly", addr));
  effect_cycle = u_trace.cycle;
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
endtask

// o_irq seen over the two cycles after a write takes effect
task automatic irq_after_write(input logic [11:0] addr, input logic [31:0] data, input logic irq_before,
                               input logic irq_after, input string what);
  longint effect_cycle;
  logic first;
  logic second;
  timed_write(addr, data, effect_cycle);
  @(posedge clk);
  first = irq;
  @(posedge clk);
  second = irq;
  check(first == irq_before && second == irq_after,
        $sformatf("%s: o_irq %b then %b after the write, expected %b then %b", what, first, second, irq_before, irq_after));
endtask

task automatic expect_irq_bit(input int bit_index, input string what);
  logic [31:0] data;
  rd(REG_IRQ_STATUS, data);
  check(data[bit_index], $sformatf("IRQ bit %0d (%s) not set, status 0x%03h", bit_index, what, data));

  // Mask alone raises o_irq one cycle later, and the W1C drops it
  @(posedge clk);
  irq_after_write(REG_IRQ_MASK, 1 << bit_index, 1'b0, 1'b1, $sformatf("mask of bit %0d", bit_index));
  irq_after_write(REG_IRQ_STATUS, 1 << bit_index, 1'b1, 1'b0, $sformatf("W1C of bit %0d", bit_index));
  irq_after_write(REG_IRQ_MASK, 0, 1'b0, 1'b0, "mask cleared");
  rd(REG_IRQ_STATUS, data);
  check(!data[bit_index], $sformatf("IRQ bit %0d still set after W1C, status 0x%03h", bit_index, data));
endtask

task automatic fill_log_to_overflow();
  logic [31:0] data;
  int rounds;
  int base;
  int expected;
  int found;
  int last;
  rounds = (16 + NUM_PHASES - 1) / NUM_PHASES;
  base = rounds * NUM_PHASES;
  last = NUM_PHASES - 1;
  for (int round = 0; round < rounds + 2; round++) begin
    u_plant.fault_flag = round < rounds ? '1 : NUM_PHASES'(1) << last;
    cycles(40);
    u_plant.fault_flag = '0;
    cycles(20);
    wr(REG_PHASE_ISO, 32'hFFF);
    cycles(10);
    rd(REG_FAULT_LOG_STATUS, data);
    if (round == rounds - 1) check(data[4:0] == 16 && !data[8], $sformatf("log status 0x%03h after %0d events", data, base));
  end
  rd(REG_FAULT_LOG_STATUS, data);
  check(data[4:0] == 16 && data[8], $sformatf("log status 0x%03h, expected full with OVERFLOW", data));

  // Full log keeps its oldest records, the pending ones follow, the repeated event has none
  expected = base > 16 ? base : base + 1;
  found = 0;
  for (int k = 0; k < 40; k++) begin
    rd(REG_FAULT_LOG, data);
    if (data == 0) break;
    check(data[27:24] == FAULT_STAGE, $sformatf("record 0x%08h is not a stage fault", data));
    if (found < base) check(int'(data[19:16]) == found % NUM_PHASES, $sformatf("record %0d of phase %0d", found, data[19:16]));
    found++;
  end
  check(found == expected, $sformatf("%0d records drained, expected %0d", found, expected));
  wr(REG_FAULT_LOG_STATUS, 1 << LOG_STATUS_OVERFLOW_BIT);
  rd_expect(REG_FAULT_LOG_STATUS, 0);
endtask

task automatic test_irq_events();
  logic [31:0] data;
  logic [31:0] records[$];
  apply_reset();
  setup_phases();
  setup_default_map();
  for (int r = 0; r < NUM_RAILS; r++) setup_rail(r);
  u_plant.set_load(0, 20.0, 0.0);
  for (int r = 0; r < NUM_RAILS; r++) enable_rail(r);
  for (int r = 0; r < NUM_RAILS; r++) wait_state(r, RAIL_RUN);
  cycles(5000);
  wr(REG_IRQ_STATUS, 32'hFFF);
  rd_expect(REG_IRQ_STATUS, 0);
  check(!irq, "o_irq high with nothing masked");

  for (int r = 0; r < NUM_RAILS; r++) begin

    // Commit done, with the target unchanged so no slew edge
    wr(rail_reg(r, RREG_VTARGET), 1600);
    commit(r);
    cycles(2000);
    rd(REG_IRQ_STATUS, data);
    check(!data[IRQ_SLEW_DONE_LSB + r], $sformatf("slew done of rail %0d raised without a slew", r));
    expect_irq_bit(IRQ_COMMIT_DONE_LSB + r, "commit done");

    // Slew done on the rising edge
    wr(rail_reg(r, RREG_VTARGET), 1620);
    commit(r);
    wait_status(r, STATUS_SLEW_DONE_BIT, 1, 1, 20000, "slew done");
    cycles(20);
    expect_irq_bit(IRQ_SLEW_DONE_LSB + r, "slew done");
    wr(REG_IRQ_STATUS, 32'hFFF);

    // Swap done on the rising edge
    write_bank(r, 0);
    wr(rail_reg(r, RREG_BANK), 0);
    commit(r);
    wait_status(r, STATUS_SWAP_DONE_BIT, 1, 1, 20000, "swap done");
    cycles(20);
    expect_irq_bit(IRQ_SWAP_DONE_LSB + r, "swap done");
    wr(REG_IRQ_STATUS, 32'hFFF);
  end

  // W1C counts only strobed bytes
  wr(rail_reg(0, RREG_BANK), 1);
  commit(0);
  wait_status(0, STATUS_SWAP_DONE_BIT, 1, 1, 20000, "swap done");
  cycles(20);
  wr(REG_IRQ_STATUS, 32'hFFF, 4'b0001);
  rd_expect(REG_IRQ_STATUS, 1 << IRQ_SWAP_DONE_LSB, 1 << IRQ_SWAP_DONE_LSB);
  wr(REG_IRQ_STATUS, 32'h0, 4'b0010);
  rd_expect(REG_IRQ_STATUS, 1 << IRQ_SWAP_DONE_LSB, 1 << IRQ_SWAP_DONE_LSB);
  wr(REG_IRQ_STATUS, 32'hFFF, 4'b0010);
  rd_expect(REG_IRQ_STATUS, 0);

  // Sample overrun: three strobes back to back, one is replaced
  vadc_external[0] <= 1'b1;
  cycles(30);
  repeat (3) inject_sample(0, volt_code(u_plant.vout[0]));
  vadc_external[0] <= 1'b0;
  latency_misses_expected[0]++;
  cycles(50);
  rd_expect(rail_reg(0, RREG_OVERRUN), 1);
  expect_irq_bit(IRQ_OVERRUN_BIT, "sample overrun");

  // Phase isolated and log record
  u_plant.fault_flag[1] = 1'b1;
  cycles(40);
  u_plant.fault_flag[1] = 1'b0;
  expect_irq_bit(IRQ_PHASE_ISO_BIT, "phase isolated");
  expect_irq_bit(IRQ_LOG_BIT, "log record");
  read_log(records);
  wr(REG_PHASE_ISO, 32'hFFF);

  // Rail fault of each rail
  for (int r = 0; r < NUM_RAILS; r++) begin
    answer_codes(r, 2000, 1);
    cycles(40);
    expect_irq_bit(IRQ_RAIL_FAULT_LSB + r, "rail fault");
    wr(REG_IRQ_STATUS, 32'hFFF);
  end
  read_log(records);
  for (int r = 0; r < NUM_RAILS; r++) disable_rail(r);
  cycles(100);
  wr(REG_IRQ_STATUS, 32'hFFF);

  // Log overflow
  fill_log_to_overflow();
  expect_irq_bit(IRQ_LOG_OVERFLOW_BIT, "log overflow");

  // Every bit masked: o_irq follows the OR of status and mask
  wr(REG_IRQ_STATUS, 32'hFFF);
  rd_expect(REG_IRQ_STATUS, 0);
  wr(REG_IRQ_MASK, 32'hFFF);
  cycles(3);
  check(!irq, "o_irq high with the status clear");
  wr(REG_IRQ_MASK, 0);
endtask

// A W1C meeting the event that sets the bit: the bit must stay set. Commit done is the event,
// and the clear is swept across the boundary that completes the commit.
logic irq_watch = 1'b0;
logic irq_was_high = 1'b0;
always @(posedge clk) if (irq_watch && irq) irq_was_high <= 1'b1;

task automatic test_irq_clear_meets_event();
  longint effect_cycle;
  logic [31:0] data;
  int kept;
  int cleared;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  cycles(3000);
  wr(REG_IRQ_STATUS, 32'hFFF);
  wr(REG_IRQ_MASK, 1 << IRQ_COMMIT_DONE_LSB);
  kept = 0;
  cleared = 0;

  for (int offset = -8; offset <= 8; offset++) begin
    wait_grid(0, 100);
    wr(REG_IRQ_STATUS, 32'hFFF);
    cycles(3);
    irq_was_high = 1'b0;
    irq_watch = 1'b1;
    wr(rail_reg(0, RREG_VTARGET), 1600);
    wr(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);

    // The clear acts three edges after this one, about offset cycles from the boundary
    wait_grid(0, (596 + offset) % 600);
    @(posedge clk);
    timed_write(REG_IRQ_STATUS, 1 << IRQ_COMMIT_DONE_LSB, effect_cycle);
    cycles(20);
    irq_watch = 1'b0;
    rd(REG_IRQ_STATUS, data);
    check(irq_was_high, $sformatf("commit done never reached o_irq with the clear at offset %0d", offset));
    if (data[IRQ_COMMIT_DONE_LSB]) kept++;
    else cleared++;
    check(irq == data[IRQ_COMMIT_DONE_LSB], "o_irq does not follow the status");
    wait_status(0, STATUS_COMMIT_PENDING_BIT, 1, 0, 2000, "commit done");
  end
  check(kept > 0 && cleared > 0, $sformatf("the sweep did not cross the event, %0d kept and %0d cleared", kept, cleared));
  wr(REG_IRQ_MASK, 0);
endtask

// Telemetry against its definition and against the plant

int telem_v = 0;
logic telem_track = 1'b0;
int telem_shift = 4;
int telem_offset = 0;
int telem_gain = 16384;

always @(posedge clk) begin
  if (!rst_n || !telem_track) begin
    telem_v = 0;
  end else begin
    if (vadc_valid[0]) begin
      int trimmed;
      trimmed = ((int'(vadc_data[0]) - telem_offset) * telem_gain + 8192) >>> 14;
      if (trimmed < 0) trimmed = 0;
      if (trimmed > 4095) trimmed = 4095;
      telem_v = telem_v + (((trimmed << 4) - telem_v) >>> telem_shift);
    end
  end
end

task automatic check_telemetry(input string where);
  logic [31:0] data;
  real mean[NUM_PHASES];
  real volts;
  real amps;
  logic [NUM_PHASES-1:0] mask;
  int code;
  int trimmed;
  int expected_v;
  int seen_i;
  int count;

  // Plant truth first, then the registers with the voltage samples paused
  mask = rail_phases(0);
  measure_currents(3000, mean);
  measure_vout(0, 600, volts);
  amps = 0.0;
  count = 0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      amps += mean[p];
      count++;
    end
  end
  wait_grid(0, 300);
  vadc_external[0] <= 1'b1;
  cycles(30);
  expected_v = telem_v;
  rd(rail_reg(0, RREG_TELEM_V), data);
  check(int'(data[15:0]) == expected_v, $sformatf("%s: TELEM_V 0x%04h, expected 0x%04h", where, data[15:0], expected_v));
  check(data[31:16] == 0, $sformatf("%s: TELEM_V reserved bits 0x%08h", where, data));
  rd(rail_reg(0, RREG_TELEM_I), data);
  vadc_external[0] <= 1'b0;
  seen_i = int'(signed'(data[23:0]));

  // Within the accuracy of the ADCs and of the averages
  code = volt_code(volts);
  trimmed = ((code - telem_offset) * telem_gain + 8192) >>> 14;
  check(expected_v >= (trimmed - 4) * 16 && expected_v <= (trimmed + 4) * 16,
        $sformatf("%s: TELEM_V %0.2f codes, plant %0d codes after trim", where, real'(expected_v) / 16.0, trimmed));
  check(real'(seen_i) / 256.0 > amps * 0.97 - 1.0 && real'(seen_i) / 256.0 < amps * 1.03 + 1.0,
        $sformatf("%s: TELEM_I %0.2f A, plant %0.2f A", where, real'(seen_i) / 256.0, amps));

  // Per-phase averages
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      rd(phase_reg(p, PREG_CURRENT), data);
      check(magnitude(real'(signed'(data[15:0])) / 16.0 - mean[p]) < 1.0,
            $sformatf("%s: phase %0d CURRENT %0.2f A, plant %0.2f A", where, p, real'(signed'(data[15:0])) / 16.0, mean[p]));
    end
  end

  // Counts
  rd(rail_reg(0, RREG_STATUS), data);
  check(int'(data[19:16]) == count && int'(data[23:20]) == count && int'(data[27:24]) == count,
        $sformatf("%s: status 0x%08h, expected active, assigned and healthy counts of %0d", where, data, count));
endtask

task automatic test_telemetry();
  logic [31:0] data;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  telem_offset = 6;
  telem_gain = 16384 + 150;
  telem_shift = 3;
  wr(rail_reg(0, RREG_VTRIM), (telem_gain << 16) | telem_offset);
  commit(0);
  wr(rail_reg(0, RREG_VADC_TIMEOUT), 0);
  wr(rail_reg(0, RREG_TELEM_CFG), telem_shift);
  rd_expect(rail_reg(0, RREG_TELEM_V), 0);
  rd_expect(rail_reg(0, RREG_TELEM_I), 0);
  u_plant.set_load(0, 30.0, 0.0);
  telem_track = 1'b1;
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  check_telemetry("30 A");
  u_plant.set_load(0, 90.0, 0.002);
  cycles(60000);
  check_telemetry("90 A");
  u_plant.set_load(0, 8.0, 0.0);
  cycles(30000);
  check_telemetry("8 A");

  // Zero again once the rail is off
  disable_rail(0);
  telem_track = 1'b0;
  cycles(100);
  rd_expect(rail_reg(0, RREG_TELEM_V), 0);
  rd_expect(rail_reg(0, RREG_TELEM_I), 0);
  rd(rail_reg(0, RREG_STATUS), data);
  check(data[19:16] == 0, $sformatf("active count %0d with the rail off", data[19:16]));
endtask

// Droop and boost in closed loop

task automatic test_droop_and_boost();
  real mean[NUM_PHASES];
  real amps;
  real volts;
  int droop;
  int expected;
  logic [NUM_PHASES-1:0] mask;
  real levels[3] = '{10.0, 60.0, 25.0};
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0, 600, 1600, 1748, 1800, 1200);
  mask = rail_phases(0);

  // Half a milliohm of load line. Boost acts past 30 codes of error, on the load steps only,
  // because below that it holds the error near its threshold and the output off its target.
  wr(rail_reg(0, RREG_DROOP), 4096);
  wr(rail_reg(0, RREG_BOOST), (1 << 24) | (4 << 16) | 30);
  commit(0);
  u_plant.set_load(0, levels[0], 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1400, 1660);

  foreach (levels[k]) begin
    u_plant.set_load(0, levels[k], 0.0);
    cycles(100000);
    measure_currents(3000, mean);
    amps = 0.0;
    for (int p = 0; p < NUM_PHASES; p++) if (mask[p]) amps += mean[p];
    droop = (4096 * int'(amps * 16.0)) >>> 16;
    expected = 1600 - droop;
    measure_vout(0, 6000, volts);
    check(volts > real'(expected - 6) * VOLT_PER_CODE && volts < real'(expected + 6) * VOLT_PER_CODE,
          $sformatf("load %0.1f A: output %0.4f V, expected %0.4f V with %0d codes of droop", amps, volts,
                    real'(expected) * VOLT_PER_CODE, droop));
  end
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the droop steps");
endtask

// Currents settle in inverse proportion to the temperature weights

task automatic test_temperature_weighting();
  real mean[NUM_PHASES];
  real weighted[NUM_PHASES];
  real average;
  real load;
  int weight[NUM_PHASES];
  logic [NUM_PHASES-1:0] mask;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  mask = rail_phases(0);
  for (int p = 0; p < NUM_PHASES; p++) begin
    weight[p] = (p % 2 == 0) ? 16384 : 20480;
    wr(phase_reg(p, PREG_WEIGHT), weight[p]);
  end
  load = 0.6 * PHASE_RATING * real'($countones(mask));
  u_plant.set_load(0, 10.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  u_plant.set_load(0, load, 0.005);
  cycles(int'(load / 0.005) + 20 * 600);
  window(0, 1440, 1760);
  wr(rail_reg(0, RREG_SHARE), share_word(1'b1) | (1 << SHARE_WEIGHT_ENABLE_BIT));
  commit(0);
  cycles(200 * 600);

  measure_currents(10 * 600, mean);
  average = 0.0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    weighted[p] = mean[p] * real'(weight[p]) / 16384.0;
    if (mask[p]) average += weighted[p];
  end
  average /= real'($countones(mask));
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      check(magnitude(weighted[p] - average) <= 0.03 * PHASE_RATING,
            $sformatf("phase %0d carries %0.2f A, weighted %0.2f A against the mean %0.2f A", p, mean[p], weighted[p],
                      average));
      $display("phase %0d weight %0.2f current %0.2f A", p, real'(weight[p]) / 16384.0, mean[p]);
    end
  end
  window_off(0);
endtask

// Design review: clipped captures hold the averages and isolate nothing

task automatic expect_no_clipping_isolation(input string where);
  logic [31:0] data;
  logic [31:0] records[$];
  for (int p = 0; p < NUM_PHASES; p++) begin
    rd(phase_reg(p, PREG_STATUS), data);
    check(data[2:0] != PHASE_ISOLATED, $sformatf("%s: phase %0d isolated with cause %0d", where, p, data[7:4]));
  end
  read_log(records);
  check(records.size() == 0, $sformatf("%s: %0d fault records", where, records.size()));
  wr(REG_PHASE_ISO, 32'hFFF);
endtask

task automatic test_iadc_clipped_averages_held();
  logic [31:0] data;
  logic [NUM_PHASES-1:0] mask;
  real mean[NUM_PHASES];
  int held[NUM_PHASES];
  int codes[2] = '{0, 1023};
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  wr(REG_DEAD_CFG, (20 << 16) | 10);
  mask = rail_phases(0);
  u_plant.set_load(0, 60.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1440, 1760);

  foreach (codes[c]) begin
    measure_currents(1200, mean);
    for (int p = 0; p < NUM_PHASES; p++) if (mask[p]) iadc_forced[p] = codes[c];
    cycles(2 * 600 + 100);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (mask[p]) begin
        rd(phase_reg(p, PREG_CURRENT), data);
        held[p] = int'(signed'(data[15:0]));
        check(magnitude(real'(held[p]) / 16.0 - mean[p]) < 2.0,
              $sformatf("code %0d: phase %0d holds %0.2f A, carried %0.2f A before the clipping", codes[c], p,
                        real'(held[p]) / 16.0, mean[p]));
      end
    end

    // Eight clipped periods change no average and isolate nothing
    for (int k = 0; k < 8; k++) begin
      cycles(600);
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (mask[p]) begin
          rd(phase_reg(p, PREG_CURRENT), data);
          check(int'(signed'(data[15:0])) == held[p], $sformatf("code %0d: phase %0d CURRENT moved from %0d to %0d",
                                                                codes[c], p, held[p], signed'(data[15:0])));
        end
      end
    end
    expect_no_clipping_isolation($sformatf("code %0d, clipped", codes[c]));

    // Every phase leaves the clipping in the same cycle
    for (int p = 0; p < NUM_PHASES; p++) iadc_forced[p] = -1;
    cycles(3 * 600);
    measure_currents(600, mean);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (mask[p]) begin
        rd(phase_reg(p, PREG_CURRENT), data);
        check(magnitude(real'(signed'(data[15:0])) / 16.0 - mean[p]) < 1.0,
              $sformatf("code %0d: phase %0d reads %0.2f A after the clipping, plant %0.2f A", codes[c], p,
                        real'(signed'(data[15:0])) / 16.0, mean[p]));
      end
    end
    expect_no_clipping_isolation($sformatf("code %0d, after the clipping", codes[c]));
  end
  window_off(0);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the clipping");
endtask

// Shedding and phase loss on four phases, as in the small build

task automatic test_shed_and_phase_loss_four();
  logic [NUM_PHASES-1:0] mask;
  logic [31:0] data;
  longint injected;
  logic off_seen;
  real levels[4] = '{100.0, 10.0, 70.0, 70.0};
  int expected[4] = '{4, 1, 3, 3};
  mask = '0;
  for (int p = 0; p < 4; p++) mask[p] = 1'b1;
  apply_reset();
  setup_phases();
  setup_map(mask, '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_PHASE_LEVEL), (int'(20.0 * 16.0) << 16) | int'(30.0 * 16.0));
  wr(rail_reg(0, RREG_PHASE_CTRL), (1 << 24) | (4 << 16) | (8 << 8) | (4 << 4) | 1);
  commit(0);
  u_plant.set_load(0, levels[0], 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1440, 1760);
  add_shed_monitor(mask, 600);

  for (int k = 1; k < 3; k++) begin
    u_plant.set_load(0, levels[k], levels[k] > levels[k-1] ? 0.002 : 0.004);
    cycles(60000);
    expect_count(0, expected[k], $sformatf("load %0.0f A", levels[k]));
  end

  // Stage fault on an active phase, off within two periods, and an add restores the count
  wait_grid(0, 200);
  injected = u_trace.cycle;
  u_plant.fault_flag[1] = 1'b1;
  off_seen = 1'b0;
  while (u_trace.cycle < injected + 2 * 600) begin
    @(posedge clk);
    if (!pwm_high[1] && !pwm_low[1] && !stage_en[1]) begin
      off_seen = 1'b1;
      break;
    end
  end
  check(off_seen, "phase 1 still driven two periods after its stage fault");
  while (u_trace.cycle < injected + 4 * 600) @(posedge clk);
  expect_count(0, 2, "four periods after the phase loss");
  check_reinterleaved(NUM_PHASES'(4'b0101), 600);
  mask[1] = 1'b0;
  cycles(30000);
  expect_count(0, 3, "after the phase loss at 70 A");
  rd(phase_reg(1, PREG_STATUS), data);
  check(data[2:0] == PHASE_ISOLATED && data[7:4] == FAULT_STAGE, $sformatf("phase 1 status 0x%02h", data[7:0]));
  rd(phase_reg(3, PREG_STATUS), data);
  check(data[2:0] == PHASE_ACTIVE, "phase 3 not added after the loss");
  u_plant.fault_flag[1] = 1'b0;
  window_off(0);
endtask

// Exactly one pulse in every period of every phase across P commits. Three long periods after a
// commit every phase runs the new P at its slot, so from then on its rising edges are between
// 3P/4 and 5P/4 apart and a window of W cycles holds W / P pulses, give or take one at the ends.
// Two pulses in one period are caught by the PWM monitor all along.

int strict_rises[NUM_PHASES];
logic strict_count = 1'b0;
logic [NUM_PHASES-1:0] strict_mask = '0;

always @(posedge clk) begin
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!strict_count || !strict_mask[p]) strict_rises[p] = 0;
    else if (pwm_high[p] && !high_seen[p]) strict_rises[p]++;
  end
end

task automatic freq_pulse_per_period(input int phases);
  int steps[9] = '{600, 660, 600, 660, 1500, 300, 1500, 300, 1500};
  int periods;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0, 600);
  wr(rail_reg(0, RREG_PHASE_CTRL), (4 << 16) | (4 << 8) | (phases << 4) | 1);
  commit(0);
  strict_mask = '0;
  for (int p = 0; p < phases; p++) strict_mask[p] = 1'b1;
  u_plant.set_load(0, 5.0 * phases, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  window(0, 1400, 1800);
  periods = 0;

  for (int k = 1; k < 9; k++) begin
    int window_cycles;
    wait_grid(0, (steps[k-1] * (k + 1)) / 11);
    wr(rail_reg(0, RREG_PERIOD), steps[k]);
    commit(0);
    cycles(3 * 1500);
    window_cycles = 5 * 1500;
    for (int p = 0; p < phases; p++) begin
      mon_min_gap[p] = (3 * steps[k]) / 4;
      mon_max_gap[p] = (5 * steps[k]) / 4;
    end
    strict_count = 1'b1;
    cycles(window_cycles);
    strict_count = 1'b0;
    add_shed_monitor_off(strict_mask);
    for (int p = 0; p < phases; p++)
      check(strict_rises[p] >= window_cycles / steps[k] - 1 && strict_rises[p] <= window_cycles / steps[k] + 1,
            $sformatf("P %0d: phase %0d gave %0d pulses in %0d cycles", steps[k], p, strict_rises[p], window_cycles));
    periods += window_cycles / steps[k];
    expect_state(0, RAIL_RUN, PROT_NORMAL, $sformatf("after the change to %0d", steps[k]));
  end
  window_off(0);
  check(periods > 50, $sformatf("only %0d periods seen", periods));
endtask

task automatic test_freq_change_one_pulse_per_period();
  freq_pulse_per_period(4);
  if (NUM_PHASES > 4) freq_pulse_per_period(NUM_PHASES);
endtask

// Reset in mid-hiccup, mid-crowbar and mid-commit, then an access in the first cycle after it

task automatic first_write_after_reset_to(input logic [11:0] addr, input logic [31:0] data);
  rst_n <= 1'b0;
  psel <= 1'b0;
  penable <= 1'b0;
  cycles(4);
  psel <= 1'b1;
  pwrite <= 1'b1;
  paddr <= addr;
  pwdata <= data;
  pstrb <= 4'hF;
  @(posedge clk);
  mirror_reset();
  rst_n <= 1'b1;
  penable <= 1'b1;
  @(posedge clk);
  check(!pready, "PREADY in the first access cycle after reset");
  @(posedge clk);
  check(pready && !pslverr, "first write after reset did not complete cleanly");
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
  @(posedge clk);
  mirror_write(addr, data, 4'hF);
endtask

task automatic expect_rail_stays_off(input int length);
  logic driven;
  driven = 1'b0;
  for (int k = 0; k < length; k++) begin
    @(posedge clk);
    if (vadc_start != '0 || stage_en != '0 || pwm_high != '0 || pwm_low != '0) driven = 1'b1;
  end
  check(!driven, "outputs active after reset with every rail off");
  rd_expect(rail_reg(0, RREG_STATUS), 0, 32'h0000_013F);
  rd_expect(rail_reg(0, RREG_FAULT_STATUS), 0);
endtask

task automatic test_reset_mid_hiccup_and_commit();
  apply_reset();

  // Mid-hiccup, the rail must not restart after the reset
  running_rails();
  wr(rail_reg(0, RREG_HICCUP), 2);
  answer_codes(0, 2000, 1);
  wait_prot(0, PROT_HICCUP, 2000);
  cycles(500);
  first_access_after_reset(rail_reg(0, RREG_STATUS), {4'h0, 4'(NUM_PHASES), 4'(NUM_PHASES), 20'h00600});
  expect_clean_after_reset();
  rd_expect(REG_FAULT_LOG, 0);
  rd_expect(rail_reg(0, RREG_HICCUP), RST_HICCUP);
  expect_rail_stays_off(3 * 2048);

  // Mid-crowbar, with a write in the first cycle
  running_rails();
  answer_codes(0, 2000, 1);
  cycles(10);
  expect_state(0, RAIL_FAULT, PROT_CROWBAR, "before the reset");
  first_write_after_reset_to(REG_IRQ_MASK, 32'h0000_0FFF);
  rd_expect(REG_IRQ_MASK, 32'h0000_0FFF);
  check(!irq, "o_irq high after reset with the status clear");
  wr(REG_IRQ_MASK, 0);
  expect_clean_after_reset();
  expect_rail_stays_off(2000);

  // Mid-commit, with a shadow write in the first cycle that must not be refused
  running_rails();
  wait_grid(0, 40);
  wr(rail_reg(0, RREG_VTARGET), 1650);
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);
  rd_expect(rail_reg(0, RREG_STATUS), 1 << STATUS_COMMIT_PENDING_BIT, 1 << STATUS_COMMIT_PENDING_BIT);
  first_write_after_reset_to(rail_reg(0, RREG_VTARGET), 1234);
  rd_expect(rail_reg(0, RREG_VTARGET), 1234);
  rd_expect(rail_reg(0, RREG_STATUS), 0, 1 << STATUS_COMMIT_PENDING_BIT);
  rd_expect(rail_reg(0, RREG_CTRL), 0);
  rd_expect(rail_reg(0, RREG_SLEW_VALUE), 0);
  expect_rail_stays_off(2000);

  // And the rail comes up normally afterwards
  running_rails();
  settle();
  window(0, 1540, 1660);
  cycles(10000);
  window_off(0);
endtask
