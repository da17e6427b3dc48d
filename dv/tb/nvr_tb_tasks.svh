// Testbench tasks shared by the tests, included in nvr_tb

string test_name;

// Samples that must produce no duty, such as one replaced in the hold register. The model judges
// the exact count.
int latency_misses_expected[NUM_RAILS] = '{default: 0};

int coef_set[NUM_COEFS];
int coef_dmin = 0;
int coef_dmax = 32'hE000;

// Checks

function automatic void check(input logic condition, input string message);
  if (!condition) begin
    errors++;
    if (errors <= 40) $display("ERROR %s: %s (cycle %0d)", test_name, message, u_trace.cycle);
  end
endfunction

task automatic cycles(input int count);
  repeat (count) @(posedge clk);
endtask

// The trace runs on a little so the model sees the duties of the last samples
task automatic finish_test();
  int total;
  cycles(100);
  total = errors + window_errors + u_plant.shoot_through_errors;
  for (int p = 0; p < NUM_PHASES; p++) total += pwm_errors[p];
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (latency_unanswered[r] < latency_misses_expected[r]) begin
      $display("ERROR rail %0d: %0d samples without a duty, expected at least %0d", r, latency_unanswered[r],
               latency_misses_expected[r]);
      total++;
    end
    total += latency_errors[r];
    $display("rail %0d worst sense-to-duty latency %0d cycles, %0d samples without a duty", r, latency_worst[r],
             latency_unanswered[r]);
  end
  u_trace.close();
  if (total == 0) $display("TEST %s PASSED", test_name);
  else $display("TEST %s FAILED with %0d errors", test_name, total);
  $finish;
endtask

// Coefficient set, lines of name and value. The default set comes from +COEF.

task automatic load_coefficients(input string path = "");
  string name;
  int fd;
  int value;
  int found;
  string line;
  for (int k = 0; k < NUM_COEFS; k++) coef_set[k] = 0;
  if (path == "" && !$value$plusargs("COEF=%s", path)) begin
    check(0, "no coefficient file given with +COEF");
    return;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    check(0, $sformatf("cannot open %s", path));
    return;
  end
  found = 0;
  while (!$feof(fd)) begin
    if ($fgets(line, fd) == 0) break;
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%s %d", name, value) != 2) continue;
    case (name)
      "b0": coef_set[COEF_B0] = value;
      "b1": coef_set[COEF_B1] = value;
      "b2": coef_set[COEF_B2] = value;
      "b3": coef_set[COEF_B3] = value;
      "a1": coef_set[COEF_A1] = value;
      "a2": coef_set[COEF_A2] = value;
      "a3": coef_set[COEF_A3] = value;
      "dmin": coef_dmin = value;
      "dmax": coef_dmax = value;
      default: ;
    endcase
    found++;
  end
  $fclose(fd);
  check(found >= NUM_COEFS, $sformatf("only %0d values in %s", found, path));
endtask

// Set for the rail's sample count S and the switching frequency nearest to 600 MHz / P (400 kHz,
// 1 MHz or 2 MHz). S is the rail's assigned count in the map the testbench wrote.
function automatic string coefficient_file(input int rail, input int period);
  string rate;
  if (period >= 857) rate = "400k";
  else if (period > 400) rate = "1m";
  else rate = "2m";
  return $sformatf("coef_s%0d_%s.txt", assigned_count(rail), rate);
endfunction

// Each rail keeps its own set, because the two rails of the large build can differ in S.
// coef_set holds the set loaded last.
int rail_coef_set[NUM_RAILS][NUM_COEFS];

task automatic select_coefficients(input int rail, input int period);
  string folder;
  string name;
  string path;
  int fd;
  name = coefficient_file(rail, period);
  if (!$value$plusargs("CASES=%s", folder)) folder = "";
  path = {folder, "/", name};
  fd = (folder == "") ? 0 : $fopen(path, "r");
  if (fd == 0) begin
    $display("note: %s not found, rail %0d uses the default coefficients", name, rail);
    load_coefficients();
  end else begin
    $fclose(fd);
    load_coefficients(path);
    $display("rail %0d coefficients from %s", rail, name);
  end
  rail_coef_set[rail] = coef_set;
