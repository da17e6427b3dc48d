// Power delivery: regulator, package R and L, die capacitance and a local resistance per domain
module nvr_dpc_tb_power
  import nvr_dpc_tb_pkg::*;
#(
  parameter int NUM_DOMAINS = 4
) (
  input logic i_clk,
  input real  i_current[NUM_DOMAINS]
);

  // State, read by the sensors, the telemetry source and the tests
  real supply_volts;
  real package_current;
  real cap_volts;
  real die_volts;
  real local_volts[NUM_DOMAINS];
  real total_current;

  // Ringing injected at the regulator output
  real ring_amplitude;
  int ring_period;
  longint ring_cycle;

  initial begin
    supply_volts = SUPPLY_VOLTS;
    ring_amplitude = 0.0;
    ring_period = 0;
    ring_cycle = 0;
    settle(real'(NUM_DOMAINS) * IDLE_CURRENT);
  end

  // DC operating point for a given load
  function automatic void settle(input real amps);
    package_current = amps;
    cap_volts = supply_volts - PACKAGE_RESISTANCE * amps;
    die_volts = cap_volts;
    total_current = amps;
    for (int d = 0; d < NUM_DOMAINS; d++) local_volts[d] = die_volts;
  endfunction

  function automatic void set_supply(input real volts);
    supply_volts = volts;
  endfunction

  function automatic void set_ringing(input real amplitude, input int period);
    ring_amplitude = amplitude;
    ring_period = period;
    ring_cycle = 0;
  endfunction

  // Semi-implicit Euler keeps the lightly damped LC stable: the inductor current is updated
  // first and the capacitor uses the new value.
  always @(negedge i_clk) begin
    real source;
    real step;
    total_current = 0.0;
    for (int d = 0; d < NUM_DOMAINS; d++) total_current += i_current[d];

    source = supply_volts;
    if (ring_period > 0) begin
      source += ring_amplitude * $sin(2.0 * 3.14159265358979 * real'(ring_cycle) / real'(ring_period));
      ring_cycle++;
    end

    step = TIME_STEP / real'(PDN_SUBSTEPS);
    for (int k = 0; k < PDN_SUBSTEPS; k++) begin
      die_volts = cap_volts + DIE_CAP_ESR * (package_current - total_current);
      package_current += (source - PACKAGE_RESISTANCE * package_current - die_volts) / PACKAGE_INDUCTANCE * step;
      cap_volts += (package_current - total_current) / DIE_CAPACITANCE * step;
    end
    die_volts = cap_volts + DIE_CAP_ESR * (package_current - total_current);
    for (int d = 0; d < NUM_DOMAINS; d++) local_volts[d] = die_volts - LOCAL_RESISTANCE[d] * i_current[d];
  end

endmodule
