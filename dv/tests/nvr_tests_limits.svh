// Ramps down from a pre-charge and a lifted DMAX, held inside the OV and UV window

localparam int LIMIT_OV = 1800;
localparam int LIMIT_OV_RELEASE = 1700;
localparam int LIMIT_UV_COUNT = 2;
localparam int LIMIT_SEED = 1;
localparam real LIMIT_PRECHARGE = 0.85;

// Stages with a 0.5 V body diode. The first ramp of preset_off_ramp_down_load is repeated with the
// testbench's own 0.7 V.
localparam real LIMIT_DIODE = 0.5;

// A ramp down never has to put charge into the output capacitor, so the capacitor voltage stays
// at or below the pre-charge. What the plant output can show above it is the ESR drop of phase
// current in excess of the load. We allow 20 codes (10 mV), which is 50 A of excess across the
// 0.2 mOhm ESR, more than the peak-to-peak ripple of twelve phases added in phase at 2 MHz (about
// 31 A).
localparam int LIMIT_RISE = 20;

// Settling bound, counted from run entry or from the lift of DMAX. The slowest closed-loop mode
// of the coefficient sets sits near their double zero, 12 kHz at the lowest (S = 4 at 1 MHz),
// which is a time constant of 13.3 us or 8,000 cycles. The largest error to work off is the
// 350 mV between a held 0.45 V and 0.8 V, and it falls inside the 1% band (5 to 8 mV) after
// ln(350 / 8) = 3.8 time constants, about 30,000 cycles. We allow twice that. The 1% band itself
// is wide against what a settled loop leaves: the integrator leaves no DC error, a dither step is
// at most 12 V / 4800 = 2.5 mV (at 2 MHz), a code is 0.5 mV, and the ESR ripple is below 1 mV.
localparam int LIMIT_SETTLE = 60000;
localparam int LIMIT_RUN_HOLD = 20000;

// DMAX lift after the soft start
localparam int LIFT_HELD = 32'h0A28_0000;
localparam int LIFT_FREE = 32'h4000_0000;
localparam int LIFT_UV = 600;
localparam int LIFT_PHASE_CTRL = 32'h0004_04C1;
localparam int LIFT_AT = 141000;

// DMAX cut in run
localparam int CUT_HOLD = 100000;
localparam int CUT_MEAN = 40000;

// Watch of rail 0 from EN, stopped by the rail-fault interrupt
logic limit_watch = 1'b0;
longint limit_enable_cycle;
longint limit_first_strobe;
int limit_first_code;
int limit_top_code;
real limit_top_volts;
longint limit_top_cycle;
longint limit_fault_cycle;

