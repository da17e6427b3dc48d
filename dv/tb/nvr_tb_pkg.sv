// Top-level testbench constants, plant values and register helpers
package nvr_tb_pkg;

  import nvr_pkg::*;

  // Clock
  localparam real CLOCK_HZ = 600.0e6;
  localparam real TIME_STEP = 1.0 / CLOCK_HZ;

  // Plant values used by every test
  localparam real VIN = 12.0;
  localparam real INDUCTANCE = 150.0e-9;
  localparam real DCR = 0.3e-3;
  localparam real STAGE_RESISTANCE = 1.0e-3;
  localparam real DIODE_DROP = 0.7;
  localparam real CAPACITANCE = 3.0e-3;
  localparam real ESR = 0.2e-3;
  localparam real MISMATCH = 0.10;
  localparam real PHASE_RATING = 40.0;

  // Voltage ADC, 0.5 mV per code
  localparam real VOLT_PER_CODE = 0.5e-3;

  // Current ADC, 0.125 A per code, zero at code 160, gain trim 2.0 gives 1/16 A units
  localparam real AMP_PER_CODE = 0.125;
  localparam int IADC_ZERO = 160;
  localparam int IADC_GAIN_TRIM = 32'h2000;
  localparam real AMP_PER_UNIT = 1.0 / 16.0;

  // Per-phase mismatch patterns, fractions of MISMATCH
  localparam real DCR_PATTERN[12] = '{1.0, -1.0, 0.5, -0.5, 0.8, -0.8, 0.2, -0.2, 1.0, -0.6, 0.0, 0.6};
  localparam real RON_PATTERN[12] = '{-1.0, 1.0, -0.3, 0.7, 0.4, -0.9, 1.0, -0.2, -0.6, 0.9, 0.3, -1.0};
  localparam real L_PATTERN[12] = '{0.3, -0.5, 1.0, -1.0, 0.0, 0.6, -0.4, 0.8, -0.7, 0.2, -0.2, 0.5};

  // Register addresses
  function automatic logic [11:0] rail_reg(input int rail, input logic [7:0] offset);
    return RAIL_BASE + 12'(rail) * RAIL_STRIDE + 12'(offset);
  endfunction

  function automatic logic [11:0] coef_reg(input int rail, input int bank, input int index);
    return COEF_BASE + 12'(rail) * COEF_RAIL_STRIDE + 12'(bank) * COEF_BANK_STRIDE + 12'(index * 4);
  endfunction

  function automatic logic [11:0] phase_reg(input int phase, input logic [4:0] offset);
    return PHASE_BASE + 12'(phase) * PHASE_STRIDE + 12'(offset);
  endfunction

  // Volts to voltage code
  function automatic int volt_code(input real volts);
    return int'(volts / VOLT_PER_CODE);
  endfunction

endpackage
