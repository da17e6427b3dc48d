// Behavioral buck plant: power stages, inductors, output capacitors and loads
module nvr_tb_plant
  import nvr_tb_pkg::*;
#(
  parameter int NUM_RAILS = 2,
  parameter int NUM_PHASES = 12
) (
  input  logic                  i_clk,
  input  logic [NUM_PHASES-1:0] i_pwm_high,
  input  logic [NUM_PHASES-1:0] i_pwm_low,
  input  logic [NUM_PHASES-1:0] i_stage_en,
  input  logic [NUM_PHASES-1:0] i_phase_rail,
  output logic [NUM_PHASES-1:0] o_stage_fault
);

  // Plant state, read by the ADC models and the tests
  real current[NUM_PHASES];
  real vout[NUM_RAILS];
  real vcap[NUM_RAILS];
  real load[NUM_RAILS];
  real inductance[NUM_PHASES];
  real resistance[NUM_PHASES];
  real ron[NUM_PHASES];
  real diode_drop;

  // Load programming
  real load_target[NUM_RAILS];
  real load_slope[NUM_RAILS];
  real load_ohms[NUM_RAILS];

  // Stage faults and failures set by the tests
  logic [NUM_PHASES-1:0] fault_flag;
  logic [NUM_PHASES-1:0] dead;
  logic [NUM_PHASES-1:0] short_high;
  int shoot_through_errors;

  assign o_stage_fault = fault_flag;

  initial begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      current[p] = 0.0;
      inductance[p] = INDUCTANCE * (1.0 + MISMATCH * L_PATTERN[p]);
      resistance[p] = DCR * (1.0 + MISMATCH * DCR_PATTERN[p]);
      ron[p] = STAGE_RESISTANCE * (1.0 + MISMATCH * RON_PATTERN[p]);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      vout[r] = 0.0;
      vcap[r] = 0.0;
      load[r] = 0.0;
      load_target[r] = 0.0;
      load_slope[r] = 0.0;
      load_ohms[r] = 0.0;
    end
    fault_flag = '0;
    dead = '0;
    short_high = '0;
    diode_drop = DIODE_DROP;
    shoot_through_errors = 0;
  end

  // Load step when slope is 0, otherwise a ramp in A per cycle
  task automatic set_load(input int rail, input real amps, input real slope);
    load_target[rail] = amps;
    load_slope[rail] = slope;
    if (slope == 0.0) load[rail] = amps;
  endtask

  // Resistor across the output beside the electronic load, 0 for none
  task automatic set_resistor(input int rail, input real ohms);
    load_ohms[rail] = ohms;
  endtask

  // Output capacitor charged to a voltage, inductors idle
  task automatic precharge(input int rail, input real volts);
    vcap[rail] = volts;
    vout[rail] = volts;
  endtask

  task automatic discharge();
    for (int p = 0; p < NUM_PHASES; p++) current[p] = 0.0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      vout[r] = 0.0;
      vcap[r] = 0.0;
    end
  endtask

  function automatic real switch_node(input int p, input real amps, input real out);
    logic high;
    logic low;
    high = i_stage_en[p] && i_pwm_high[p] && !dead[p] && !fault_flag[p];
    low = i_stage_en[p] && i_pwm_low[p] && !dead[p] && !fault_flag[p];
    if (short_high[p]) return VIN - amps * ron[p];
    if (high) return VIN - amps * ron[p];
    if (low) return -amps * ron[p];
    if (amps > 0.0) return -diode_drop;
    if (amps < 0.0) return VIN + diode_drop;
    return out;
  endfunction

  // One Euler step per clock, inductors first. The plant steps on the falling edge so
  // that the ADC models sample a settled value on the rising edge.
  always @(negedge i_clk) begin
    real total[NUM_RAILS];
    for (int r = 0; r < NUM_RAILS; r++) total[r] = 0.0;

    for (int p = 0; p < NUM_PHASES; p++) begin
      int r;
      real next;
      real node;
      logic driven;
      r = (NUM_RAILS > 1) ? int'(i_phase_rail[p]) : 0;
      node = switch_node(p, current[p], vout[r]);
      driven = short_high[p] || (i_stage_en[p] && (i_pwm_high[p] || i_pwm_low[p]) && !dead[p] && !fault_flag[p]);
      next = current[p] + (node - current[p] * resistance[p] - vout[r]) / inductance[p] * TIME_STEP;

      // Diode conduction stops at zero current
      if (!driven && ((current[p] > 0.0 && next < 0.0) || (current[p] < 0.0 && next > 0.0))) next = 0.0;
      if (!driven && current[p] == 0.0) next = 0.0;
      current[p] = next;
      total[r] += next;

      if (short_high[p] && i_stage_en[p] && i_pwm_low[p]) begin
        shoot_through_errors++;
        $display("ERROR plant: low side of phase %0d driven across its shorted high side", p);
      end
    end

    for (int r = 0; r < NUM_RAILS; r++) begin
      real drawn;
      if (load[r] < load_target[r]) load[r] = (load[r] + load_slope[r] > load_target[r]) ? load_target[r] : load[r] + load_slope[r];
      else if (load[r] > load_target[r]) load[r] = (load[r] - load_slope[r] < load_target[r]) ? load_target[r] : load[r] - load_slope[r];

      // The electronic load stops drawing below 50 mV
      drawn = (vout[r] > 0.05) ? load[r] : load[r] * (vout[r] > 0.0 ? vout[r] / 0.05 : 0.0);
      if (load_ohms[r] > 0.0) drawn += vout[r] / load_ohms[r];
      vcap[r] += (total[r] - drawn) / CAPACITANCE * TIME_STEP;
      vout[r] = vcap[r] + ESR * (total[r] - drawn);
    end
  end

endmodule