endtask

// APB4 master, one transfer at a time. An idle cycle follows each transfer unless
// back-to-back transfers are asked for.
logic apb_back_to_back = 1'b0;
logic apb_request = 1'b0;
event apb_finished;
logic apb_req_write;
logic [11:0] apb_req_addr;
logic [31:0] apb_req_data;
logic [3:0] apb_req_strb;
logic [31:0] apb_rsp_data;
logic apb_rsp_err;
int apb_rsp_waits;

// The driver is one process, so the transfer is not copied into every call site. It acts
// 1 ps after the clock edge, after the test thread has had its turn in that time step.
initial begin
  forever begin
    @(posedge clk);
    #1;
    while (apb_request && rst_n) begin
      apb_request = 1'b0;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = apb_req_write;
      paddr = apb_req_addr;
      pwdata = apb_req_data;
      pstrb = apb_req_write ? apb_req_strb : 4'h0;
      pprot = 3'(u_trace.cycle);
      @(posedge clk);
      #1;
      penable = 1'b1;
      apb_rsp_waits = 0;
      do begin
        @(posedge clk);
        if (!pready) apb_rsp_waits++;
      end while (!pready && apb_rsp_waits < 64);
      apb_rsp_data = prdata;
      apb_rsp_err = pslverr;
      -> apb_finished;
      #1;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  end
end

task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
  apb_req_write = write;
  apb_req_addr = addr;
  apb_req_data = data;
  apb_req_strb = strb;
  apb_request = 1'b1;
  @(apb_finished);
  rdata = apb_rsp_data;
  err = apb_rsp_err;
  check(apb_rsp_waits < 64, $sformatf("no PREADY for address 0x%03h", addr));
  check(apb_rsp_waits == 1, $sformatf("transfer to 0x%03h took %0d wait states", addr, apb_rsp_waits));
  if (write && !err) mirror_write(addr, data, strb);
  if (!write && !err) mirror_read(addr, rdata);
  if (!apb_back_to_back) @(posedge clk);
endtask

function automatic int strobe_mask(input logic [3:0] strb);
  int mask;
  mask = 0;
  for (int k = 0; k < 4; k++) if (strb[k]) mask |= 32'hFF << (8 * k);
  return mask;
endfunction

function automatic logic is_shadowed(input int index);
  return index > RREG_STATUS / 4 && (index < RREG_VADC_TIMEOUT / 4 || index == RREG_FAST_ADD / 4 ||
                                     index == RREG_FEEDFORWARD / 4);
endfunction

function automatic void commit_mirror(input int rail, input logic from_request);
  for (int k = 0; k < RAIL_WORDS; k++) if (is_shadowed(k)) active[rail][k] = from_request ? requested[rail][k] : shadow[rail][k];
  commit_open[rail] = 1'b0;
endfunction

