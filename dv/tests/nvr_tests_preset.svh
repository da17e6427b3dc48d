// Soft-start preset from FEEDFORWARD.VIN_GAIN

// The preset may move a pre-charged output by 30 mV (60 codes) at most, and never above 1700 codes
localparam int PRESET_SAG = 60;
localparam int PRESET_CEILING = 1700;
localparam int PRESET_RUN_CYCLES = 40000;

// First request, strobe and duty of rail 0 after the watch is armed
logic preset_watch = 1'b0;
longint preset_request = -1;
longint preset_strobe = -1;
int preset_code = -1;
int preset_duty = -1;

always @(posedge clk) begin
  if (!rst_n || !preset_watch) begin
    preset_request = -1;
    preset_strobe = -1;
    preset_code = -1;
    preset_duty = -1;
  end else begin
    if (vadc_start[0] && preset_request < 0) preset_request = u_trace.cycle;
    if (vadc_valid[0] && preset_strobe < 0) begin
      preset_strobe = u_trace.cycle;
      preset_code = int'(vadc_data[0]);
    end
    if (duty_valid[0] && preset_duty < 0) preset_duty = int'(duty[0]);
  end
end

// d0 = min(max((v * VIN_GAIN) >> 12, DMIN), DMAX), with VIN_GAIN outside 6711 to 29826 taken as 0
function automatic int preset_d0(input int code, input int gain, input int limit);
  int value;
  if (gain < 6711 || gain > 29826) gain = 0;
  value = int'((longint'(code) * longint'(gain)) >>> 12);
  if (value < (limit & 32'hFFFF)) value = limit & 32'hFFFF;
  if (value > ((limit >> 16) & 32'hFFFF)) value = (limit >> 16) & 32'hFFFF;
  return value;
endfunction

task automatic arm_preset_watch();
  preset_watch = 1'b0;
  @(posedge clk);
  preset_watch = 1'b1;
endtask

task automatic wait_first_sample(input string label);
  for (int k = 0; k < 4000 && preset_strobe < 0; k++) @(posedge clk);
  check(preset_strobe >= 0, $sformatf("%s: no voltage sample after EN", label));
endtask

// With no droop and no boost e[0] = 0, so the first duty of a soft start is d0
task automatic expect_first_duty(input string label);
  int expected;
  for (int k = 0; k < 200 && preset_duty < 0; k++) @(posedge clk);
  expected = preset_d0(preset_code, active[0][RREG_FEEDFORWARD/4] & 32'hFFFF, active[0][RREG_DUTY_LIMIT/4]);
  check(preset_duty == expected, $sformatf("%s: first duty %0d for sample %0d, expected d0 %0d", label, preset_duty,
                                           preset_code, expected));
endtask

task automatic expect_no_record(input string label);
  logic [31:0] records[$];
  check(!irq, $sformatf("%s: rail fault", label));
  read_log(records);
  check(records.size() == 0, $sformatf("%s: %0d fault records, OV %0d", label, records.size(),
                                       count_records(records, FAULT_OV)));
endtask

// Pre-charged start of rail 0 with all phases on it and the load on from EN. With held set, the
// output stays above the first sample less 30 mV and below 1700 codes through the soft start and
// 40,000 cycles of run.
task automatic preset_start(input real fraction, input real amps, input int gain, input int dmin = -1,
                            input logic held = 1'b1);
  string label;
  int limit;
  int taken;
  label = $sformatf("pre-charge %0.0f%%, %0.0f A, VIN_GAIN %0d", fraction * 100.0, amps, gain);
  if (dmin >= 0) label = $sformatf("%s, DMIN %0d", label, dmin);
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  if (dmin >= 0) wr(rail_reg(0, RREG_DUTY_LIMIT), (coef_dmax << 16) | dmin);
  wr(rail_reg(0, RREG_FEEDFORWARD), gain);
  commit(0);
  u_plant.precharge(0, fraction * 0.8);
  u_plant.set_load(0, amps, 0.0);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  arm_preset_watch();
  enable_rail(0);

  wait_first_sample(label);
  window(0, held ? preset_code - PRESET_SAG : -1000, held ? PRESET_CEILING : 4095);
  expect_first_duty(label);
  limit = expected_soft_start(preset_code, 1600, PREBIAS_SLEW) + 20000;
  wait_state(0, RAIL_RUN, limit);
  cycles(PRESET_RUN_CYCLES);
  window_off(0);
  $display("%s: first sample %0d, output between %0.4f and %0.4f V", label, preset_code, vout_min[0], vout_max[0]);
  expect_no_record(label);
  settle_to_target(0, 60000, label, taken);
  expect_state(0, RAIL_RUN, PROT_NORMAL, label);
  preset_watch = 1'b0;
endtask

task automatic test_preset_start_30_0a();
  preset_start(0.3, 0.0, vin_gain_for(VIN));
endtask

task automatic test_preset_start_30_20a();
  preset_start(0.3, 20.0, vin_gain_for(VIN));
endtask

task automatic test_preset_start_90_0a();
  preset_start(0.9, 0.0, vin_gain_for(VIN));
endtask

task automatic test_preset_start_90_20a();
  preset_start(0.9, 20.0, vin_gain_for(VIN));
endtask

// VIN_GAIN off by the 10% the specification allows either way
task automatic test_preset_vin_10v8_0a();
  preset_start(0.9, 0.0, vin_gain_for(0.9 * VIN));
endtask

task automatic test_preset_vin_10v8_20a();
  preset_start(0.9, 20.0, vin_gain_for(0.9 * VIN));
endtask

task automatic test_preset_vin_13v2_0a();
  preset_start(0.9, 0.0, vin_gain_for(1.1 * VIN));
endtask

task automatic test_preset_vin_13v2_20a();
  preset_start(0.9, 20.0, vin_gain_for(1.1 * VIN));
endtask

// DMIN of 1000 with the preset off starts the history at DMIN, so a no-load start from 90% stays
// clear of OV
task automatic test_preset_dmin_no_gain();
  preset_start(0.9, 0.0, 0, 1000, 1'b0);
endtask

// VIN_GAIN written in volts is outside the legal range and must act exactly as 0. The two runs
// differ only in the value written, and their rail-0 traces are compared line by line.
task automatic test_preset_gain_volts();
  preset_start(0.9, 0.0, 12, -1, 1'b0);
endtask

task automatic test_preset_gain_zero();
  preset_start(0.9, 0.0, 0, -1, 1'b0);
endtask

// Pre-charge of 1700 codes, between the target and OV, with no load. The ramp runs down and the
// rail stays inside its OV and UV codes.
task automatic test_preset_above_target();
  string label;
  int limit;
  int taken;
  label = "pre-charge 1700 codes with the preset";
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  set_vin_gain(0, VIN);
  u_plant.precharge(0, 1700.0 * VOLT_PER_CODE);
  u_plant.set_load(0, 0.0, 0.0);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  arm_preset_watch();
  enable_rail(0);

  wait_first_sample(label);
  window(0, 1300, 1800);
  expect_first_duty(label);
  limit = expected_soft_start(preset_code, 1600, PREBIAS_SLEW) + 20000;
  wait_state(0, RAIL_RUN, limit);
  cycles(PRESET_RUN_CYCLES);
  window_off(0);
  $display("%s: first sample %0d, output between %0.4f and %0.4f V", label, preset_code, vout_min[0], vout_max[0]);
  expect_no_record(label);
  settle_to_target(0, 60000, label, taken);
  preset_watch = 1'b0;
endtask

// Start from 0 V with the preset on. The first sample gives d0 = DMIN.
task automatic test_preset_start_zero();
  string label;
  int taken;
  label = "start from 0 V with the preset";
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  set_vin_gain(0, VIN);
  u_plant.set_load(0, 0.0, 0.0);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  arm_preset_watch();
  enable_rail(0);

  wait_first_sample(label);
  window(0, -1000, PRESET_CEILING);
  expect_first_duty(label);
  wait_state(0, RAIL_RUN, expected_soft_start(preset_code, 1600, PREBIAS_SLEW) + 20000);
  cycles(PRESET_RUN_CYCLES);
  window_off(0);
  $display("%s: output up to %0.4f V", label, vout_max[0]);
  expect_no_record(label);
  settle_to_target(0, 60000, label, taken);
  preset_watch = 1'b0;
endtask

// VIN_GAIN for 6 V on the 12 V plant doubles the preset, and a 90% pre-charge with no load must
// end in one OV record and a hiccup, with every phase still in service
task automatic test_preset_gain_6v_ov();
  logic [31:0] records[$];
  logic [31:0] data;
  int state;
  int prot;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0);
  set_vin_gain(0, 6.0);
  u_plant.precharge(0, 0.72);
  u_plant.set_load(0, 0.0, 0.0);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  enable_rail(0);

  for (int k = 0; k < 60000 && !irq; k++) @(posedge clk);
  check(irq, "VIN_GAIN for 6 V: no rail fault");
  $display("VIN_GAIN for 6 V: fault with the output at %0.4f V", u_plant.vout[0]);
  wait_prot(0, PROT_HICCUP, 20000);
  read_rail_state(0, state, prot);
  check(state == RAIL_FAULT && prot == PROT_HICCUP, $sformatf("VIN_GAIN for 6 V: rail state %0d prot %0d", state, prot));
  read_log(records);
  check(records.size() == 1 && count_records(records, FAULT_OV) == 1,
        $sformatf("VIN_GAIN for 6 V: %0d records, expected one OV", records.size()));
  rd(REG_PHASE_ISO, data);
  check(data == 0, $sformatf("VIN_GAIN for 6 V: isolated phases 0x%03h", data));
endtask

// FEEDFORWARD commit at the first boundary, with the first sample handed over around it. The
// ADC is answered by hand so that the hand-over cycle h can be placed. A boundary in cycle h - 1
// or earlier gives the new VIN_GAIN to this soft start, one in cycle h or later to the next.
task automatic test_preset_commit_at_first_sample();
  int period;
  int gain;
  int expected;
  int offset;
  int seen_before;
  int seen_after;
  longint boundary;
  longint handover;
  period = 600;
  gain = vin_gain_for(VIN);
  seen_before = 0;
  seen_after = 0;
  apply_reset();
  setup_phases();
  setup_map('1, '0);
  setup_rail(0, period);
  wr(rail_reg(0, RREG_VADC_TIMEOUT), 0);
  u_plant.set_load(0, 0.0, 0.0);

  for (int shift = -3; shift <= 5; shift++) begin
    string label;
    label = $sformatf("inject shift %0d", shift);
    wr(rail_reg(0, RREG_FEEDFORWARD), 0);
    commit(0);
    u_plant.discharge();
    u_plant.precharge(0, 0.72);
    vadc_external[0] <= 1'b1;
    arm_preset_watch();
    enable_rail(0);

    // Commit request in the first period
    while (preset_request < 0) @(posedge clk);
    wr(rail_reg(0, RREG_FEEDFORWARD), gain);
    wr(rail_reg(0, RREG_CTRL), (1 << CTRL_EN_BIT) | (1 << CTRL_COMMIT_BIT));

    // The boundary is P cycles after the first cycle of soft start, the request one cycle after it
    boundary = preset_request - 1 + period;
    while (u_trace.cycle < boundary - 7 + shift) @(posedge clk);
    inject_sample(0, 1440);
    vadc_external[0] <= 1'b0;
    wait_first_sample(label);
    handover = preset_strobe + 4;
    offset = int'(handover - boundary);

    for (int k = 0; k < 200 && preset_duty < 0; k++) @(posedge clk);
    expected = preset_d0(preset_code, offset >= 1 ? gain : 0, active[0][RREG_DUTY_LIMIT/4]);
    check(preset_duty == expected, $sformatf("%s: h - boundary %0d, first duty %0d, expected %0d", label, offset,
                                             preset_duty, expected));
    $display("%s: h - boundary %0d, first duty %0d", label, offset, preset_duty);
    if (offset >= 1) seen_after++;
    else seen_before++;
    wait_status(0, STATUS_COMMIT_PENDING_BIT, 1, 0, 2000, "commit done");
    cycles(3000);

    // The next soft start takes the committed value
    disable_rail(0);
    cycles(20);
    arm_preset_watch();
    enable_rail(0);
    wait_first_sample(label);
    expect_first_duty({label, ", next soft start"});
    cycles(3000);
    disable_rail(0);
    cycles(20);
  end
  check(seen_before > 0 && seen_after > 0,
        $sformatf("hand-over placed %0d times at or before the boundary and %0d times after it", seen_before, seen_after));
  preset_watch = 1'b0;
endtask

// hiccup_restart_recovers at 120 A, with the preset on
task automatic test_hiccup_restart_recovers_120a();
  logic [31:0] records[$];
  int state;
  int prot;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  wr(rail_reg(0, RREG_HICCUP), 4);
  set_vin_gain(0, VIN);
  u_plant.set_load(0, 120.0, 0.0);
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
  $display("run entered with the output at %0.4f V", u_plant.vout[0]);
  window(0, 1500, 1700);
  cycles(40000);
  window_off(0);
  read_rail_state(0, state, prot);
  check(restarts_seen == 1 && state == RAIL_RUN, $sformatf("%0d restarts, rail state %0d", restarts_seen, state));
  read_log(records);
  check(records.size() == 1 && count_records(records, FAULT_OV) == 1, $sformatf("%0d records, expected the OV alone",
                                                                               records.size()));
endtask

// Soft start from 0 V into a load on two driving phases, with the rail and ADC timing of
// load_release_two_phases. The output must not run ahead of the slewed target, and the rail must
// enter run with no fault.

// We allow the output 30 mV (60 codes) above the slewed target, the movement the preset tests
// allow a pre-charged start. The ripple of two phases and the ADC step take under 2 mV of it, and
// the rest covers the overshoot of the loop as it catches up with the ramp (1/32 code per cycle)
// once the load draws. Below the target nothing is checked, because the inductor current has to
// build past the load first and UV is masked in soft start.
localparam int RAMP_BAND = 60;
localparam int RAMP_RUN_CYCLES = 20000;

// Output of rail 0 against the slewed target while watched. The watch ends at a rail fault,
// where the target drops to 0.
logic ramp_watch = 1'b0;
int ramp_slew;
int ramp_goal;
real ramp_above;
real ramp_below;
longint ramp_above_cycle;
longint ramp_below_cycle;
longint ramp_first_miss;

// T as 12.16 in a cycle of the ramp. It is the first sample's code in the hand-over cycle, 4 cycles
// after the strobe, and moves SLEW per cycle from there until it equals VTARGET.
function automatic longint ramp_target(input longint cycle);
  longint start;
  longint goal;
  longint moved;
  start = longint'(preset_code) << 16;
  goal = longint'(ramp_goal) << 16;
  moved = (cycle - (preset_strobe + 4)) * longint'(ramp_slew);
  if (moved < 0) moved = 0;
  if (start <= goal) return start + moved < goal ? start + moved : goal;
  return start - moved > goal ? start - moved : goal;
endfunction

always @(posedge clk) begin
  if (ramp_watch && irq) ramp_watch = 1'b0;
  if (ramp_watch && preset_strobe >= 0 && u_trace.cycle >= preset_strobe + 4) begin
    real difference;
    difference = u_plant.vout[0] / VOLT_PER_CODE - real'(ramp_target(u_trace.cycle)) / 65536.0;
    if (difference > ramp_above) begin
      ramp_above = difference;
      ramp_above_cycle = u_trace.cycle;
    end
    if (difference < ramp_below) begin
      ramp_below = difference;
      ramp_below_cycle = u_trace.cycle;
    end
    if (difference > RAMP_BAND && ramp_first_miss < 0) ramp_first_miss = u_trace.cycle;
  end
end

task automatic soft_start_into_load(input real amps, input logic resistor);
  string label;
  logic [31:0] data;
  int expected;
  int taken;
  longint asked;
  longint handover;
  if (resistor) label = $sformatf("%0.0f A resistor", amps);
  else label = $sformatf("%0.0f A constant current", amps);
  window_rail_setup();
  wr(rail_reg(0, RREG_PHASE_CTRL), RELEASE_PHASE_CTRL);
  commit(0);
  u_plant.set_load(0, resistor ? 0.0 : amps, 0.0);
  u_plant.set_resistor(0, resistor ? 0.8 / amps : 0.0);
  ramp_slew = active[0][RREG_SLEW/4] & 32'hFFFF;
  ramp_goal = active[0][RREG_VTARGET/4] & 32'hFFF;
  ramp_above = -1.0e9;
  ramp_below = 1.0e9;
  ramp_first_miss = -1;
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  arm_preset_watch();
  ramp_watch = 1'b1;
  enable_rail(0);

  wait_first_sample(label);
  expect_first_duty(label);
  handover = preset_strobe + 4;
  expected = expected_soft_start(preset_code, ramp_goal, ramp_slew);

  // SLEW_VALUE halfway up, against the target of the cycles around the read
  while (u_trace.cycle < handover + expected / 2) @(posedge clk);
  asked = u_trace.cycle;
  rd(rail_reg(0, RREG_SLEW_VALUE), data);
  check(longint'(data) >= ramp_target(asked - 2) >>> 16 && longint'(data) <= ramp_target(u_trace.cycle + 2) >>> 16,
        $sformatf("%s: SLEW_VALUE %0d, expected %0d to %0d", label, data, ramp_target(asked - 2) >>> 16,
                  ramp_target(u_trace.cycle + 2) >>> 16));

  // Run, entered in the cycle after T reaches VTARGET
  wait_state(0, RAIL_RUN, expected + 20000);
  check(!irq, $sformatf("%s: rail fault in the soft start, output %0.4f V", label, u_plant.vout[0]));
  check(u_trace.cycle - handover > expected && u_trace.cycle - handover <= expected + 1000,
        $sformatf("%s: run seen %0d cycles after the first hand-over, expected %0d", label, u_trace.cycle - handover,
                  expected));
  cycles(RAMP_RUN_CYCLES);
  ramp_watch = 1'b0;
  check(ramp_first_miss < 0,
        $sformatf("%s: output more than %0d codes above the slewed target from cycle %0d, at most %0.1f in cycle %0d",
                  label, RAMP_BAND, ramp_first_miss, ramp_above, ramp_above_cycle));
  $display("%s: first sample %0d in cycle %0d, output up to %0.1f codes above the slewed target (cycle %0d)",
           label, preset_code, preset_strobe, ramp_above, ramp_above_cycle);
  $display("%s: output up to %0.1f codes below the slewed target (cycle %0d)", label, -ramp_below, ramp_below_cycle);

  window(0, 1300, 1800);
  settle_to_target(0, 60000, label, taken);
  window_off(0);
  expect_no_fault(label);
  u_plant.set_resistor(0, 0.0);
  preset_watch = 1'b0;
endtask

task automatic test_soft_start_into_load();
  soft_start_into_load(40.0, 1'b0);
  soft_start_into_load(50.0, 1'b0);
  soft_start_into_load(60.0, 1'b0);
  soft_start_into_load(40.0, 1'b1);
  soft_start_into_load(60.0, 1'b1);
endtask

`NVR_TEST(preset_start_30_0a)
`NVR_TEST(preset_start_30_20a)
`NVR_TEST(preset_start_90_0a)
`NVR_TEST(preset_start_90_20a)
`NVR_TEST(preset_vin_10v8_0a)
`NVR_TEST(preset_vin_10v8_20a)
`NVR_TEST(preset_vin_13v2_0a)
`NVR_TEST(preset_vin_13v2_20a)
`NVR_TEST(preset_dmin_no_gain)
`NVR_TEST(preset_gain_volts)
`NVR_TEST(preset_gain_zero)
`NVR_TEST(preset_above_target)
`NVR_TEST(preset_start_zero)
`NVR_TEST(preset_gain_6v_ov)
`NVR_TEST(preset_commit_at_first_sample)
`NVR_TEST(hiccup_restart_recovers_120a)
`NVR_TEST(soft_start_into_load)
