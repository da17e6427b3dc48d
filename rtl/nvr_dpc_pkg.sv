// DPC shared formats, settings and register map
package nvr_dpc_pkg;

  // Build limits
  localparam int MAX_DOMAINS = 4;
  localparam int MAX_SENSORS_PER_DOMAIN = 4;
  localparam int MAX_SENSORS = MAX_DOMAINS * MAX_SENSORS_PER_DOMAIN;
  localparam int MAX_EVENTS = 8;
  localparam int MAX_RAILS = 2;

  // APB4
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Ratios, unsigned Q1.16, 65536 is every edge
  localparam int RATIO_W = 17;
  localparam int RATIO_ONE = 65536;
  localparam int RATIO_FLOOR = 1024;
  localparam int PHASE_W = 16;

  // Droop sensors
  localparam int CODE_W = 8;
  localparam int CODE_MAX = (1 << CODE_W) - 1;
  localparam int OFFSET_W = 8;
  localparam int WARN_COUNT_W = 4;
  localparam int WARN_RUN_MAX = (1 << WARN_COUNT_W) - 1;
  localparam int SENSOR_TIMEOUT_W = 16;
  localparam int HOLD_W = 16;
  localparam int RAMP_INTERVAL_W = 16;

  // Windows and energy
  localparam int WINDOW_W = 16;
  localparam int WINDOW_MIN = 1024;
  localparam int EVENT_COUNT_W = 16;
  localparam int WEIGHT_W = 16;
  localparam int ENERGY_W = 32;
  localparam int WIDE_W = 64;
  localparam int COUNTER_W = 32;
  localparam int PUBLISH_DELAY = 128;

  // Telemetry
  localparam int TELEM_W = 12;
  localparam int POWER_W = 2 * TELEM_W;
  localparam int SCALE_W = 16;
  localparam int SCALE_SHIFT = 20;
  localparam int POWER_SUM_W = 40;
  localparam int RAIL_INDEX_W = 2;
  localparam int TELEM_TIMEOUT_W = 8;

  // Limits, averages with 16 fraction bits
  localparam int TAU_W = 4;
  localparam int AVG_FRAC = 16;
  localparam int AVG_W = ENERGY_W + AVG_FRAC;
  localparam int MARGIN_W = 32;
  localparam int PEAK_HOLD_W = 16;

  // Cap controller, integrator in ratio units with 16 fraction bits
  localparam int GAIN_W = 16;
  localparam int GAIN_SHIFT_W = 5;
  localparam int PRODUCT_W = GAIN_W + MARGIN_W;
  localparam int INTEGRATOR_W = 48;
  localparam int INTEGRATOR_FRAC = 16;

  // Global registers
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_MASK = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_RAMP_STEP = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_RAMP_INTERVAL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_THROTTLE_RATIO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_PEAK_RATIO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_SAFE_RATIO = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_RATIO_MIN = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_PL1 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_PL2 = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_TAU = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_PI_GAIN = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_PI_SHIFT = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_PEAK_ENERGY = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_PEAK_HOLD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_TELEM_SCALE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_TELEM_TIMEOUT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_SENSOR_TIMEOUT = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_ICC_MAX = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_SENSOR_LOST = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_THROTTLE_COUNT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_TELEM_DROPPED = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_ENERGY_EST_LO = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_ENERGY_EST_HI = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_ENERGY_MEAS_LO = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_ENERGY_MEAS_HI = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW_COUNT_LO = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW_COUNT_HI = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_CAP_RATIO = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_AVG1 = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_AVG2 = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_MARGIN1 = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] REG_MARGIN2 = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW_EST = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW_MEAS = 12'h0B8;

  // Per-domain registers at DOMAIN_BASE + DOMAIN_STRIDE * d
  localparam logic [APB_ADDR_W-1:0] DOMAIN_BASE = 12'h100;
  localparam int DOMAIN_STRIDE = 'h40;
  localparam logic [5:0] DREG_SW_RATIO = 6'h00;
  localparam logic [5:0] DREG_LEVELS = 6'h04;
  localparam logic [5:0] DREG_EMERG_RATIO = 6'h08;
  localparam logic [5:0] DREG_WARN_RATIO = 6'h0C;
  localparam logic [5:0] DREG_HOLD = 6'h10;
  localparam logic [5:0] DREG_LEAKAGE = 6'h14;
  localparam logic [5:0] DREG_RATIO = 6'h18;
  localparam logic [5:0] DREG_STATUS = 6'h1C;
  localparam logic [5:0] DREG_EMERG_EVENTS = 6'h20;
  localparam logic [5:0] DREG_WARN_EVENTS = 6'h24;
  localparam logic [5:0] DREG_EDGES_LO = 6'h28;
  localparam logic [5:0] DREG_EDGES_HI = 6'h2C;

  // Per-sensor and per-event registers, one word each
  localparam logic [APB_ADDR_W-1:0] SENSOR_CFG_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] LOWEST_BASE = 12'h280;
  localparam logic [APB_ADDR_W-1:0] WEIGHT_BASE = 12'h300;

  // Identification
  localparam logic [31:0] DPC_ID = 32'h4450_0100;

  // CTRL fields
  localparam int CTRL_EN = 0;
  localparam int CTRL_DROOP_EN = 1;
  localparam int CTRL_CAP_EN = 2;
  localparam int CTRL_PL1_EN = 3;
  localparam int CTRL_PL2_EN = 4;
  localparam int CTRL_PL1_SRC = 5;
  localparam int CTRL_PL2_SRC = 6;
  localparam int CTRL_PEAK_CURRENT_EN = 7;
  localparam int CTRL_PEAK_ENERGY_EN = 8;
  localparam int CTRL_W = 9;

  // STATUS sticky bits, write one to clear
  localparam int ST_EMERGENCY = 0;
  localparam int ST_WARN = 1;
  localparam int ST_SENSOR_LOST = 2;
  localparam int ST_TELEM_STALE = 3;
  localparam int ST_TELEM_DROPPED = 4;
  localparam int ST_SATURATED = 5;
  localparam int ST_THROTTLE = 6;
  localparam int ST_PEAK = 7;
  localparam int ST_WINDOW_DONE = 8;
  localparam int ST_CAP_ACTIVE = 9;
  localparam int STICKY_W = 10;

  // STATUS live bits, read only
  localparam int ST_COMMIT_PENDING = 16;
  localparam int ST_CAP_LIMITING = 17;
  localparam int ST_STALE_NOW = 18;
  localparam int ST_PEAK_NOW = 19;
  localparam int ST_THROTTLE_NOW = 20;
  localparam int ST_ALL_MASKED = 24;

  // Domain status bits
  localparam int DST_EMERGENCY = 0;
  localparam int DST_WARN = 1;
  localparam int DST_SENSOR_LOST = 2;
  localparam int DST_ALL_MASKED = 3;

  // Register fields of packed words
  localparam int LEVELS_EMERG_LSB = 0;
  localparam int LEVELS_WARN_LSB = 8;
  localparam int LEVELS_COUNT_LSB = 16;
  localparam int TAU_K1_LSB = 0;
  localparam int TAU_K2_LSB = 8;
  localparam int PI_KP_LSB = 0;
  localparam int PI_KI_LSB = 16;
  localparam int SENSOR_MASK_BIT = 8;

  // Reset values of the settings
  localparam logic [CTRL_W-1:0] CTRL_RESET = CTRL_W'(1 << CTRL_DROOP_EN);
  localparam logic [WINDOW_W-1:0] WINDOW_RESET = 16'd4096;
  localparam logic [RATIO_W-1:0] RAMP_STEP_RESET = RATIO_W'(1024);
  localparam logic [RAMP_INTERVAL_W-1:0] RAMP_INTERVAL_RESET = 16'd64;
  localparam logic [RATIO_W-1:0] THROTTLE_RATIO_RESET = RATIO_W'(32768);
  localparam logic [RATIO_W-1:0] PEAK_RATIO_RESET = RATIO_W'(32768);
  localparam logic [RATIO_W-1:0] SAFE_RATIO_RESET = RATIO_W'(16384);
  localparam logic [RATIO_W-1:0] RATIO_MIN_RESET = RATIO_W'(RATIO_FLOOR);
  localparam logic [TAU_W-1:0] K1_RESET = 4'd8;
  localparam logic [TAU_W-1:0] K2_RESET = 4'd2;
  localparam logic [GAIN_SHIFT_W-1:0] PI_SHIFT_RESET = 5'd16;
  localparam logic [PEAK_HOLD_W-1:0] PEAK_HOLD_RESET = 16'd4;
  localparam logic [SCALE_W-1:0] TELEM_SCALE_RESET = 16'd256;
  localparam logic [TELEM_TIMEOUT_W-1:0] TELEM_TIMEOUT_RESET = 8'd4;
  localparam logic [SENSOR_TIMEOUT_W-1:0] SENSOR_TIMEOUT_RESET = 16'd64;
  localparam logic [RATIO_W-1:0] EMERG_RATIO_RESET = RATIO_W'(16384);
  localparam logic [RATIO_W-1:0] WARN_RATIO_RESET = RATIO_W'(49152);
  localparam logic [WARN_COUNT_W-1:0] WARN_COUNT_RESET = 4'd4;
  localparam logic [HOLD_W-1:0] HOLD_RESET = 16'd256;
  localparam logic [TELEM_W-1:0] ICC_MAX_RESET = 12'hFFF;

  // Active settings shared by every domain
  typedef struct packed {
    logic                        en;
    logic                        droop_en;
    logic                        cap_en;
    logic                        pl1_en;
    logic                        pl2_en;
    logic                        pl1_measured;
    logic                        pl2_measured;
    logic                        peak_current_en;
    logic                        peak_energy_en;
    logic [WINDOW_W-1:0]         window;
    logic [RATIO_W-1:0]          ramp_step;
    logic [RAMP_INTERVAL_W-1:0]  ramp_interval;
    logic [RATIO_W-1:0]          throttle_ratio;
    logic [RATIO_W-1:0]          peak_ratio;
    logic [RATIO_W-1:0]          safe_ratio;
    logic [RATIO_W-1:0]          ratio_min;
    logic [ENERGY_W-1:0]         pl1;
    logic [ENERGY_W-1:0]         pl2;
    logic [TAU_W-1:0]            k1;
    logic [TAU_W-1:0]            k2;
    logic signed [GAIN_W-1:0]    kp;
    logic signed [GAIN_W-1:0]    ki;
    logic [GAIN_SHIFT_W-1:0]     pi_shift;
    logic [ENERGY_W-1:0]         peak_energy;
    logic [PEAK_HOLD_W-1:0]      peak_hold;
    logic [SCALE_W-1:0]          telem_scale;
    logic [TELEM_TIMEOUT_W-1:0]  telem_timeout;
    logic [SENSOR_TIMEOUT_W-1:0] sensor_timeout;
  } global_cfg_t;

  // Active settings of one domain
  typedef struct packed {
    logic [RATIO_W-1:0]      sw_ratio;
    logic [CODE_W-1:0]       emerg_level;
    logic [CODE_W-1:0]       warn_level;
    logic [WARN_COUNT_W-1:0] warn_count;
    logic [RATIO_W-1:0]      emerg_ratio;
    logic [RATIO_W-1:0]      warn_ratio;
    logic [HOLD_W-1:0]       hold;
    logic [ENERGY_W-1:0]     leakage;
  } domain_cfg_t;

  // Active settings of one sensor
  typedef struct packed {
    logic signed [OFFSET_W-1:0] offset;
    logic                       mask;
  } sensor_cfg_t;

endpackage
