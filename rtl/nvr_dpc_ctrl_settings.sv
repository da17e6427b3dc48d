// Shadow and active settings of the DPC and the commit between them.
// Software writes and reads the shadow copies, and the logic only sees the active copies. A commit
// copies every shadow to its active copy in one edge, at once while the DPC is disabled and at the
// next window end otherwise, and shadow writes are refused while it waits.
module nvr_dpc_ctrl_settings
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter int SENSORS_PER_DOMAIN = 4,
    parameter int NUM_EVENTS = 8,
    parameter int NUM_RAILS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // First access cycle
    input  logic [APB_ADDR_W-1:0] i_read_addr,
    input  logic [          15:0] i_check_wdata,
    input  logic [           1:0] i_check_strb,
    output logic [APB_DATA_W-1:0] o_rdata,
    output logic                  o_window_low,

    // Second access cycle
    input logic                  i_write,
    input logic [APB_ADDR_W-1:0] i_addr,
    input logic [APB_DATA_W-1:0] i_wdata,
    input logic [APB_DATA_W-1:0] i_wmask,

    // Commit
    input  logic i_window_end,
    output logic o_commit_pending,
    output logic o_window_change,

    // Active settings
    output global_cfg_t                                                    o_global,
    output domain_cfg_t [                   NUM_DOMAINS-1:0]               o_domain,
    output sensor_cfg_t [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0]               o_sensor,
    output logic        [        NUM_DOMAINS*NUM_EVENTS-1:0][WEIGHT_W-1:0] o_weight,
    output logic        [                     NUM_RAILS-1:0][ TELEM_W-1:0] o_icc_max
);

  localparam int NUM_SENSORS = NUM_DOMAINS * SENSORS_PER_DOMAIN;
  localparam int NUM_WEIGHTS = NUM_DOMAINS * NUM_EVENTS;

  // Address layout
  localparam int PAGE_W = 4;
  localparam int TABLE_W = 5;
  localparam int INDEX_W = 5;
  localparam int DOMAIN_INDEX_W = 2;
  localparam int DOMAIN_OFFSET_W = 6;
  localparam logic [PAGE_W-1:0] PAGE_GLOBAL = PAGE_W'(0);
  localparam logic [PAGE_W-1:0] PAGE_DOMAIN = PAGE_W'(DOMAIN_BASE >> 8);
  localparam logic [TABLE_W-1:0] TABLE_SENSOR_CFG = TABLE_W'(SENSOR_CFG_BASE >> 7);
  localparam logic [TABLE_W-1:0] TABLE_WEIGHT = TABLE_W'(WEIGHT_BASE >> 7);

  localparam int COMMIT_GO_BIT = 0;

  // The package has no reset constants for the energy limits, which reset to all ones
  localparam logic [ENERGY_W-1:0] ENERGY_LIMIT_RESET = '1;

  localparam global_cfg_t GLOBAL_RESET = '{
      en: CTRL_RESET[CTRL_EN],
      droop_en: CTRL_RESET[CTRL_DROOP_EN],
      cap_en: CTRL_RESET[CTRL_CAP_EN],
      pl1_en: CTRL_RESET[CTRL_PL1_EN],
      pl2_en: CTRL_RESET[CTRL_PL2_EN],
      pl1_measured: CTRL_RESET[CTRL_PL1_SRC],
      pl2_measured: CTRL_RESET[CTRL_PL2_SRC],
      peak_current_en: CTRL_RESET[CTRL_PEAK_CURRENT_EN],
      peak_energy_en: CTRL_RESET[CTRL_PEAK_ENERGY_EN],
      window: WINDOW_RESET,
      ramp_step: RAMP_STEP_RESET,
      ramp_interval: RAMP_INTERVAL_RESET,
      throttle_ratio: THROTTLE_RATIO_RESET,
      peak_ratio: PEAK_RATIO_RESET,
      safe_ratio: SAFE_RATIO_RESET,
      ratio_min: RATIO_MIN_RESET,
      pl1: ENERGY_LIMIT_RESET,
      pl2: ENERGY_LIMIT_RESET,
      k1: K1_RESET,
      k2: K2_RESET,
      kp: '0,
      ki: '0,
      pi_shift: PI_SHIFT_RESET,
      peak_energy: ENERGY_LIMIT_RESET,
      peak_hold: PEAK_HOLD_RESET,
      telem_scale: TELEM_SCALE_RESET,
      telem_timeout: TELEM_TIMEOUT_RESET,
      sensor_timeout: SENSOR_TIMEOUT_RESET
  };

  localparam domain_cfg_t DOMAIN_RESET = '{
      sw_ratio: RATIO_W'(RATIO_ONE),
      emerg_level: '0,
      warn_level: '0,
      warn_count: WARN_COUNT_RESET,
      emerg_ratio: EMERG_RATIO_RESET,
      warn_ratio: WARN_RATIO_RESET,
      hold: HOLD_RESET,
      leakage: '0
  };

  // Register words
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] word,
                                                  input logic [APB_DATA_W-1:0] wdata,
                                                  input logic [APB_DATA_W-1:0] wmask);
    merge = (word & ~wmask) | (wdata & wmask);
  endfunction

  function automatic logic [APB_DATA_W-1:0] global_word(input global_cfg_t cfg,
                                                        input logic [APB_ADDR_W-1:0] addr);
    global_word = '0;
    case (addr)
      REG_CTRL: begin
        global_word[CTRL_EN]              = cfg.en;
        global_word[CTRL_DROOP_EN]        = cfg.droop_en;
        global_word[CTRL_CAP_EN]          = cfg.cap_en;
        global_word[CTRL_PL1_EN]          = cfg.pl1_en;
        global_word[CTRL_PL2_EN]          = cfg.pl2_en;
        global_word[CTRL_PL1_SRC]         = cfg.pl1_measured;
        global_word[CTRL_PL2_SRC]         = cfg.pl2_measured;
        global_word[CTRL_PEAK_CURRENT_EN] = cfg.peak_current_en;
        global_word[CTRL_PEAK_ENERGY_EN]  = cfg.peak_energy_en;
      end
      REG_WINDOW:         global_word[WINDOW_W-1:0] = cfg.window;
      REG_RAMP_STEP:      global_word[RATIO_W-1:0] = cfg.ramp_step;
      REG_RAMP_INTERVAL:  global_word[RAMP_INTERVAL_W-1:0] = cfg.ramp_interval;
      REG_THROTTLE_RATIO: global_word[RATIO_W-1:0] = cfg.throttle_ratio;
      REG_PEAK_RATIO:     global_word[RATIO_W-1:0] = cfg.peak_ratio;
      REG_SAFE_RATIO:     global_word[RATIO_W-1:0] = cfg.safe_ratio;
      REG_RATIO_MIN:      global_word[RATIO_W-1:0] = cfg.ratio_min;
      REG_PL1:            global_word = cfg.pl1;
      REG_PL2:            global_word = cfg.pl2;
      REG_TAU: begin
        global_word[TAU_K1_LSB+:TAU_W] = cfg.k1;
        global_word[TAU_K2_LSB+:TAU_W] = cfg.k2;
      end
      REG_PI_GAIN: begin
        global_word[PI_KP_LSB+:GAIN_W] = cfg.kp;
        global_word[PI_KI_LSB+:GAIN_W] = cfg.ki;
      end
      REG_PI_SHIFT:       global_word[GAIN_SHIFT_W-1:0] = cfg.pi_shift;
      REG_PEAK_ENERGY:    global_word = cfg.peak_energy;
      REG_PEAK_HOLD:      global_word[PEAK_HOLD_W-1:0] = cfg.peak_hold;
      REG_TELEM_SCALE:    global_word[SCALE_W-1:0] = cfg.telem_scale;
      REG_TELEM_TIMEOUT:  global_word[TELEM_TIMEOUT_W-1:0] = cfg.telem_timeout;
      REG_SENSOR_TIMEOUT: global_word[SENSOR_TIMEOUT_W-1:0] = cfg.sensor_timeout;
      default:            ;
    endcase
  endfunction

  function automatic global_cfg_t global_update(
      input global_cfg_t cfg, input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] word);
    global_update = cfg;
    case (addr)
      REG_CTRL: begin
        global_update.en              = word[CTRL_EN];
        global_update.droop_en        = word[CTRL_DROOP_EN];
        global_update.cap_en          = word[CTRL_CAP_EN];
        global_update.pl1_en          = word[CTRL_PL1_EN];
        global_update.pl2_en          = word[CTRL_PL2_EN];
        global_update.pl1_measured    = word[CTRL_PL1_SRC];
        global_update.pl2_measured    = word[CTRL_PL2_SRC];
        global_update.peak_current_en = word[CTRL_PEAK_CURRENT_EN];
        global_update.peak_energy_en  = word[CTRL_PEAK_ENERGY_EN];
      end
      REG_WINDOW:         global_update.window = word[WINDOW_W-1:0];
      REG_RAMP_STEP:      global_update.ramp_step = word[RATIO_W-1:0];
      REG_RAMP_INTERVAL:  global_update.ramp_interval = word[RAMP_INTERVAL_W-1:0];
      REG_THROTTLE_RATIO: global_update.throttle_ratio = word[RATIO_W-1:0];
      REG_PEAK_RATIO:     global_update.peak_ratio = word[RATIO_W-1:0];
      REG_SAFE_RATIO:     global_update.safe_ratio = word[RATIO_W-1:0];
      REG_RATIO_MIN:      global_update.ratio_min = word[RATIO_W-1:0];
      REG_PL1:            global_update.pl1 = word;
      REG_PL2:            global_update.pl2 = word;
      REG_TAU: begin
        global_update.k1 = word[TAU_K1_LSB+:TAU_W];
        global_update.k2 = word[TAU_K2_LSB+:TAU_W];
      end
      REG_PI_GAIN: begin
        global_update.kp = word[PI_KP_LSB+:GAIN_W];
        global_update.ki = word[PI_KI_LSB+:GAIN_W];
      end
      REG_PI_SHIFT:       global_update.pi_shift = word[GAIN_SHIFT_W-1:0];
      REG_PEAK_ENERGY:    global_update.peak_energy = word;
      REG_PEAK_HOLD:      global_update.peak_hold = word[PEAK_HOLD_W-1:0];
      REG_TELEM_SCALE:    global_update.telem_scale = word[SCALE_W-1:0];
      REG_TELEM_TIMEOUT:  global_update.telem_timeout = word[TELEM_TIMEOUT_W-1:0];
      REG_SENSOR_TIMEOUT: global_update.sensor_timeout = word[SENSOR_TIMEOUT_W-1:0];
      default:            ;
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] domain_word(input domain_cfg_t cfg,
                                                        input logic [DOMAIN_OFFSET_W-1:0] offset);
    domain_word = '0;
    case (offset)
      DREG_SW_RATIO:    domain_word[RATIO_W-1:0] = cfg.sw_ratio;
      DREG_LEVELS: begin
        domain_word[LEVELS_EMERG_LSB+:CODE_W]       = cfg.emerg_level;
        domain_word[LEVELS_WARN_LSB+:CODE_W]        = cfg.warn_level;
        domain_word[LEVELS_COUNT_LSB+:WARN_COUNT_W] = cfg.warn_count;
      end
      DREG_EMERG_RATIO: domain_word[RATIO_W-1:0] = cfg.emerg_ratio;
      DREG_WARN_RATIO:  domain_word[RATIO_W-1:0] = cfg.warn_ratio;
      DREG_HOLD:        domain_word[HOLD_W-1:0] = cfg.hold;
      DREG_LEAKAGE:     domain_word = cfg.leakage;
      default:          ;
    endcase
  endfunction

  function automatic domain_cfg_t domain_update(input domain_cfg_t cfg,
                                                input logic [DOMAIN_OFFSET_W-1:0] offset,
                                                input logic [APB_DATA_W-1:0] word);
    domain_update = cfg;
    case (offset)
      DREG_SW_RATIO: domain_update.sw_ratio = word[RATIO_W-1:0];
      DREG_LEVELS: begin
        domain_update.emerg_level = word[LEVELS_EMERG_LSB+:CODE_W];
        domain_update.warn_level  = word[LEVELS_WARN_LSB+:CODE_W];
        domain_update.warn_count  = word[LEVELS_COUNT_LSB+:WARN_COUNT_W];
      end
      DREG_EMERG_RATIO: domain_update.emerg_ratio = word[RATIO_W-1:0];
      DREG_WARN_RATIO: domain_update.warn_ratio = word[RATIO_W-1:0];
      DREG_HOLD: domain_update.hold = word[HOLD_W-1:0];
      DREG_LEAKAGE: domain_update.leakage = word;
      default: ;
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] sensor_word(input sensor_cfg_t cfg);
    sensor_word                  = '0;
    sensor_word[OFFSET_W-1:0]    = cfg.offset;
    sensor_word[SENSOR_MASK_BIT] = cfg.mask;
  endfunction

  global_cfg_t                                     global_shadow_r;
  domain_cfg_t [    NUM_DOMAINS-1:0]               domain_shadow_r;
  sensor_cfg_t [    NUM_SENSORS-1:0]               sensor_shadow_r;
  logic        [    NUM_WEIGHTS-1:0][WEIGHT_W-1:0] weight_shadow_r;
  logic        [      NUM_RAILS-1:0][ TELEM_W-1:0] icc_shadow_r;

  global_cfg_t                                     global_r;
  domain_cfg_t [    NUM_DOMAINS-1:0]               domain_r;
  sensor_cfg_t [    NUM_SENSORS-1:0]               sensor_r;
  logic        [    NUM_WEIGHTS-1:0][WEIGHT_W-1:0] weight_r;
  logic        [      NUM_RAILS-1:0][ TELEM_W-1:0] icc_r;

  logic                                            pending_r;
  logic                                            go;
  logic                                            commit;

  logic        [         PAGE_W-1:0]               write_page;
  logic        [        TABLE_W-1:0]               write_table;
  logic        [        INDEX_W-1:0]               write_index;
  logic        [ DOMAIN_INDEX_W-1:0]               write_domain;
  logic        [DOMAIN_OFFSET_W-1:0]               write_offset;
  logic        [         PAGE_W-1:0]               read_page;
  logic        [        TABLE_W-1:0]               read_table;
  logic        [        INDEX_W-1:0]               read_index;
  logic        [ DOMAIN_INDEX_W-1:0]               read_domain;
  logic        [DOMAIN_OFFSET_W-1:0]               read_offset;
  logic        [       WINDOW_W-1:0]               window_mask;
  logic        [       WINDOW_W-1:0]               window_field;

  assign write_page   = i_addr[APB_ADDR_W-1-:PAGE_W];
  assign write_table  = i_addr[APB_ADDR_W-1-:TABLE_W];
  assign write_index  = i_addr[2+:INDEX_W];
  assign write_domain = i_addr[DOMAIN_OFFSET_W+:DOMAIN_INDEX_W];
  assign write_offset = i_addr[DOMAIN_OFFSET_W-1:0];

  assign read_page    = i_read_addr[APB_ADDR_W-1-:PAGE_W];
  assign read_table   = i_read_addr[APB_ADDR_W-1-:TABLE_W];
  assign read_index   = i_read_addr[2+:INDEX_W];
  assign read_domain  = i_read_addr[DOMAIN_OFFSET_W+:DOMAIN_INDEX_W];
  assign read_offset  = i_read_addr[DOMAIN_OFFSET_W-1:0];

  // WINDOW field after the byte strobes
  assign window_mask  = {{8{i_check_strb[1]}}, {8{i_check_strb[0]}}};
  assign window_field = (global_shadow_r.window & ~window_mask) | (i_check_wdata & window_mask);
  assign o_window_low = (window_field < WINDOW_W'(WINDOW_MIN));

  // Shadow read words
  always_comb begin
    o_rdata = '0;
    if (read_page == PAGE_GLOBAL) begin
      o_rdata = global_word(global_shadow_r, i_read_addr);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (i_read_addr == APB_ADDR_W'(REG_ICC_MAX + 4 * r)) begin
        o_rdata = APB_DATA_W'(icc_shadow_r[r]);
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if ((read_page == PAGE_DOMAIN) && (read_domain == DOMAIN_INDEX_W'(d))) begin
        o_rdata = domain_word(domain_shadow_r[d], read_offset);
      end
    end
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if ((read_table == TABLE_SENSOR_CFG) && (read_index == INDEX_W'(s))) begin
        o_rdata = sensor_word(sensor_shadow_r[s]);
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if ((read_table == TABLE_WEIGHT) && (read_index == INDEX_W'(d * MAX_EVENTS + e))) begin
          o_rdata = APB_DATA_W'(weight_shadow_r[d*NUM_EVENTS+e]);
        end
      end
    end
  end

  // Shadow writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      global_shadow_r <= GLOBAL_RESET;
      domain_shadow_r <= {NUM_DOMAINS{DOMAIN_RESET}};
      sensor_shadow_r <= '0;
      weight_shadow_r <= '0;
      icc_shadow_r    <= {NUM_RAILS{ICC_MAX_RESET}};
    end else if (i_write) begin
      if (write_page == PAGE_GLOBAL) begin
        global_shadow_r <= global_update(
            global_shadow_r, i_addr, merge(global_word(global_shadow_r, i_addr), i_wdata, i_wmask));
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (i_addr == APB_ADDR_W'(REG_ICC_MAX + 4 * r)) begin
          icc_shadow_r[r] <= (icc_shadow_r[r] & ~i_wmask[TELEM_W-1:0])
              | (i_wdata[TELEM_W-1:0] & i_wmask[TELEM_W-1:0]);
        end
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if ((write_page == PAGE_DOMAIN) && (write_domain == DOMAIN_INDEX_W'(d))) begin
          domain_shadow_r[d] <= domain_update(
              domain_shadow_r[d],
              write_offset,
              merge(
                  domain_word(domain_shadow_r[d], write_offset), i_wdata, i_wmask)
          );
        end
      end
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if ((write_table == TABLE_SENSOR_CFG) && (write_index == INDEX_W'(s))) begin
          sensor_shadow_r[s].offset <= (sensor_shadow_r[s].offset & ~i_wmask[OFFSET_W-1:0])
              | (i_wdata[OFFSET_W-1:0] & i_wmask[OFFSET_W-1:0]);
          if (i_wmask[SENSOR_MASK_BIT]) begin
            sensor_shadow_r[s].mask <= i_wdata[SENSOR_MASK_BIT];
          end
        end
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          if ((write_table == TABLE_WEIGHT) && (write_index == INDEX_W'(d * MAX_EVENTS + e))) begin
            weight_shadow_r[d*NUM_EVENTS+e] <= (weight_shadow_r[d*NUM_EVENTS+e]
                & ~i_wmask[WEIGHT_W-1:0]) | (i_wdata[WEIGHT_W-1:0] & i_wmask[WEIGHT_W-1:0]);
          end
        end
      end
    end
  end

  // Commit
  assign go = i_write && (i_addr == REG_COMMIT) && i_wdata[COMMIT_GO_BIT] && i_wmask[COMMIT_GO_BIT];
  assign commit = (go && !global_r.en) || (pending_r && i_window_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (commit) begin
      pending_r <= 1'b0;
    end else if (go) begin
      pending_r <= 1'b1;
    end
  end

  // Active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      global_r <= GLOBAL_RESET;
      domain_r <= {NUM_DOMAINS{DOMAIN_RESET}};
      sensor_r <= '0;
      weight_r <= '0;
      icc_r    <= {NUM_RAILS{ICC_MAX_RESET}};
    end else if (commit) begin
      global_r <= global_shadow_r;
      domain_r <= domain_shadow_r;
      sensor_r <= sensor_shadow_r;
      weight_r <= weight_shadow_r;
      icc_r    <= icc_shadow_r;
    end
  end

  assign o_commit_pending = pending_r;
  assign o_window_change = pending_r && i_window_end && (global_shadow_r.window != global_r.window);

  assign o_global = global_r;
  assign o_domain = domain_r;
  assign o_sensor = sensor_r;
  assign o_weight = weight_r;
  assign o_icc_max = icc_r;

`ifndef SYNTHESIS
  // A commit can only wait while the DPC is enabled
  a_pending_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> global_r.en);

  a_window_end_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end |-> global_r.en);

  a_no_shadow_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && $past(
      i_rst_n && pending_r
  ) |-> $stable(
      global_shadow_r
  ) && $stable(
      domain_shadow_r
  ) && $stable(
      sensor_shadow_r
  ) && $stable(
      weight_shadow_r
  ) && $stable(
      icc_shadow_r
  ));

  a_active_moves_on_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit |=> $stable(
      global_r
  ) && $stable(
      domain_r
  ) && $stable(
      sensor_r
  ) && $stable(
      weight_r
  ) && $stable(
      icc_r
  ));

  a_commit_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |=> (global_r == $past(
      global_shadow_r
  )) && (domain_r == $past(
      domain_shadow_r
  )) && (sensor_r == $past(
      sensor_shadow_r
  )) && (weight_r == $past(
      weight_shadow_r
  )) && (icc_r == $past(
      icc_shadow_r
  )));

  a_window_at_least_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) global_shadow_r.window >= WINDOW_W'(
      WINDOW_MIN
  ));

  a_window_change_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window_change |-> commit);
`endif

endmodule
