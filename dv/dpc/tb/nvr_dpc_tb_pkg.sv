// DPC testbench constants, model values and register helpers
package nvr_dpc_tb_pkg;

  import nvr_dpc_pkg::*;

  // Clock
  localparam real CLOCK_HZ = 600.0e6;
  localparam real TIME_STEP = 1.0 / CLOCK_HZ;

  // Power delivery, one supply shared by every domain
  localparam real SUPPLY_VOLTS = 0.80;
  localparam real PACKAGE_RESISTANCE = 1.0e-3;
  localparam real PACKAGE_INDUCTANCE = 200.0e-12;
  localparam real DIE_CAPACITANCE = 1.0e-6;
  localparam real DIE_CAP_ESR = 1.5e-3;
  localparam real LOCAL_RESISTANCE[4] = '{2.0e-3, 2.4e-3, 1.8e-3, 2.2e-3};

  // The LC resonance is near 11 MHz, 54 cycles. Eight steps a cycle keep the integration close
  // to the continuous circuit.
  localparam int PDN_SUBSTEPS = 8;

  // Workload current, amps
  localparam real IDLE_CURRENT = 1.0;
  localparam real EDGE_CURRENT = 8.0;

  // Sensors, margin code 0 at 0.5 V and 2 mV per code, so 0.8 V reads 150
  localparam real SENSOR_ZERO_VOLTS = 0.5;
  localparam real SENSOR_VOLTS_PER_CODE = 2.0e-3;

  // Telemetry
  localparam real TELEM_VOLTS_PER_CODE = 0.5e-3;
  localparam real TELEM_AMPS_PER_CODE = 0.1;

  // Register addresses
  function automatic logic [11:0] domain_reg(input int domain, input logic [5:0] offset);
    return DOMAIN_BASE + 12'(domain * DOMAIN_STRIDE) + 12'(offset);
  endfunction

  function automatic logic [11:0] sensor_cfg_reg(input int sensor);
    return SENSOR_CFG_BASE + 12'(4 * sensor);
  endfunction

  function automatic logic [11:0] lowest_reg(input int sensor);
    return LOWEST_BASE + 12'(4 * sensor);
  endfunction

  function automatic logic [11:0] weight_reg(input int domain, input int event_index);
    return WEIGHT_BASE + 12'(4 * (domain * MAX_EVENTS + event_index));
  endfunction

  function automatic logic [11:0] icc_max_reg(input int rail);
    return REG_ICC_MAX + 12'(4 * rail);
  endfunction

  // Xorshift32, one state per stream so that streams never shift one another
  function automatic int unsigned next_random(inout int unsigned state);
    if (state == 0) state = 32'h9E37_79B9;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned stream_seed(input int seed, input int stream);
    int unsigned state;
    state = 32'(seed) * 32'h9E37_79B9 + 32'(stream) * 32'h85EB_CA6B + 32'h2545_F491;
    void'(next_random(state));
    void'(next_random(state));
    return state;
  endfunction

  // Uniform fraction in [0, 1)
  function automatic real random_fraction(inout int unsigned state);
    return real'(next_random(state) >> 8) / 16777216.0;
  endfunction

  function automatic int clamp_int(input int value, input int low, input int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int volts_to_sensor_code(input real volts);
    return int'((volts - SENSOR_ZERO_VOLTS) / SENSOR_VOLTS_PER_CODE);
  endfunction

endpackage