always @(posedge clk) begin
  if (limit_watch && limit_fault_cycle < 0) begin
    if (irq) begin
      limit_fault_cycle = u_trace.cycle;
    end else begin
      if (vadc_valid[0]) begin
        if (limit_first_strobe < 0) begin
          limit_first_strobe = u_trace.cycle;
          limit_first_code = int'(vadc_data[0]);
        end
        if (int'(vadc_data[0]) > limit_top_code) limit_top_code = int'(vadc_data[0]);
      end
      if (u_plant.vout[0] > limit_top_volts) begin
        limit_top_volts = u_plant.vout[0];
        limit_top_cycle = u_trace.cycle;
      end
    end
  end
end

function automatic void limit_peaks_clear();
  limit_top_code = -1;
  limit_top_volts = -10.0;
  limit_top_cycle = -1;
endfunction

// Rail 0 from reset with every phase on it, so S is the build's phase count. The shadow copies are
// written here and committed together with EN.
task automatic limit_setup(input int period, input int target, input int slew, input int duty_limit, input int uv,
                           input int phase_ctrl, input int gain, input int mode, input real diode);
  apply_reset();
  u_plant.diode_drop = diode;
  setup_phases();
  select_coefficients(0, period);
  write_bank(0, 1);
  wr(rail_reg(0, RREG_BANK), 1);
  wr(rail_reg(0, RREG_PERIOD), period);
  wr(rail_reg(0, RREG_VTARGET), target);
  wr(rail_reg(0, RREG_SLEW), slew);
  wr(rail_reg(0, RREG_DUTY_LIMIT), duty_limit);
  wr(rail_reg(0, RREG_OV), (LIMIT_OV_RELEASE << 16) | LIMIT_OV);
  wr(rail_reg(0, RREG_UV), (LIMIT_UV_COUNT << 16) | uv);
  wr(rail_reg(0, RREG_PHASE_CTRL), phase_ctrl);
  wr(rail_reg(0, RREG_FEEDFORWARD), gain);
  wr(rail_reg(0, RREG_PWM_MODE), mode);
  fast_jitter_state = LIMIT_SEED;
  fast_jitter = 1'b1;
endtask

task automatic limit_enable(input string label);
  limit_first_strobe = -1;
  limit_first_code = -1;
  limit_fault_cycle = -1;
  limit_peaks_clear();
  limit_watch = 1'b1;
  limit_enable_cycle = u_trace.cycle;
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_EN_BIT) | (1 << CTRL_COMMIT_BIT));
  for (int k = 0; k < 4000 && limit_first_strobe < 0; k++) @(posedge clk);
  check(limit_first_strobe >= 0, $sformatf("%s: no voltage sample after EN", label));
endtask

// Run is entered in the cycle after T, loaded from the first sample in its hand-over cycle, has
// slewed onto the target. Polling STATUS sees it up to about 60 cycles late.
task automatic limit_expect_run(input string label, input int target, input int slew);
  int expected;
  longint handover;
  handover = limit_first_strobe + 4;
  expected = slew == 0 ? 1 : expected_soft_start(limit_first_code, target, slew);
  wait_state(0, RAIL_RUN, expected + 20000);
  check(u_trace.cycle - handover > expected && u_trace.cycle - handover <= expected + 1000,
        $sformatf("%s: run seen %0d cycles after the first hand-over, expected %0d", label, u_trace.cycle - handover,
                  expected));
endtask

task automatic limit_hold(input int length);
  for (int k = 0; k < length && !irq; k++) @(posedge clk);
endtask

// A fault is reported once, so the settling check is skipped after one
task automatic limit_settle(input string label);
  int taken;
  if (irq) check(0, $sformatf("%s: rail fault %0d cycles after EN, settling not reached", label,
                              limit_fault_cycle - limit_enable_cycle));
  else settle_to_target(0, LIMIT_SETTLE, label, taken);
endtask

