// Fast add from one driving phase, and the gain change it brings

// ADC timing drawn per conversion from a generator of the test's own, so that a seed gives the
// same run whatever else draws from $urandom
logic fast_jitter = 1'b0;
int fast_jitter_state = 1;

function automatic int jitter_draw(input int low, input int high);
  fast_jitter_state = fast_jitter_state * 1103515245 + 12345;
  return low + ((fast_jitter_state >>> 16) & 32'h7FFF) % (high - low + 1);
endfunction

// A new voltage ADC latency for each request, a new current ADC interval after each sample
always @(negedge clk) begin
  if (fast_jitter) begin
    if (vadc_start[0]) vadc_latency[0] = jitter_draw(2, 6);
    for (int p = 0; p < NUM_PHASES; p++) if (iadc_valid[p]) iadc_interval[p] = jitter_draw(9, 15);
  end
end

// Rising enables of rail 0, counted for the log
int fast_enable_rises = 0;
logic [NUM_PHASES-1:0] fast_enable_q = '0;

always @(posedge clk) begin
  if (!rst_n) fast_enable_rises <= 0;
  else fast_enable_rises <= fast_enable_rises + $countones(stage_en & ~fast_enable_q & rail_phases(0));
  fast_enable_q <= stage_en;
end

// Output extremes of rail 0 while watched. The window stops after ten errors, so it cannot give them.
logic fast_watch = 1'b0;
real fast_lowest;
real fast_highest;

always @(posedge clk) begin
  if (fast_watch) begin
    if (u_plant.vout[0] < fast_lowest) fast_lowest = u_plant.vout[0];
    if (u_plant.vout[0] > fast_highest) fast_highest = u_plant.vout[0];
  end
end

function automatic void fast_watch_start();
  fast_lowest = 10.0;
  fast_highest = -10.0;
  fast_watch = 1'b1;
endfunction

localparam real FAST_VIN = 12.0;
localparam int FAST_LEVEL = 40;
localparam int FAST_HOLD = 4;

// AUTO with WAKE 1 and DEBOUNCE 2, PHASE_MIN 1 and PHASE_MAX of every phase of the build
function automatic int fast_phase_ctrl();
  return (1 << 24) | (1 << 16) | (2 << 8) | (NUM_PHASES << 4) | 1;
endfunction

task automatic fast_rail_setup(input int ov, input int uv, input int slew);
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0, 300, 1600, slew, ov, uv);
  wr(rail_reg(0, RREG_FEEDFORWARD), vin_gain_for(FAST_VIN));
  wr(rail_reg(0, RREG_PHASE_CTRL), fast_phase_ctrl());
  wr(rail_reg(0, RREG_PHASE_LEVEL), (800 << 16) | 960);
  wr(rail_reg(0, RREG_FAST_ADD), (FAST_HOLD << 16) | FAST_LEVEL);
endtask

task automatic expect_no_fault(input string where);
  logic [31:0] records[$];
  read_log(records);
  foreach (records[k]) $display("%s: fault record 0x%08h, code %0d", where, records[k], records[k][27:24]);
  check(records.size() == 0 && !irq, $sformatf("%s: %0d fault records, interrupt %b", where, records.size(), irq));
  expect_state(0, RAIL_RUN, PROT_NORMAL, where);
endtask

