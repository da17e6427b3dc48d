// Neckar-VR shared types, formats and register map
package nvr_pkg;

  // Build limits
  localparam int MAX_RAILS = 2;
  localparam int MAX_PHASES = 12;
  localparam int PHASE_IDX_W = 4;
  localparam int RAIL_IDX_W = 1;
  localparam int COUNT_W = 4;

  // Timebase
  localparam int PERIOD_W = 11;
  localparam int PERIOD_MIN = 300;
  localparam int PERIOD_MAX = 1500;
  localparam int PERIOD_RESET = 600;

  // Voltage sense, 0.5 mV per code
  localparam int VCODE_W = 12;
  localparam int VCODE_MAX = (1 << VCODE_W) - 1;
  localparam int VOFFSET_W = 12;
  localparam int VGAIN_W = 16;
  localparam int VGAIN_FRAC = 14;

  // Current sense, trimmed current in 1/16 A
  localparam int ICODE_W = 10;
  localparam int ICODE_MAX = (1 << ICODE_W) - 1;
  localparam int IGAIN_W = 16;
  localparam int IGAIN_FRAC = 12;
  localparam int CUR_W = 16;
  localparam int RAIL_CUR_W = 20;
  localparam int IADC_LAT_W = 4;
  localparam int IADC_TIMEOUT_W = 8;

  // Slewed target, 12.16 code
  localparam int TARGET_FRAC = 16;
  localparam int TARGET_W = VCODE_W + TARGET_FRAC;
  localparam int SLEW_W = 16;
  localparam int DROOP_W = 16;
  localparam int DROOP_FRAC = 16;

  // Compensator
  localparam int ERR_W = 16;
  localparam int COEF_W = 24;
  localparam int COEF_FRAC = 20;
  localparam int NUM_COEFS = 7;
  localparam int ACC_W = 32;
  localparam int ERR_SHIFT = 16;
  localparam int DUTY_W = 16;
  localparam int DUTY_SHIFT = 14;
  localparam int BOOST_THR_W = 12;
  localparam int BOOST_SHIFT_W = 4;
  localparam int VIN_GAIN_W = 16;
  localparam int VIN_GAIN_FRAC = 12;

  // VIN_GAIN for a stage input of 20 V and of 4.5 V, round(134217.728 / Vin)
  localparam int VIN_GAIN_MIN = 6711;
  localparam int VIN_GAIN_MAX = 29826;

  // Coefficient index within a bank
  localparam int COEF_B0 = 0;
  localparam int COEF_B1 = 1;
  localparam int COEF_B2 = 2;
  localparam int COEF_B3 = 3;
  localparam int COEF_A1 = 4;
  localparam int COEF_A2 = 5;
  localparam int COEF_A3 = 6;

  // On-time in counts with four dither bits
  localparam int DITHER_W = 4;
  localparam int ONTIME_W = 15;
  localparam int TRIM_W = 12;
  localparam int TIMING_W = 8;
  localparam int DEAD_W = 6;

  // Sharing and phase management
  localparam int SHARE_GAIN_W = 8;
  localparam int WEIGHT_W = 16;
  localparam int WEIGHT_FRAC = 14;
  localparam int LEVEL_W = 16;
  localparam int DEBOUNCE_W = 8;
  localparam int WAKE_W = 8;
  localparam int FAST_LEVEL_W = 12;
  localparam int FAST_HOLD_W = 8;
  localparam int RECIP_W = 17;
  localparam int RECIP_FRAC = 16;

  // Protection
  localparam int UV_COUNT_W = 8;
  localparam int VADC_TIMEOUT_W = 12;
  localparam int HICCUP_W = 16;
  localparam int RETRY_W = 4;
  localparam int OC_COUNT_W = 16;
  localparam int LOG_DEPTH = 16;
  localparam int LOG_PTR_W = 4;
  localparam int STAMP_W = 16;
  localparam int STAMP_SHIFT = 10;
  localparam int HICCUP_UNIT_SHIFT = 10;
  localparam int WAKE_UNIT_SHIFT = 4;

  // Telemetry
  localparam int TELEM_SHIFT_W = 4;
  localparam int TELEM_FRAC = 4;
  localparam int OVERRUN_W = 16;


  // Active per-rail settings, committed together
  typedef struct packed {
    logic [PERIOD_W-1:0] period;
    logic [VCODE_W-1:0] vtarget;
    logic [SLEW_W-1:0] slew_rate;
    logic [DROOP_W-1:0] droop;
    logic [DUTY_W-1:0] duty_min;
    logic [DUTY_W-1:0] duty_max;
    logic [BOOST_THR_W-1:0] boost_threshold;
    logic [BOOST_SHIFT_W-1:0] boost_shift;
    logic boost_enable;
    logic [VCODE_W-1:0] ov_code;
    logic [VCODE_W-1:0] ov_release;
    logic [VCODE_W-1:0] uv_code;
    logic [UV_COUNT_W-1:0] uv_count;
    logic [TIMING_W-1:0] min_on;
    logic [TIMING_W-1:0] min_off;
    logic [DEAD_W-1:0] dead_time;
    logic [TIMING_W-1:0] skip_threshold;
    logic diode_emulation;
    logic [COUNT_W-1:0] phase_min;
    logic [COUNT_W-1:0] phase_max;
    logic [DEBOUNCE_W-1:0] debounce;
    logic [WAKE_W-1:0] wake_time;
    logic auto_phase;
    logic [LEVEL_W-1:0] add_level;
    logic [LEVEL_W-1:0] shed_level;
    logic [FAST_LEVEL_W-1:0] fast_level;
    logic [FAST_HOLD_W-1:0] fast_hold;
    logic [SHARE_GAIN_W-1:0] share_kp;
    logic [SHARE_GAIN_W-1:0] share_ki;
    logic [TRIM_W-1:0] share_bound;
    logic share_enable;
    logic weight_enable;
    logic bank_select;
    logic signed [VOFFSET_W-1:0] voffset;
    logic [VGAIN_W-1:0] vgain;
    logic [VIN_GAIN_W-1:0] vin_gain;
  } rail_cfg_t;

  // Per-rail settings that act at once, not shadowed
  typedef struct packed {
    logic enable;
    logic latch_mode;
    logic [VADC_TIMEOUT_W-1:0] vadc_timeout;
    logic [HICCUP_W-1:0] hiccup_time;
    logic [RETRY_W-1:0] retry_limit;
    logic [TELEM_SHIFT_W-1:0] telem_shift;
  } rail_direct_t;

  // Per-phase settings, not shadowed
  typedef struct packed {
    logic [ICODE_W-1:0]  ioffset;
    logic [IGAIN_W-1:0]  igain;
    logic [ICODE_W-1:0]  oc_limit;
    logic [WEIGHT_W-1:0] weight;
  } phase_cfg_t;

  // Global settings
  typedef struct packed {
    logic [IADC_LAT_W-1:0] iadc_latency;
    logic [IADC_TIMEOUT_W-1:0] iadc_timeout;
    logic [ICODE_W-1:0] dead_ripple;
    logic [TIMING_W-1:0] dead_min_on;
  } global_cfg_t;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef coef_t [NUM_COEFS-1:0] coef_bank_t;

  // Output state of one phase
  typedef enum logic [1:0] {
    PWM_OFF  = 2'd0,
    PWM_HIGH = 2'd1,
    PWM_LOW  = 2'd2
  } pwm_state_e;

  // Rail sequencer state
  typedef enum logic [2:0] {
    RAIL_OFF        = 3'd0,
    RAIL_SOFT_START = 3'd1,
    RAIL_RUN        = 3'd2,
    RAIL_FAULT      = 3'd3
  } rail_state_e;

  // Rail fault response state
  typedef enum logic [1:0] {
    PROT_NORMAL  = 2'd0,
    PROT_CROWBAR = 2'd1,
    PROT_HICCUP  = 2'd2,
    PROT_LATCHED = 2'd3
  } prot_state_e;

  // Phase membership state
  typedef enum logic [2:0] {
    PHASE_OFF      = 3'd0,
    PHASE_WAKE     = 3'd1,
    PHASE_ACTIVE   = 3'd2,
    PHASE_SHED     = 3'd3,
    PHASE_ISOLATED = 3'd4
  } phase_state_e;

  // Fault log codes
  typedef enum logic [3:0] {
    FAULT_NONE         = 4'd0,
    FAULT_STAGE        = 4'd1,
    FAULT_DEAD         = 4'd2,
    FAULT_IADC_TIMEOUT = 4'd3,
    FAULT_OV           = 4'd4,
    FAULT_UV           = 4'd5,
    FAULT_VADC_TIMEOUT = 4'd6,
    FAULT_NO_PHASE     = 4'd7,
    FAULT_RETRY_LIMIT  = 4'd8
  } fault_code_e;

  // APB window
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Global block
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_MASK = 12'h00C;
  localparam logic [11:0] REG_PHASE_ASSIGN = 12'h010;
  localparam logic [11:0] REG_PHASE_RAIL = 12'h014;
  localparam logic [11:0] REG_PHASE_ISO = 12'h018;
  localparam logic [11:0] REG_IADC_CFG = 12'h01C;
  localparam logic [11:0] REG_DEAD_CFG = 12'h020;
  localparam logic [11:0] REG_FAULT_LOG = 12'h024;
  localparam logic [11:0] REG_FAULT_LOG_STATUS = 12'h028;
  localparam logic [11:0] REG_TIME = 12'h02C;

  localparam logic [31:0] ID_VALUE = 32'h4E56_5200;
  localparam logic [15:0] VERSION_VALUE = 16'h0100;

  // Per-rail block at RAIL_BASE + rail * RAIL_STRIDE
  localparam logic [11:0] RAIL_BASE = 12'h100;
  localparam logic [11:0] RAIL_STRIDE = 12'h100;
  localparam logic [7:0] RREG_CTRL = 8'h00;
  localparam logic [7:0] RREG_STATUS = 8'h04;
  localparam logic [7:0] RREG_PERIOD = 8'h08;
  localparam logic [7:0] RREG_VTARGET = 8'h0C;
  localparam logic [7:0] RREG_SLEW = 8'h10;
  localparam logic [7:0] RREG_DROOP = 8'h14;
  localparam logic [7:0] RREG_DUTY_LIMIT = 8'h18;
  localparam logic [7:0] RREG_BOOST = 8'h1C;
  localparam logic [7:0] RREG_OV = 8'h20;
  localparam logic [7:0] RREG_UV = 8'h24;
  localparam logic [7:0] RREG_PWM_TIMING = 8'h28;
  localparam logic [7:0] RREG_PWM_MODE = 8'h2C;
  localparam logic [7:0] RREG_PHASE_CTRL = 8'h30;
  localparam logic [7:0] RREG_PHASE_LEVEL = 8'h34;
  localparam logic [7:0] RREG_SHARE = 8'h38;
  localparam logic [7:0] RREG_BANK = 8'h3C;
  localparam logic [7:0] RREG_VTRIM = 8'h40;
  localparam logic [7:0] RREG_VADC_TIMEOUT = 8'h44;
  localparam logic [7:0] RREG_HICCUP = 8'h48;
  localparam logic [7:0] RREG_TELEM_CFG = 8'h4C;
  localparam logic [7:0] RREG_TELEM_V = 8'h50;
  localparam logic [7:0] RREG_TELEM_I = 8'h54;
  localparam logic [7:0] RREG_SLEW_VALUE = 8'h58;
  localparam logic [7:0] RREG_OVERRUN = 8'h5C;
  localparam logic [7:0] RREG_FAULT_STATUS = 8'h60;
  localparam logic [7:0] RREG_WINDOW = 8'h64;
  localparam logic [7:0] RREG_FAST_ADD = 8'h68;
  localparam logic [7:0] RREG_FEEDFORWARD = 8'h6C;

  // Coefficients at COEF_BASE + rail * COEF_RAIL_STRIDE + bank * COEF_BANK_STRIDE + index * 4
  localparam logic [11:0] COEF_BASE = 12'h400;
  localparam logic [11:0] COEF_RAIL_STRIDE = 12'h080;
  localparam logic [11:0] COEF_BANK_STRIDE = 12'h040;

  // Per-phase block at PHASE_BASE + phase * PHASE_STRIDE
  localparam logic [11:0] PHASE_BASE = 12'h800;
  localparam logic [11:0] PHASE_STRIDE = 12'h020;
  localparam logic [4:0] PREG_ITRIM = 5'h00;
  localparam logic [4:0] PREG_OC_LIMIT = 5'h04;
  localparam logic [4:0] PREG_WEIGHT = 5'h08;
  localparam logic [4:0] PREG_STATUS = 5'h0C;
  localparam logic [4:0] PREG_CURRENT = 5'h10;
  localparam logic [4:0] PREG_OC_COUNT = 5'h14;
  localparam logic [4:0] PREG_TRIM = 5'h18;

  // RAIL_CTRL fields
  localparam int CTRL_EN_BIT = 0;
  localparam int CTRL_LATCH_MODE_BIT = 1;
  localparam int CTRL_COMMIT_BIT = 8;
  localparam int CTRL_FAULT_CLEAR_BIT = 9;

  // RAIL_STATUS fields
  localparam int STATUS_STATE_LSB = 0;
  localparam int STATUS_PROT_LSB = 4;
  localparam int STATUS_COMMIT_PENDING_BIT = 8;
  localparam int STATUS_SLEW_DONE_BIT = 9;
  localparam int STATUS_SWAP_DONE_BIT = 10;
  localparam int STATUS_ACTIVE_BANK_BIT = 11;
  localparam int STATUS_ACTIVE_COUNT_LSB = 16;
  localparam int STATUS_ASSIGNED_COUNT_LSB = 20;
  localparam int STATUS_HEALTHY_COUNT_LSB = 24;
  localparam int STATUS_DRIVE_COUNT_LSB = 28;

  // IRQ_STATUS and IRQ_MASK bits
  localparam int IRQ_RAIL_FAULT_LSB = 0;
  localparam int IRQ_PHASE_ISO_BIT = 2;
  localparam int IRQ_LOG_BIT = 3;
  localparam int IRQ_LOG_OVERFLOW_BIT = 4;
  localparam int IRQ_COMMIT_DONE_LSB = 5;
  localparam int IRQ_SLEW_DONE_LSB = 7;
  localparam int IRQ_SWAP_DONE_LSB = 9;
  localparam int IRQ_OVERRUN_BIT = 11;
  localparam int IRQ_W = 12;

  // FAULT_LOG record
  localparam int LOG_VALID_BIT = 31;
  localparam int LOG_CODE_LSB = 24;
  localparam int LOG_RAIL_BIT = 20;
  localparam int LOG_PHASE_LSB = 16;
  localparam int LOG_STAMP_LSB = 0;

  // BUILD fields
  localparam int BUILD_RAILS_LSB = 0;
  localparam int BUILD_RAILS_W = 8;
  localparam int BUILD_PHASES_LSB = 8;
  localparam int BUILD_PHASES_W = 8;
  localparam int BUILD_VERSION_LSB = 16;
  localparam int BUILD_VERSION_W = 16;

  // Per-rail IRQ field widths
  localparam int IRQ_RAIL_FAULT_W = MAX_RAILS;
  localparam int IRQ_COMMIT_DONE_W = MAX_RAILS;
  localparam int IRQ_SLEW_DONE_W = MAX_RAILS;
  localparam int IRQ_SWAP_DONE_W = MAX_RAILS;

  // Phase bit vectors (PHASE_ASSIGN, PHASE_RAIL, PHASE_ISO)
  localparam int PHASE_MAP_LSB = 0;
  localparam int PHASE_MAP_W = MAX_PHASES;

  // IADC_CFG and DEAD_CFG fields
  localparam int IADC_CFG_LATENCY_LSB = 0;
  localparam int IADC_CFG_LATENCY_W = 4;
  localparam int IADC_CFG_TIMEOUT_LSB = 8;
  localparam int IADC_CFG_TIMEOUT_W = 8;
  localparam int DEAD_CFG_RIPPLE_LSB = 0;
  localparam int DEAD_CFG_RIPPLE_W = 10;
  localparam int DEAD_CFG_MIN_ON_LSB = 16;
  localparam int DEAD_CFG_MIN_ON_W = 8;

  // FAULT_LOG record widths and FAULT_LOG_STATUS fields
  localparam int LOG_CODE_W = 4;
  localparam int LOG_PHASE_W = 4;
  localparam int LOG_STAMP_W = 16;
  localparam int LOG_STATUS_COUNT_LSB = 0;
  localparam int LOG_STATUS_COUNT_W = 5;
  localparam int LOG_STATUS_OVERFLOW_BIT = 8;

  // RAIL_STATUS field widths
  localparam int STATUS_STATE_W = 3;
  localparam int STATUS_PROT_W = 2;
  localparam int STATUS_ACTIVE_COUNT_W = 4;
  localparam int STATUS_ASSIGNED_COUNT_W = 4;
  localparam int STATUS_HEALTHY_COUNT_W = 4;
  localparam int STATUS_DRIVE_COUNT_W = 4;

  // Per-rail register fields
  localparam int PERIOD_VALUE_LSB = 0;
  localparam int PERIOD_VALUE_W = 11;
  localparam int VTARGET_VALUE_LSB = 0;
  localparam int VTARGET_VALUE_W = 12;
  localparam int SLEW_RATE_LSB = 0;
  localparam int SLEW_RATE_W = 16;
  localparam int DROOP_RLL_LSB = 0;
  localparam int DROOP_RLL_W = 16;
  localparam int DUTY_LIMIT_DMIN_LSB = 0;
  localparam int DUTY_LIMIT_DMIN_W = 16;
  localparam int DUTY_LIMIT_DMAX_LSB = 16;
  localparam int DUTY_LIMIT_DMAX_W = 16;
  localparam int BOOST_THR_LSB = 0;
  localparam int BOOST_SHIFT_LSB = 16;
  localparam int BOOST_ENABLE_BIT = 24;
  localparam int OV_CODE_LSB = 0;
  localparam int OV_CODE_W = 12;
  localparam int OV_RELEASE_LSB = 16;
  localparam int OV_RELEASE_W = 12;
  localparam int UV_CODE_LSB = 0;
  localparam int UV_CODE_W = 12;
  localparam int UV_COUNT_LSB = 16;
  localparam int PWM_TIMING_MIN_ON_LSB = 0;
  localparam int PWM_TIMING_MIN_ON_W = 8;
  localparam int PWM_TIMING_MIN_OFF_LSB = 8;
  localparam int PWM_TIMING_MIN_OFF_W = 8;
  localparam int PWM_TIMING_DEAD_LSB = 16;
  localparam int PWM_TIMING_DEAD_W = 6;
  localparam int PWM_TIMING_SKIP_LSB = 24;
  localparam int PWM_TIMING_SKIP_W = 8;
  localparam int PWM_MODE_DIODE_EMU_BIT = 0;
  localparam int PHASE_CTRL_MIN_LSB = 0;
  localparam int PHASE_CTRL_MIN_W = 4;
  localparam int PHASE_CTRL_MAX_LSB = 4;
  localparam int PHASE_CTRL_MAX_W = 4;
  localparam int PHASE_CTRL_DEBOUNCE_LSB = 8;
  localparam int PHASE_CTRL_DEBOUNCE_W = 8;
  localparam int PHASE_CTRL_WAKE_LSB = 16;
  localparam int PHASE_CTRL_WAKE_W = 8;
  localparam int PHASE_CTRL_AUTO_BIT = 24;
  localparam int PHASE_LEVEL_ADD_LSB = 0;
  localparam int PHASE_LEVEL_ADD_W = 16;
  localparam int PHASE_LEVEL_SHED_LSB = 16;
  localparam int PHASE_LEVEL_SHED_W = 16;
  localparam int SHARE_KP_LSB = 0;
  localparam int SHARE_KP_W = 8;
  localparam int SHARE_KI_LSB = 8;
  localparam int SHARE_KI_W = 8;
  localparam int SHARE_BOUND_LSB = 16;
  localparam int SHARE_BOUND_W = 12;
  localparam int SHARE_ENABLE_BIT = 28;
  localparam int SHARE_WEIGHT_ENABLE_BIT = 29;
  localparam int BANK_SELECT_BIT = 0;
  localparam int VTRIM_OFFSET_LSB = 0;
  localparam int VTRIM_OFFSET_W = 12;
  localparam int VTRIM_GAIN_LSB = 16;
  localparam int VTRIM_GAIN_W = 16;
  localparam int VADC_TIMEOUT_VALUE_LSB = 0;
  localparam int VADC_TIMEOUT_VALUE_W = 12;
  localparam int HICCUP_TIME_LSB = 0;
  localparam int HICCUP_TIME_W = 16;
  localparam int HICCUP_RETRY_LSB = 16;
  localparam int HICCUP_RETRY_W = 4;
  localparam int TELEM_CFG_SHIFT_LSB = 0;
  localparam int TELEM_CFG_SHIFT_W = 4;
  localparam int TELEM_V_VALUE_LSB = 0;
  localparam int TELEM_V_VALUE_W = 16;
  localparam int TELEM_I_VALUE_LSB = 0;
  localparam int TELEM_I_VALUE_W = 24;
  localparam int SLEW_VALUE_TARGET_LSB = 0;
  localparam int SLEW_VALUE_TARGET_W = 12;
  localparam int OVERRUN_COUNT_LSB = 0;
  localparam int OVERRUN_COUNT_W = 16;
  localparam int FAULT_STATUS_CODE_LSB = 0;
  localparam int FAULT_STATUS_CODE_W = 4;
  localparam int FAULT_STATUS_RETRIES_LSB = 8;
  localparam int FAULT_STATUS_RETRIES_W = 4;
  localparam int WINDOW_OV_LSB = 0;
  localparam int WINDOW_OV_W = 12;
  localparam int WINDOW_UV_LSB = 16;
  localparam int WINDOW_UV_W = 12;
  localparam int FAST_ADD_LEVEL_LSB = 0;
  localparam int FAST_ADD_LEVEL_W = 12;
  localparam int FAST_ADD_HOLD_LSB = 16;
  localparam int FAST_ADD_HOLD_W = 8;
  localparam int FEEDFORWARD_VIN_GAIN_LSB = 0;
  localparam int FEEDFORWARD_VIN_GAIN_W = 16;

  // Coefficient word
  localparam int COEF_VALUE_LSB = 0;
  localparam int COEF_VALUE_W = 24;

  // Per-phase register fields
  localparam int ITRIM_ZERO_LSB = 0;
  localparam int ITRIM_ZERO_W = 10;
  localparam int ITRIM_GAIN_LSB = 16;
  localparam int ITRIM_GAIN_W = 16;
  localparam int OC_LIMIT_VALUE_LSB = 0;
  localparam int OC_LIMIT_VALUE_W = 10;
  localparam int WEIGHT_VALUE_LSB = 0;
  localparam int WEIGHT_VALUE_W = 16;
  localparam int PH_STATUS_STATE_LSB = 0;
  localparam int PH_STATUS_STATE_W = 3;
  localparam int PH_STATUS_CAUSE_LSB = 4;
  localparam int PH_STATUS_CAUSE_W = 4;
  localparam int CURRENT_VALUE_LSB = 0;
  localparam int CURRENT_VALUE_W = 16;
  localparam int OC_COUNT_VALUE_LSB = 0;
  localparam int OC_COUNT_VALUE_W = 16;
  localparam int TRIM_VALUE_LSB = 0;
  localparam int TRIM_VALUE_W = 12;

  // Reset values
  localparam logic [31:0] RST_DUTY_LIMIT = 32'hE000_0000;
  localparam logic [31:0] RST_PWM_TIMING = 32'h0408_1010;
  localparam logic [31:0] RST_PHASE_CTRL = 32'h0004_04C1;
  localparam logic [31:0] RST_VTRIM = 32'h4000_0000;
  localparam logic [31:0] RST_ITRIM = 32'h1000_0000;
  localparam logic [31:0] RST_WEIGHT = 32'h0000_4000;
  localparam logic [31:0] RST_IADC_CFG = 32'h0000_4000;
  localparam logic [31:0] RST_VADC_TIMEOUT = 32'h0000_0080;
  localparam logic [31:0] RST_HICCUP = 32'h0000_0040;
  localparam logic [31:0] RST_OV = 32'h0000_0FFF;
  localparam logic [31:0] RST_OC_LIMIT = 32'h0000_03FF;
  localparam logic [31:0] RST_TELEM_CFG = 32'h0000_0004;
  localparam logic [31:0] RST_STATUS = 32'h0000_0600;
  localparam logic [31:0] RST_PERIOD = 32'h0000_0258;
  localparam logic [31:0] RST_WINDOW = 32'h0000_0FFF;

  // Constant reciprocal table, floor(2^16 / n), so n steps of P * recip >> 16 end before P
  function automatic logic [RECIP_W-1:0] recip(input logic [COUNT_W-1:0] n);
    case (n)
      4'd1: recip = 17'd65536;
      4'd2: recip = 17'd32768;
      4'd3: recip = 17'd21845;
      4'd4: recip = 17'd16384;
      4'd5: recip = 17'd13107;
      4'd6: recip = 17'd10922;
      4'd7: recip = 17'd9362;
      4'd8: recip = 17'd8192;
      4'd9: recip = 17'd7281;
      4'd10: recip = 17'd6553;
      4'd11: recip = 17'd5957;
      4'd12: recip = 17'd5461;
      default: recip = 17'd0;
    endcase
  endfunction

  // A VIN_GAIN outside the legal input range acts as 0. A value written in volts or for the
  // wrong bus would otherwise drop the soft-start hold-off with a preset far too small.
  function automatic logic [VIN_GAIN_W-1:0] preset_gain(input logic [VIN_GAIN_W-1:0] gain);
    if ((gain < VIN_GAIN_W'(VIN_GAIN_MIN)) || (gain > VIN_GAIN_W'(VIN_GAIN_MAX))) begin
      preset_gain = '0;
    end else begin
      preset_gain = gain;
    end
  endfunction

  // Four-bit reversal for the dither sequence
  function automatic logic [DITHER_W-1:0] bitrev4(input logic [DITHER_W-1:0] value);
    bitrev4 = {value[0], value[1], value[2], value[3]};
  endfunction

endpackage