function automatic void mirror_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
  int mask;
  mask = strobe_mask(strb);
  if (addr == REG_PHASE_RAIL && NUM_RAILS > 1) map_rail = (map_rail & ~NUM_PHASES'(mask)) | NUM_PHASES'(data & mask);
  if (addr == REG_PHASE_ASSIGN) map_assign = (map_assign & ~NUM_PHASES'(mask)) | NUM_PHASES'(data & mask);
  if (addr >= RAIL_BASE && addr < RAIL_BASE + RAIL_STRIDE * NUM_RAILS) begin
    int rail;
    int index;
    logic was_on;
    rail = (addr - RAIL_BASE) / RAIL_STRIDE;
    index = ((addr - RAIL_BASE) % RAIL_STRIDE) / 4;
    was_on = rail_enabled(rail);
    if (index < RAIL_WORDS) begin
      shadow[rail][index] = (shadow[rail][index] & ~mask) | (data & mask);
      if (!is_shadowed(index)) active[rail][index] = shadow[rail][index];
    end

    // Commit at once on an off rail, at a later boundary on a running one
    if (index == RREG_CTRL / 4 && strb[1] && data[CTRL_COMMIT_BIT]) begin
      if (!was_on) commit_mirror(rail, 1'b0);
      else if (!commit_open[rail]) begin
        requested[rail] = shadow[rail];
        commit_open[rail] = 1'b1;
      end
    end
    if (index == RREG_CTRL / 4 && !rail_enabled(rail) && commit_open[rail]) commit_mirror(rail, 1'b1);
  end
endfunction

// A STATUS read without COMMIT_PENDING closes the open commit
function automatic void mirror_read(input logic [11:0] addr, input logic [31:0] data);
  if (addr >= RAIL_BASE && addr < RAIL_BASE + RAIL_STRIDE * NUM_RAILS) begin
    int rail;
    rail = (addr - RAIL_BASE) / RAIL_STRIDE;
    if ((addr - RAIL_BASE) % RAIL_STRIDE == RREG_STATUS && !data[STATUS_COMMIT_PENDING_BIT] && commit_open[rail])
      commit_mirror(rail, 1'b1);
  end
endfunction

task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
  logic [31:0] rdata;
  logic err;
  apb_transfer(1'b1, addr, data, strb, rdata, err);
  check(!err, $sformatf("write 0x%08h to 0x%03h refused", data, addr));
endtask

task automatic wr_refused(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
  logic [31:0] rdata;
  logic err;
  apb_transfer(1'b1, addr, data, strb, rdata, err);
  check(err, $sformatf("write 0x%08h to 0x%03h accepted, expected PSLVERR", data, addr));
endtask

task automatic rd(input logic [11:0] addr, output logic [31:0] data);
  logic err;
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  check(!err, $sformatf("read of 0x%03h refused", addr));
endtask

task automatic rd_expect(input logic [11:0] addr, input logic [31:0] expected, input logic [31:0] mask = 32'hFFFF_FFFF);
  logic [31:0] data;
  rd(addr, data);
  check((data & mask) == (expected & mask),
        $sformatf("read 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask));
endtask

// Reset

// Every test starts from a discharged plant
task automatic apply_reset(input int length = 8);
  rst_n <= 1'b0;
  psel <= 1'b0;
  penable <= 1'b0;
  u_plant.discharge();
  cycles(length);
  mirror_reset();
  rst_n <= 1'b1;
  @(posedge clk);
endtask

// Rail set-up

task automatic wait_status(input int rail, input int lsb, input int width, input int value, input int limit,
                           input string what);
  logic [31:0] status;
  int waited;
  waited = 0;
  forever begin
    rd(rail_reg(rail, RREG_STATUS), status);
    if (((status >> lsb) & ((1 << width) - 1)) == value) break;
    if (waited >= limit) begin
      check(0, $sformatf("rail %0d: %s not seen within %0d cycles, status 0x%08h", rail, what, limit, status));
      break;
    end
    cycles(50);
    waited += 53;
  end
endtask

task automatic wait_state(input int rail, input int state, input int limit = 200000);
  wait_status(rail, STATUS_STATE_LSB, 3, state, limit, $sformatf("state %0d", state));
endtask

// Rail and phase states as software sees them

task automatic read_rail_state(input int rail, output int state, output int prot);
  logic [31:0] status;
  rd(rail_reg(rail, RREG_STATUS), status);
  state = int'(status[2:0]);
  prot = int'(status[5:4]);
endtask

// A prot state of -1 accepts any
task automatic expect_state(input int rail, input int state, input int prot, input string where);
  int seen_state;
  int seen_prot;
  read_rail_state(rail, seen_state, seen_prot);
  check(seen_state == state && (prot < 0 || seen_prot == prot),
        $sformatf("%s: rail %0d state %0d prot %0d, expected %0d and %0d", where, rail, seen_state, seen_prot, state,
                  prot));
endtask

task automatic read_active_count(input int rail, output int count);
  logic [31:0] status;
  rd(rail_reg(rail, RREG_STATUS), status);
  count = int'(status[19:16]);
endtask

task automatic read_isolated(output logic [NUM_PHASES-1:0] isolated);
  logic [31:0] data;
  rd(REG_PHASE_ISO, data);
  isolated = NUM_PHASES'(data);
endtask

task automatic read_phase_state(input int phase, output int state);
  logic [31:0] data;
  rd(phase_reg(phase, PREG_STATUS), data);
  state = int'(data[2:0]);
endtask

// Interrupt output as a port-side fault watch: only the given IRQ_STATUS bits reach o_irq
task automatic arm_irq(input logic [11:0] bits);
  wr(REG_IRQ_STATUS, 32'hFFF);
  wr(REG_IRQ_MASK, 32'(bits));
endtask

task automatic wait_prot(input int rail, input int prot, input int limit = 200000);
  wait_status(rail, STATUS_PROT_LSB, 2, prot, limit, $sformatf("prot state %0d", prot));
endtask

// Stimulus timing from the port grid: wait until the master count of the cycle just ended is
// the given value
task automatic wait_grid(input int rail, input int count);
  @(posedge clk);
  while (grid_count[rail] != count) @(posedge clk);
endtask

task automatic wait_boundary(input int rail);
  @(posedge clk);
  while (!grid_boundary[rail]) @(posedge clk);
endtask

task automatic commit(input int rail);
  wr(rail_reg(rail, RREG_CTRL), (shadow[rail][0] & 32'h3) | (1 << CTRL_COMMIT_BIT));
  wait_status(rail, STATUS_COMMIT_PENDING_BIT, 1, 0, 20000, "commit done");
endtask

// Phases of each rail, large build splits 6 and 6 unless told otherwise
task automatic setup_map(input logic [NUM_PHASES-1:0] assign_mask, input logic [NUM_PHASES-1:0] rail_mask);
  wr(REG_PHASE_ASSIGN, 32'(assign_mask));
  if (NUM_RAILS > 1) wr(REG_PHASE_RAIL, 32'(rail_mask));
endtask

task automatic setup_phases(input int latency = 0);
  for (int p = 0; p < NUM_PHASES; p++) begin
    wr(phase_reg(p, PREG_ITRIM), (IADC_GAIN_TRIM << 16) | IADC_ZERO);
    iadc_latency[p] = latency;
  end
  wr(REG_IADC_CFG, (64 << 8) | latency);
endtask

// Coefficients into a bank, the numerator scaled so the integrator stays intact
task automatic write_bank(input int rail, input int bank, input int scale_num = 1, input int scale_den = 1);
  for (int k = 0; k < NUM_COEFS; k++)
    wr(coef_reg(rail, bank, k),
       32'(k <= COEF_B3 ? rail_coef_set[rail][k] * scale_num / scale_den : rail_coef_set[rail][k]));
endtask

// The default slew of 1748 (0.0267 codes per cycle) ramps a soft start from 0 V to the default
// target of 1600 codes in about 60,000 cycles. We keep the ramp slow so that the output is close to
// the target when the rail enters run, where UV is no longer masked.
task automatic setup_rail(input int rail, input int period = 600, input int target = 1600, input int slew = 1748,
                          input int ov = 1800, input int uv = 1300);
  select_coefficients(rail, period);
  wr(rail_reg(rail, RREG_PERIOD), period);
  wr(rail_reg(rail, RREG_VTARGET), target);
  wr(rail_reg(rail, RREG_SLEW), slew);
  wr(rail_reg(rail, RREG_DUTY_LIMIT), (coef_dmax << 16) | coef_dmin);
  wr(rail_reg(rail, RREG_OV), ((ov - 100) << 16) | ov);
  wr(rail_reg(rail, RREG_UV), (4 << 16) | uv);
  wr(rail_reg(rail, RREG_PWM_TIMING), (4 << 24) | (8 << 16) | (16 << 8) | 16);
  wr(rail_reg(rail, RREG_PHASE_CTRL), (4 << 16) | (4 << 8) | (12 << 4) | 1);
  wr(rail_reg(rail, RREG_VADC_TIMEOUT), 200);
  write_bank(rail, 1);
  wr(rail_reg(rail, RREG_BANK), 1);
  commit(rail);
endtask

// Soft-start preset for a stage input voltage, VIN_GAIN = round(134217.728 / Vin), committed
function automatic int vin_gain_for(input real volts);
  return int'(134217.728 / volts);
endfunction

task automatic set_vin_gain(input int rail, input real volts);
  wr(rail_reg(rail, RREG_FEEDFORWARD), vin_gain_for(volts));
  commit(rail);
endtask

task automatic enable_rail(input int rail);
  wr(rail_reg(rail, RREG_CTRL), 1 << CTRL_EN_BIT);
endtask

task automatic disable_rail(input int rail);
  wr(rail_reg(rail, RREG_CTRL), 0);
endtask

// Open-loop voltage sample in place of the ADC model
task automatic inject_sample(input int rail, input int code);
  vadc_inject_code[rail] <= 12'(code);
  vadc_inject_valid[rail] <= 1'b1;
  @(posedge clk);
  vadc_inject_valid[rail] <= 1'b0;
endtask

// Hand a rail's ADC over to injected codes. We wait until no conversion is in flight, because the
// ADC model drops one that is due after the hand-over, and its request would then stay unanswered
// until it times out.
task automatic take_vadc(input int rail);
  int quiet;
  quiet = 0;
  while (quiet < 2) begin
    @(posedge clk);
    quiet = vadc_idle[rail] && !vadc_start[rail] ? quiet + 1 : 0;
  end
  vadc_external[rail] <= 1'b1;
endtask

// Window on the plant voltage around a code
function automatic void window(input int rail, input int low_code, input int high_code);
  window_low[rail] = real'(low_code) * VOLT_PER_CODE;
  window_high[rail] = real'(high_code) * VOLT_PER_CODE;
  vout_min[rail] = 10.0;
  vout_max[rail] = -10.0;
  window_on[rail] = 1'b1;
endfunction

function automatic void window_off(input int rail);
  window_on[rail] = 1'b0;
endfunction

// Mean of the plant output over a number of cycles
task automatic measure_vout(input int rail, input int length, output real mean);
  real sum;
  sum = 0.0;
  for (int k = 0; k < length; k++) begin
    @(posedge clk);
    sum += u_plant.vout[rail];
  end
  mean = sum / real'(length);
endtask

// Phase currents averaged over a number of cycles
task automatic measure_currents(input int length, output real mean[NUM_PHASES]);
  for (int p = 0; p < NUM_PHASES; p++) mean[p] = 0.0;
  for (int k = 0; k < length; k++) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PHASES; p++) mean[p] += u_plant.current[p];
  end
  for (int p = 0; p < NUM_PHASES; p++) mean[p] /= real'(length);
endtask

function automatic logic [NUM_PHASES-1:0] rail_phases(input int rail);
  logic [NUM_PHASES-1:0] mask;
  for (int p = 0; p < NUM_PHASES; p++) mask[p] = (NUM_RAILS > 1) ? (map_rail[p] == rail) : (rail == 0);
  return mask;
endfunction

// Default split: small build all on rail 0, large build 6 and 6
task automatic setup_default_map();
  logic [NUM_PHASES-1:0] upper;
  upper = '0;
  if (NUM_RAILS > 1) for (int p = NUM_PHASES / 2; p < NUM_PHASES; p++) upper[p] = 1'b1;
  setup_map('1, upper);
endtask

// Settling: the plant output within 1% of the target, and staying there for SETTLE_DWELL
// cycles. The time taken counts to the start of that stretch.
localparam int SETTLE_DWELL = 6000;

task automatic settle_to_target(input int rail, input int limit, input string where, output int taken,
                                input int target = -1);
  real band;
  real goal;
  int stretch;
  int waited;
  if (target < 0) target = active[rail][RREG_VTARGET/4] & 32'hFFF;
  goal = real'(target) * VOLT_PER_CODE;
  band = 0.01 * goal;
  stretch = 0;
  waited = 0;
  while (stretch < SETTLE_DWELL && waited < limit + SETTLE_DWELL) begin
    @(posedge clk);
    waited++;
    if (u_plant.vout[rail] > goal - band && u_plant.vout[rail] < goal + band) stretch++;
    else stretch = 0;
  end
  taken = waited - stretch;
  check(stretch >= SETTLE_DWELL && taken <= limit,
        $sformatf("%s: rail %0d not within 1%% of %0.4f V after %0d cycles, output %0.4f V", where, rail, goal, limit,
                  u_plant.vout[rail]));
  $display("rail %0d settled within 1%% in %0d cycles (%0.1f us) %s", rail, taken, real'(taken) / 600.0, where);
endtask

// Fixed wait of 40,000 cycles, or 150,000 in a build with fewer than twelve phases, which samples
// less often and settles more slowly. For each enabled rail it prints the cycle, counted from the
// call, from which the output stayed within 1% of its target to the end of the wait. The tests call
// it once the rail is in run, so the printed count starts there and not at the soft start. An
// explicit length is a plain wait.
task automatic settle(input int length = -1);
  int limit;
  real goal[NUM_RAILS];
  int entered[NUM_RAILS];
  if (length >= 0) begin
    cycles(length);
    return;
  end
  limit = NUM_PHASES < 12 ? 150000 : 40000;
  for (int r = 0; r < NUM_RAILS; r++) begin
    goal[r] = real'(active[r][RREG_VTARGET/4] & 32'hFFF) * VOLT_PER_CODE;
    entered[r] = -1;
  end
  for (int k = 0; k < limit; k++) begin
    @(posedge clk);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (u_plant.vout[r] > 0.99 * goal[r] && u_plant.vout[r] < 1.01 * goal[r]) begin
        if (entered[r] < 0) entered[r] = k;
      end else begin
        entered[r] = -1;
      end
    end
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_enabled(r)) continue;
    if (entered[r] >= 0) $display("rail %0d within 1%% from %0d cycles after the soft start", r, entered[r]);
    else $display("rail %0d not within 1%% %0d cycles after the soft start", r, limit);
  end
endtask

// Add and shed monitor: no second pulse in a period and no period without one, except one that
// the duty on the port may have skipped. The period and the limits come from the register
// mirror, so the period argument only has to agree with it.
function automatic void add_shed_monitor(input logic [NUM_PHASES-1:0] mask, input int period);
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      int rail;
      rail = NUM_RAILS > 1 ? int'(map_rail[p]) : 0;
      check(period == (active[rail][RREG_PERIOD/4] & 32'h7FF),
            $sformatf("add and shed monitor on phase %0d at P %0d, rail %0d runs %0d", p, period, rail,
                      active[rail][RREG_PERIOD/4] & 32'h7FF));
      mon_add_shed[p] = 1'b1;
    end
  end
endfunction

// Also ends the rise-gap limits that a test sets on its own
function automatic void add_shed_monitor_off(input logic [NUM_PHASES-1:0] mask);
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (mask[p]) begin
      mon_add_shed[p] = 1'b0;
      mon_min_gap[p] = 0;
      mon_max_gap[p] = 0;
    end
  end
endfunction