// Poll the driving count on STATUS until it reaches a value
task automatic wait_driving(input int count, input int limit, input string where);
  logic [31:0] status;
  int waited;
  waited = 0;
  forever begin
    rd(rail_reg(0, RREG_STATUS), status);
    if (int'(status[31:28]) == count) break;
    if (waited >= limit) begin
      check(0, $sformatf("%s: driving count %0d, expected %0d within %0d cycles", where, status[31:28], count, limit));
      break;
    end
    cycles(20);
    waited += 23;
  end
endtask

// Small build at 2 MHz with 40 A on a rail that sheds to one phase. The reset DUTY_LIMIT leaves
// the duty free up to 87.5%, and OV sits at 1.2 V. The output must stay within 10% of 0.8 V (the
// window of the random-load tests) from the start of run, with no fault, and settle within 1%.
task automatic fast_add_one_phase(input int seed);
  int taken;
  fast_rail_setup(2400, 0, 32'h0800);
  wr(rail_reg(0, RREG_DUTY_LIMIT), RST_DUTY_LIMIT);
  commit(0);
  fast_jitter_state = seed;
  fast_jitter = 1'b1;
  u_plant.set_load(0, 40.0, 0.0);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  enable_rail(0);
  wait_state(0, RAIL_RUN, 120000);
  window(0, 1440, 1760);
  fast_watch_start();
  wait_driving(1, 20000, $sformatf("seed %0d", seed));
  cycles(40000);
  settle_to_target(0, 20000, $sformatf("seed %0d", seed), taken);
  fast_watch = 1'b0;
  $display("seed %0d: output between %0.4f and %0.4f V in run, %0d phase enables", seed, fast_lowest, fast_highest,
           fast_enable_rises);
  window_off(0);
  expect_no_fault($sformatf("seed %0d", seed));
  fast_jitter = 1'b0;
  vadc_latency[0] = 20;
  for (int p = 0; p < NUM_PHASES; p++) iadc_interval[p] = 12;
endtask

task automatic test_fast_add_one_phase_2m();
  for (int seed = 1; seed <= 6; seed++) fast_add_one_phase(seed);
endtask

// Rail 0 with every phase of the build, shed to one phase at 20 A, then stepped to 20 A per phase
// of the build. Inside the OV and UV codes all along, and in run.
localparam real FAST_LIGHT = 20.0;

function automatic real fast_heavy();
  return 20.0 * real'(NUM_PHASES);
endfunction

task automatic fast_step_start();
  fast_rail_setup(1800, 1300, 1748);
  fast_step_enable();
endtask

// Commit, light load and EN, then the window and monitors from run
task automatic fast_step_enable();
  commit(0);
  u_plant.set_load(0, FAST_LIGHT, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  window(0, 1300, 1800);
  fast_watch_start();
  add_shed_monitor(rail_phases(0), 300);
endtask

// The fast add must fill the rail to PHASE_MAX within a few samples of the step
task automatic expect_filled(input string where);
  int count;
  int waited;
  count = 0;
  waited = 0;
  while (count != NUM_PHASES && waited < 1200) begin
    read_active_count(0, count);
    waited += 3;
  end
  check(count == NUM_PHASES, $sformatf("%s: %0d phases after the step, expected PHASE_MAX %0d", where, count,
                                       NUM_PHASES));
endtask

task automatic fast_step_end(input string where);
  int taken;
  cycles(20000);
  settle_to_target(0, 60000, where, taken);
  fast_watch = 1'b0;
  $display("%s: output between %0.4f and %0.4f V, UV 0.6500 V, OV 0.9000 V", where, fast_lowest, fast_highest);
  window_off(0);
  add_shed_monitor_off(rail_phases(0));
  expect_no_fault(where);
endtask

task automatic test_fast_add_load_step();
  fast_step_start();
  wait_driving(1, 40000, "shed before the step");
  cycles(3000);
  u_plant.set_load(0, fast_heavy(), 0.0);
  expect_filled("load step at one phase");
  fast_step_end("load step at one phase");
endtask

// The load steps as the rail sheds its second phase: at the shed decision, which STATUS shows
// as N = 1 while the shed phase still drives, and 0, 1 and 2 samples after the shed phase's
// enable falls, where Nd drops to 1 and the gain follows one sample later. Each case starts
// from reset.
task automatic test_shed_then_step_fast_add();
  for (int delay = -1; delay <= 2; delay++) begin
    string where;
    int count;
    int waited;
    where = delay < 0 ? "step at the shed decision" : $sformatf("step %0d samples after the shed", delay);
    fast_step_start();
    count = NUM_PHASES;
    waited = 0;
    while (count > 1 && waited < 100000) begin
      read_active_count(0, count);
      waited += 3;
    end
    check(count == 1, $sformatf("%s: %0d phases after %0d cycles at %0.0f A", where, count, waited, FAST_LIGHT));
    if (delay >= 0) begin
      while ($countones(stage_en & rail_phases(0)) > 1) @(posedge clk);
      for (int k = 0; k < delay; k++) begin
        @(posedge clk);
        while (!vadc_start[0]) @(posedge clk);
      end
    end
    u_plant.set_load(0, fast_heavy(), 0.0);
    expect_filled(where);
    fast_step_end(where);
  end
endtask

// Traced duties of rail 0 while watched, against a DMIN of the test's own
logic fast_duty_watch = 1'b0;
int fast_duty_dmin = 0;
int fast_duty_count = 0;
int fast_duty_low = 0;
int fast_duty_floor = 0;

always @(posedge clk) begin
  if (fast_duty_watch && duty_valid[0]) begin
    fast_duty_count++;
    if (int'(duty[0]) == fast_duty_dmin) fast_duty_floor++;
    if (int'(duty[0]) < fast_duty_dmin) begin
      fast_duty_low++;
      if (fast_duty_low <= 10)
        $display("ERROR duty 0x%04h below DMIN 0x%04h at cycle %0d", duty[0], fast_duty_dmin, u_trace.cycle);
    end
  end
end

// Fast add from one phase with DMIN at 0x0800, then a load release. The fast add is off until
// the rail sits at one phase and comes on together with a load step to 80 A, so the add comes at
// a known point. After the rail has settled the load falls to 40 A, which must take the traced
// duty down to DMIN and never below it. A release to 0 A from two phases at 40 A each would end
// above 0.9 V in this plant whatever the filter does, because the duty cannot go below DMIN. From the start of run the rail stays in run and the output
// between 0.65 and 0.9 V. OV sits at 1.2 V because a soft start from 0 V at a duty of at least
// DMIN rings past 0.9 V.
localparam int FAST_DMIN = 32'h0800;

task automatic test_fast_add_dmin();
  int taken;
  int count;
  int rises;
  fast_rail_setup(2400, 1300, 1748);
  wr(rail_reg(0, RREG_DUTY_LIMIT), (coef_dmax << 16) | FAST_DMIN);
  wr(rail_reg(0, RREG_FAST_ADD), FAST_HOLD << 16);
  commit(0);
  fast_duty_dmin = FAST_DMIN;
  u_plant.set_load(0, 40.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  window(0, 1300, 1800);
  fast_watch_start();
  fast_duty_watch = 1'b1;
  wait_driving(1, 60000, "shed to one phase");
  cycles(3000);
  read_active_count(0, count);
  check(count == 1, $sformatf("%0d phases before the step, expected 1", count));

  // Duties at DMIN before the step do not count
  fast_duty_floor = 0;
  rises = fast_enable_rises;
  wr(rail_reg(0, RREG_FAST_ADD), (FAST_HOLD << 16) | FAST_LEVEL);
  commit(0);
  u_plant.set_load(0, 80.0, 0.0);
  cycles(900);
  read_active_count(0, count);
  check(count > 1 && fast_enable_rises > rises,
        $sformatf("%0d phases and %0d enables after the step, expected a fast add", count, fast_enable_rises - rises));
  cycles(30000);
  settle_to_target(0, 40000, "after the fast add", taken);

  // Release, counted from here
  fast_duty_floor = 0;
  u_plant.set_load(0, 40.0, 0.0);
  cycles(30000);
  settle_to_target(0, 60000, "after the release", taken);
  fast_duty_watch = 1'b0;
  fast_watch = 1'b0;
  $display("output between %0.4f and %0.4f V in run, %0d duties, %0d at DMIN after the release, %0d below",
           fast_lowest, fast_highest, fast_duty_count, fast_duty_floor, fast_duty_low);
  check(fast_duty_low == 0, $sformatf("%0d traced duties below DMIN", fast_duty_low));
  check(fast_duty_floor > 0, "no traced duty at DMIN after the release, so u never went below DMIN");
  window_off(0);
  expect_no_fault("fast add and release with DMIN 0x0800");
endtask