task automatic limit_finish(input string label, input int ceiling);
  logic [31:0] records[$];
  logic [31:0] fault;
  limit_watch = 1'b0;
  window_off(0);
  rd(rail_reg(0, RREG_FAULT_STATUS), fault);
  $display("%s: first sample %0d, output up to %0.4f V at +%0d, highest sample %0d, rail fault at +%0d, code %0d",
           label, limit_first_code, limit_top_volts, limit_top_cycle - limit_enable_cycle, limit_top_code,
           limit_fault_cycle < 0 ? -1 : limit_fault_cycle - limit_enable_cycle, fault[3:0]);
  check(!irq && fault[3:0] == FAULT_NONE,
        $sformatf("%s: rail fault code %0d, interrupt %b, highest sample %0d", label, fault[3:0], irq, limit_top_code));
  if (ceiling >= 0)
    check(limit_top_volts <= real'(ceiling) * VOLT_PER_CODE,
          $sformatf("%s: output up to %0.4f V, above the %0.4f V allowed", label, limit_top_volts,
                    real'(ceiling) * VOLT_PER_CODE));
  read_log(records);
  check(records.size() == 0, $sformatf("%s: %0d fault records", label, records.size()));
  expect_state(0, RAIL_RUN, PROT_NORMAL, label);
  u_plant.diode_drop = DIODE_DROP;
endtask

// Pre-charge of 0.85 V ramped down to the target, in the OV and UV window from EN on. The output
// may rise at most LIMIT_RISE above the pre-charge, and the rail must enter run on time, settle
// and stay there.
task automatic ramp_down(input int period, input int target, input int slew, input int uv, input int gain,
                         input int phase_ctrl, input int mode, input real amps, input real ohms,
                         input real diode = LIMIT_DIODE);
  string label;
  label = $sformatf("P %0d, %0d to %0d codes at SLEW 0x%04h, %0.0f A, %0.0f mOhm, VIN_GAIN %0d, DIODE_EMU %0d",
                    period, volt_code(LIMIT_PRECHARGE), target, slew, amps, ohms * 1000.0, gain, mode);
  label = $sformatf("%s, %0.1f V diode", label, diode);
  limit_setup(period, target, slew, RST_DUTY_LIMIT, uv, phase_ctrl, gain, mode, diode);
  u_plant.precharge(0, LIMIT_PRECHARGE);
  u_plant.set_load(0, amps, 0.0);
  u_plant.set_resistor(0, ohms);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  window(0, uv, LIMIT_OV);
  limit_enable(label);

  limit_expect_run(label, target, slew);
  limit_settle(label);
  limit_hold(LIMIT_RUN_HOLD);
  limit_finish(label, volt_code(LIMIT_PRECHARGE) + LIMIT_RISE);
  u_plant.set_resistor(0, 0.0);
endtask

// UV at 81.2% of the target, 812 codes at 0.5 V
function automatic int limit_uv(input int target);
  return target * 812 / 1000;
endfunction

task automatic test_preset_off_ramp_down_load();
  int phase_ctrl;
  phase_ctrl = 32'h0001_0221;
  ramp_down(300, 1000, 32'h2000, limit_uv(1000), 0, phase_ctrl, 0, 0.0, 0.025);
  ramp_down(300, 1000, 32'h2000, limit_uv(1000), 0, phase_ctrl, 0, 0.0, 0.025, DIODE_DROP);
  ramp_down(300, 1000, 32'h2000, limit_uv(1000), 0, phase_ctrl, 0, 40.0, 0.0);
  ramp_down(300, 1400, 32'h0800, limit_uv(1400), 0, phase_ctrl, 0, 40.0, 0.0);
  ramp_down(300, 1400, 32'h0800, limit_uv(1400), 0, phase_ctrl, 0, 60.0, 0.0);
endtask

// SLEW 0 loads the target in one step, so no negative error is taken in the soft start
task automatic test_preset_off_ramp_down_no_load();
  int phase_ctrl;
  phase_ctrl = 32'h0001_0221;
  ramp_down(600, 1600, 0, limit_uv(1600), 0, phase_ctrl, 0, 0.0, 0.0);
  ramp_down(300, 1600, 32'h2000, limit_uv(1600), 0, phase_ctrl, 0, 0.0, 0.0);
endtask

task automatic test_preset_precharge_no_load_2mhz();
  for (int mode = 0; mode <= 1; mode++)
    ramp_down(300, 1600, 32'h0800, 1300, vin_gain_for(VIN), 32'h0004_04CC, mode, 0.0, 0.0);
endtask

// Start from 0 V into 20 A with DMAX at 2600, which holds the output near 0.45 V through the soft
// start and into run, then DMAX goes to 16384
task automatic dmax_lift(input int gain);
  string label;
  longint lift;
  label = $sformatf("DMAX lift, VIN_GAIN %0d", gain);
  limit_setup(600, 1600, 32'h0800, LIFT_HELD, LIFT_UV, LIFT_PHASE_CTRL, gain, 0, LIMIT_DIODE);
  u_plant.set_load(0, 20.0, 0.0);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  window(0, -1000, LIMIT_OV);
  limit_enable(label);

  // UV is masked in the soft start, so the low edge of the window comes with run
  limit_expect_run(label, 1600, 32'h0800);
  window(0, LIFT_UV, LIMIT_OV);
  while (u_trace.cycle < limit_enable_cycle + LIFT_AT && !irq) @(posedge clk);
  $display("%s: output %0.4f V before the lift, highest sample %0d", label, u_plant.vout[0], limit_top_code);

  wr(rail_reg(0, RREG_DUTY_LIMIT), LIFT_FREE);
  lift = u_trace.cycle;
  limit_peaks_clear();
  commit(0);
  limit_settle(label);
  limit_hold(LIMIT_RUN_HOLD);
  $display("%s: DUTY_LIMIT written at +%0d, output up to %0.4f V %0.1f us after it", label, lift - limit_enable_cycle,
           limit_top_volts, real'(limit_top_cycle - lift) / 600.0);
  if (limit_fault_cycle >= 0)
    $display("%s: rail fault %0.1f us after the DUTY_LIMIT write", label, real'(limit_fault_cycle - lift) / 600.0);
  limit_finish(label, -1);
endtask

task automatic test_dmax_lift_after_soft_start();
  dmax_lift(0);
  dmax_lift(vin_gain_for(VIN));
endtask

// The same 0.5 V start into 20 A with DMAX at 16384. Once the rail has settled in run, DMAX drops
// to 2600 for CUT_HOLD cycles and is then lifted again.
task automatic dmax_cut_in_run(input int gain);
  string label;
  longint lift;
  real ceiling;
  real held;
  label = $sformatf("DMAX cut in run, VIN_GAIN %0d", gain);
  limit_setup(600, 1600, 32'h0800, LIFT_FREE, LIFT_UV, LIFT_PHASE_CTRL, gain, 0, LIMIT_DIODE);
  u_plant.set_load(0, 20.0, 0.0);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  window(0, -1000, LIMIT_OV);
  limit_enable(label);

  limit_expect_run(label, 1600, 32'h0800);
  window(0, LIFT_UV, LIMIT_OV);
  limit_settle(label);

  // Cut
  wr(rail_reg(0, RREG_DUTY_LIMIT), LIFT_HELD);
  commit(0);
  limit_hold(CUT_HOLD - CUT_MEAN);
  measure_vout(0, CUT_MEAN, held);

  // With no loss the held output would average 2600 / 65536 of VIN (0.476 V at 12 V). At 20 A the
  // drops across the stages, the DCR and the body diodes in the dead time take it lower. The output
  // rings about its level at the LC resonance of the plant, 15 kHz on four phases and 26 kHz on
  // twelve, so we compare a mean over at least one period of it.
  ceiling = real'(LIFT_HELD >>> 16) / 65536.0 * VIN;
  $display("%s: output %0.4f V on average over the end of the cut, highest sample %0d before it", label, held,
           limit_top_code);
  check(held < ceiling, $sformatf("%s: output %0.4f V on average after the cut, above the %0.4f V that DMAX allows",
                                  label, held, ceiling));

  // Lift
  wr(rail_reg(0, RREG_DUTY_LIMIT), LIFT_FREE);
  lift = u_trace.cycle;
  limit_peaks_clear();
  commit(0);
  limit_settle(label);
  limit_hold(LIMIT_RUN_HOLD);
  $display("%s: DUTY_LIMIT written at +%0d, output up to %0.4f V %0.1f us after it", label, lift - limit_enable_cycle,
           limit_top_volts, real'(limit_top_cycle - lift) / 600.0);
  if (limit_fault_cycle >= 0)
    $display("%s: rail fault %0d cycles (%0.1f us) after the DUTY_LIMIT write", label, limit_fault_cycle - lift,
             real'(limit_fault_cycle - lift) / 600.0);
  limit_finish(label, -1);
endtask

task automatic test_dmax_lift_after_run_limit();
  dmax_cut_in_run(0);
  dmax_cut_in_run(vin_gain_for(VIN));
endtask
