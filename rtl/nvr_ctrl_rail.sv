// Registers, commit, sequencer, slewing and telemetry of one rail.
// Shadowed fields are written to a shadow copy and move to the active copy in one cycle when a
// requested commit fires, on the next edge for an off rail or at a period boundary otherwise.
// The sequencer follows EN and the protection state. Soft start holds the slewed target at zero
// until the first sample it hands to the compensator, loads that sample, and then walks toward
// the committed target in a 12.16 accumulator whose compare logic avoids a carry chain in series
// with the step adder. A soft start whose output reads discharged, or whose VIN_GAIN is legal,
// has no low-side hold-off.
module nvr_ctrl_rail
  import nvr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // First access cycle
    input  logic                i_check,
    input  logic [         7:0] i_check_offset,
    input  logic [PERIOD_W-1:0] i_check_wdata,
    input  logic [         1:0] i_check_strb,
    input  logic                i_has_healthy,
    output logic                o_refuse,

    // Reads in the first access cycle, writes in the second
    input  logic                  i_peek,
    input  logic                  i_write,
    input  logic [           7:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic [           3:0] i_strb,
    output logic [APB_DATA_W-1:0] o_rdata,

    // Settings and state
    output rail_cfg_t                  o_cfg,
    output rail_direct_t               o_direct,
    output logic                       o_commit,
    output rail_state_e                o_state,
    output logic         [VCODE_W-1:0] o_target,
    output logic                       o_slew_done,
    output logic                       o_soft_rising,
    output logic                       o_descending,
    output logic                       o_fault_clear,
    output logic                       o_on,
    output logic                       o_swap_pending,
    output logic                       o_swap_done,

    // Interrupt events
    output logic o_slew_done_rise,
    output logic o_swap_done_rise,
    output logic o_overrun_event,

    // Rail inputs
    input logic                         i_boundary,
    input logic                         i_period_settled,
    input logic                         i_vsample_valid,
    input logic        [   VCODE_W-1:0] i_vsample,
    input logic                         i_rail_current_valid,
    input logic signed [RAIL_CUR_W-1:0] i_rail_current,
    input logic                         i_swap_done,
    input logic        [ OVERRUN_W-1:0] i_overrun_count,
    input logic        [   COUNT_W-1:0] i_active_count,
    input logic        [   COUNT_W-1:0] i_assigned_count,
    input logic        [   COUNT_W-1:0] i_healthy_count,
    input logic        [   COUNT_W-1:0] i_drive_count,
    input prot_state_e                  i_prot_state,
    input logic                         i_restart,
    input logic        [           3:0] i_last_fault,
    input logic        [   RETRY_W-1:0] i_retry_count,
    input logic        [   VCODE_W-1:0] i_window_ov,
    input logic        [   VCODE_W-1:0] i_window_uv
);

  localparam int TELEM_V_W = VCODE_W + 1 + TELEM_FRAC;
  localparam int TELEM_I_W = RAIL_CUR_W + TELEM_FRAC;
  localparam int FRAC_W = TARGET_FRAC;
  localparam int SOFT_DISCHARGED = 64;

  // Register word to and from the shadowed fields
  function automatic logic [APB_DATA_W-1:0] pack_word(input rail_cfg_t cfg,
                                                      input logic [7:0] offset);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    case (offset)
      RREG_PERIOD: word[PERIOD_VALUE_LSB+:PERIOD_VALUE_W] = cfg.period;
      RREG_VTARGET: word[VTARGET_VALUE_LSB+:VTARGET_VALUE_W] = cfg.vtarget;
      RREG_SLEW: word[SLEW_RATE_LSB+:SLEW_RATE_W] = cfg.slew_rate;
      RREG_DROOP: word[DROOP_RLL_LSB+:DROOP_RLL_W] = cfg.droop;
      RREG_DUTY_LIMIT: begin
        word[DUTY_LIMIT_DMIN_LSB+:DUTY_LIMIT_DMIN_W] = cfg.duty_min;
        word[DUTY_LIMIT_DMAX_LSB+:DUTY_LIMIT_DMAX_W] = cfg.duty_max;
      end
      RREG_BOOST: begin
        word[BOOST_THR_LSB+:BOOST_THR_W] = cfg.boost_threshold;
        word[BOOST_SHIFT_LSB+:BOOST_SHIFT_W] = cfg.boost_shift;
        word[BOOST_ENABLE_BIT] = cfg.boost_enable;
      end
      RREG_OV: begin
        word[OV_CODE_LSB+:OV_CODE_W] = cfg.ov_code;
        word[OV_RELEASE_LSB+:OV_RELEASE_W] = cfg.ov_release;
      end
      RREG_UV: begin
        word[UV_CODE_LSB+:UV_CODE_W]   = cfg.uv_code;
        word[UV_COUNT_LSB+:UV_COUNT_W] = cfg.uv_count;
      end
      RREG_PWM_TIMING: begin
        word[PWM_TIMING_MIN_ON_LSB+:PWM_TIMING_MIN_ON_W] = cfg.min_on;
        word[PWM_TIMING_MIN_OFF_LSB+:PWM_TIMING_MIN_OFF_W] = cfg.min_off;
        word[PWM_TIMING_DEAD_LSB+:PWM_TIMING_DEAD_W] = cfg.dead_time;
        word[PWM_TIMING_SKIP_LSB+:PWM_TIMING_SKIP_W] = cfg.skip_threshold;
      end
      RREG_PWM_MODE: word[PWM_MODE_DIODE_EMU_BIT] = cfg.diode_emulation;
      RREG_PHASE_CTRL: begin
        word[PHASE_CTRL_MIN_LSB+:PHASE_CTRL_MIN_W] = cfg.phase_min;
        word[PHASE_CTRL_MAX_LSB+:PHASE_CTRL_MAX_W] = cfg.phase_max;
        word[PHASE_CTRL_DEBOUNCE_LSB+:PHASE_CTRL_DEBOUNCE_W] = cfg.debounce;
        word[PHASE_CTRL_WAKE_LSB+:PHASE_CTRL_WAKE_W] = cfg.wake_time;
        word[PHASE_CTRL_AUTO_BIT] = cfg.auto_phase;
      end
      RREG_PHASE_LEVEL: begin
        word[PHASE_LEVEL_ADD_LSB+:PHASE_LEVEL_ADD_W]   = cfg.add_level;
        word[PHASE_LEVEL_SHED_LSB+:PHASE_LEVEL_SHED_W] = cfg.shed_level;
      end
      RREG_FAST_ADD: begin
        word[FAST_ADD_LEVEL_LSB+:FAST_ADD_LEVEL_W] = cfg.fast_level;
        word[FAST_ADD_HOLD_LSB+:FAST_ADD_HOLD_W]   = cfg.fast_hold;
      end
      RREG_FEEDFORWARD: word[FEEDFORWARD_VIN_GAIN_LSB+:FEEDFORWARD_VIN_GAIN_W] = cfg.vin_gain;
      RREG_SHARE: begin
        word[SHARE_KP_LSB+:SHARE_KP_W] = cfg.share_kp;
        word[SHARE_KI_LSB+:SHARE_KI_W] = cfg.share_ki;
        word[SHARE_BOUND_LSB+:SHARE_BOUND_W] = cfg.share_bound;
        word[SHARE_ENABLE_BIT] = cfg.share_enable;
        word[SHARE_WEIGHT_ENABLE_BIT] = cfg.weight_enable;
      end
      RREG_BANK: word[BANK_SELECT_BIT] = cfg.bank_select;
      RREG_VTRIM: begin
        word[VTRIM_OFFSET_LSB+:VTRIM_OFFSET_W] = cfg.voffset;
        word[VTRIM_GAIN_LSB+:VTRIM_GAIN_W] = cfg.vgain;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic rail_cfg_t unpack_word(input rail_cfg_t cfg, input logic [7:0] offset,
                                            input logic [APB_DATA_W-1:0] word);
    rail_cfg_t result;
    result = cfg;
    case (offset)
      RREG_PERIOD: result.period = word[PERIOD_VALUE_LSB+:PERIOD_VALUE_W];
      RREG_VTARGET: result.vtarget = word[VTARGET_VALUE_LSB+:VTARGET_VALUE_W];
      RREG_SLEW: result.slew_rate = word[SLEW_RATE_LSB+:SLEW_RATE_W];
      RREG_DROOP: result.droop = word[DROOP_RLL_LSB+:DROOP_RLL_W];
      RREG_DUTY_LIMIT: begin
        result.duty_min = word[DUTY_LIMIT_DMIN_LSB+:DUTY_LIMIT_DMIN_W];
        result.duty_max = word[DUTY_LIMIT_DMAX_LSB+:DUTY_LIMIT_DMAX_W];
      end
      RREG_BOOST: begin
        result.boost_threshold = word[BOOST_THR_LSB+:BOOST_THR_W];
        result.boost_shift = word[BOOST_SHIFT_LSB+:BOOST_SHIFT_W];
        result.boost_enable = word[BOOST_ENABLE_BIT];
      end
      RREG_OV: begin
        result.ov_code = word[OV_CODE_LSB+:OV_CODE_W];
        result.ov_release = word[OV_RELEASE_LSB+:OV_RELEASE_W];
      end
      RREG_UV: begin
        result.uv_code  = word[UV_CODE_LSB+:UV_CODE_W];
        result.uv_count = word[UV_COUNT_LSB+:UV_COUNT_W];
      end
      RREG_PWM_TIMING: begin
        result.min_on = word[PWM_TIMING_MIN_ON_LSB+:PWM_TIMING_MIN_ON_W];
        result.min_off = word[PWM_TIMING_MIN_OFF_LSB+:PWM_TIMING_MIN_OFF_W];
        result.dead_time = word[PWM_TIMING_DEAD_LSB+:PWM_TIMING_DEAD_W];
        result.skip_threshold = word[PWM_TIMING_SKIP_LSB+:PWM_TIMING_SKIP_W];
      end
      RREG_PWM_MODE: result.diode_emulation = word[PWM_MODE_DIODE_EMU_BIT];
      RREG_PHASE_CTRL: begin
        result.phase_min  = word[PHASE_CTRL_MIN_LSB+:PHASE_CTRL_MIN_W];
        result.phase_max  = word[PHASE_CTRL_MAX_LSB+:PHASE_CTRL_MAX_W];
        result.debounce   = word[PHASE_CTRL_DEBOUNCE_LSB+:PHASE_CTRL_DEBOUNCE_W];
        result.wake_time  = word[PHASE_CTRL_WAKE_LSB+:PHASE_CTRL_WAKE_W];
        result.auto_phase = word[PHASE_CTRL_AUTO_BIT];
      end
      RREG_PHASE_LEVEL: begin
        result.add_level  = word[PHASE_LEVEL_ADD_LSB+:PHASE_LEVEL_ADD_W];
        result.shed_level = word[PHASE_LEVEL_SHED_LSB+:PHASE_LEVEL_SHED_W];
      end
      RREG_FAST_ADD: begin
        result.fast_level = word[FAST_ADD_LEVEL_LSB+:FAST_ADD_LEVEL_W];
        result.fast_hold  = word[FAST_ADD_HOLD_LSB+:FAST_ADD_HOLD_W];
      end
      RREG_FEEDFORWARD: result.vin_gain = word[FEEDFORWARD_VIN_GAIN_LSB+:FEEDFORWARD_VIN_GAIN_W];
      RREG_SHARE: begin
        result.share_kp = word[SHARE_KP_LSB+:SHARE_KP_W];
        result.share_ki = word[SHARE_KI_LSB+:SHARE_KI_W];
        result.share_bound = word[SHARE_BOUND_LSB+:SHARE_BOUND_W];
        result.share_enable = word[SHARE_ENABLE_BIT];
        result.weight_enable = word[SHARE_WEIGHT_ENABLE_BIT];
      end
      RREG_BANK: result.bank_select = word[BANK_SELECT_BIT];
      RREG_VTRIM: begin
        result.voffset = word[VTRIM_OFFSET_LSB+:VTRIM_OFFSET_W];
        result.vgain   = word[VTRIM_GAIN_LSB+:VTRIM_GAIN_W];
      end
      default: ;
    endcase
    return result;
  endfunction

  // Reset copy, built from the reset words of the register map
  function automatic rail_cfg_t reset_cfg();
    rail_cfg_t cfg;
    cfg = '0;
    cfg = unpack_word(cfg, RREG_PERIOD, RST_PERIOD);
    cfg = unpack_word(cfg, RREG_DUTY_LIMIT, RST_DUTY_LIMIT);
    cfg = unpack_word(cfg, RREG_OV, RST_OV);
    cfg = unpack_word(cfg, RREG_PWM_TIMING, RST_PWM_TIMING);
    cfg = unpack_word(cfg, RREG_PHASE_CTRL, RST_PHASE_CTRL);
    cfg = unpack_word(cfg, RREG_VTRIM, RST_VTRIM);
    return cfg;
  endfunction

  function automatic logic is_shadowed(input logic [7:0] offset);
    return ((offset >= RREG_PERIOD) && (offset <= RREG_VTRIM)) || (offset == RREG_FAST_ADD)
        || (offset == RREG_FEEDFORWARD);
  endfunction

  function automatic logic [APB_DATA_W-1:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  localparam rail_cfg_t CFG_RESET = reset_cfg();

  // Registers
  logic                             en_r;
  logic                             latch_r;
  logic        [VADC_TIMEOUT_W-1:0] vadc_timeout_r;
  logic        [      HICCUP_W-1:0] hiccup_time_r;
  logic        [       RETRY_W-1:0] retry_limit_r;
  logic        [ TELEM_SHIFT_W-1:0] telem_shift_r;
  rail_cfg_t                        shadow_r;
  rail_cfg_t                        active_r;
  logic                             pending_r;
  logic                             commit_r;
  rail_state_e                      state_r;
  logic        [      TARGET_W-1:0] slew_r;
  logic                             waiting_r;
  logic                             slew_done_r;
  logic                             slew_done;
  logic                             fault_clear_r;
  logic                             slew_done_q;
  logic                             swap_done;
  logic                             swap_done_q;
  logic                             last_bank_r;
  logic        [     OVERRUN_W-1:0] overrun_q;

  // Second-cycle write decode
  logic                             write_ctrl;
  logic                             write_shadow;
  logic                             write_direct;
  logic        [    APB_DATA_W-1:0] mask;
  logic        [    APB_DATA_W-1:0] merged;
  logic        [    APB_DATA_W-1:0] direct_word;
  logic                             en_nxt;
  logic                             commit_request;
  logic                             pending_seen_r;
  logic                             period_change;
  logic                             commit_at_boundary;
  logic                             commit_go;
  rail_state_e                      state_nxt;
  logic                             running;
  logic                             running_nxt;

  // First-cycle checks
  logic        [      PERIOD_W-1:0] check_mask;
  logic        [      PERIOD_W-1:0] check_period;
  logic                             refuse_pending;
  logic                             refuse_period;
  logic                             refuse_enable;

  // Refusals of this rail
  assign check_mask = PERIOD_W'({{8{i_check_strb[1]}}, {8{i_check_strb[0]}}});
  assign check_period = (i_check_wdata & check_mask) | (shadow_r.period & ~check_mask);
  assign refuse_pending = pending_r && is_shadowed(i_check_offset);
  assign refuse_period = (i_check_offset == RREG_PERIOD)
      && ((check_period < PERIOD_W'(PERIOD_MIN)) || (check_period > PERIOD_W'(PERIOD_MAX)));
  assign refuse_enable = (i_check_offset == RREG_CTRL) && i_check_strb[0]
      && i_check_wdata[CTRL_EN_BIT] && !en_r && !i_has_healthy;
  assign o_refuse = i_check && (refuse_pending || refuse_period || refuse_enable);

  // Write decode
  assign write_ctrl = i_write && (i_offset == RREG_CTRL);
  assign write_shadow = i_write && is_shadowed(i_offset);
  assign write_direct = i_write
      && ((i_offset == RREG_VADC_TIMEOUT) || (i_offset == RREG_HICCUP)
          || (i_offset == RREG_TELEM_CFG));
  assign mask = byte_mask(i_strb);
  assign merged = (i_wdata & mask) | (pack_word(shadow_r, i_offset) & ~mask);

  assign en_nxt = (write_ctrl && i_strb[0]) ? i_wdata[CTRL_EN_BIT] : en_r;
  assign commit_request = write_ctrl && i_strb[1] && i_wdata[CTRL_COMMIT_BIT] && !pending_seen_r;

  // Commit condition. A request to an off rail, or one that is pending when EN is cleared,
  // moves on the edge of the write itself, so EN and COMMIT written together soft-start the rail
  // with the new settings. A boundary in the request cycle does not count.
  assign period_change = (shadow_r.period != active_r.period);
  assign commit_at_boundary = i_boundary && (!period_change || i_period_settled);
  assign commit_go = (pending_r && (!en_nxt || commit_at_boundary))
      || (commit_request && ((state_r == RAIL_OFF) || !en_nxt));

  // Control and unshadowed registers
  always_comb begin
    direct_word = '0;
    case (i_offset)
      RREG_VADC_TIMEOUT: direct_word[VADC_TIMEOUT_VALUE_LSB+:VADC_TIMEOUT_VALUE_W] = vadc_timeout_r;
      RREG_HICCUP: begin
        direct_word[HICCUP_TIME_LSB+:HICCUP_TIME_W]   = hiccup_time_r;
        direct_word[HICCUP_RETRY_LSB+:HICCUP_RETRY_W] = retry_limit_r;
      end
      RREG_TELEM_CFG: direct_word[TELEM_CFG_SHIFT_LSB+:TELEM_CFG_SHIFT_W] = telem_shift_r;
      default: direct_word = '0;
    endcase
    direct_word = (i_wdata & mask) | (direct_word & ~mask);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= 1'b0;
      latch_r <= 1'b0;
      vadc_timeout_r <= RST_VADC_TIMEOUT[VADC_TIMEOUT_VALUE_LSB+:VADC_TIMEOUT_VALUE_W];
      hiccup_time_r <= RST_HICCUP[HICCUP_TIME_LSB+:HICCUP_TIME_W];
      retry_limit_r <= RST_HICCUP[HICCUP_RETRY_LSB+:HICCUP_RETRY_W];
      telem_shift_r <= RST_TELEM_CFG[TELEM_CFG_SHIFT_LSB+:TELEM_CFG_SHIFT_W];
      fault_clear_r <= 1'b0;
    end else begin
      en_r <= en_nxt;
      if (write_ctrl && i_strb[0]) begin
        latch_r <= i_wdata[CTRL_LATCH_MODE_BIT];
      end
      if (write_direct && (i_offset == RREG_VADC_TIMEOUT)) begin
        vadc_timeout_r <= direct_word[VADC_TIMEOUT_VALUE_LSB+:VADC_TIMEOUT_VALUE_W];
      end
      if (write_direct && (i_offset == RREG_HICCUP)) begin
        hiccup_time_r <= direct_word[HICCUP_TIME_LSB+:HICCUP_TIME_W];
        retry_limit_r <= direct_word[HICCUP_RETRY_LSB+:HICCUP_RETRY_W];
      end
      if (write_direct && (i_offset == RREG_TELEM_CFG)) begin
        telem_shift_r <= direct_word[TELEM_CFG_SHIFT_LSB+:TELEM_CFG_SHIFT_W];
      end
      fault_clear_r <= write_ctrl && i_strb[1] && i_wdata[CTRL_FAULT_CLEAR_BIT];
    end
  end

  // Shadow, active copy and commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r       <= CFG_RESET;
      active_r       <= CFG_RESET;
      pending_r      <= 1'b0;
      pending_seen_r <= 1'b0;
      commit_r       <= 1'b0;
    end else begin
      // A COMMIT write judges a pending commit in its first access cycle, like every refusal,
      // so one that lands as the pending commit moves does not start another
      if (i_check) begin
        pending_seen_r <= pending_r;
      end
      if (write_shadow) begin
        shadow_r <= unpack_word(shadow_r, i_offset, merged);
      end
      if (commit_go) begin
        active_r  <= shadow_r;
        pending_r <= 1'b0;
      end else if (commit_request) begin
        pending_r <= 1'b1;
      end
      commit_r <= commit_go;
    end
  end

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    if (!en_nxt) begin
      state_nxt = RAIL_OFF;
    end else begin
      case (state_r)
        RAIL_OFF: state_nxt = RAIL_SOFT_START;
        RAIL_SOFT_START: begin
          // The register differs from slew_done only in the hand-over cycle, which is part of
          // the wait, so it serves here and keeps the sample off this path
          if (i_prot_state != PROT_NORMAL) begin
            state_nxt = RAIL_FAULT;
          end else if (slew_done_r && !waiting_r) begin
            state_nxt = RAIL_RUN;
          end
        end
        RAIL_RUN: begin
          if (i_prot_state != PROT_NORMAL) begin
            state_nxt = RAIL_FAULT;
          end
        end
        RAIL_FAULT: begin
          if (i_restart || (i_prot_state == PROT_NORMAL)) begin
            state_nxt = RAIL_SOFT_START;
          end
        end
        default:  state_nxt = RAIL_OFF;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RAIL_OFF;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Slew accumulator
  localparam int HELD = 0;
  localparam int LOADED = 1;
  localparam int NUM_BASES = 2;

  logic [NUM_BASES-1:0][TARGET_W-1:0] step_base;
  logic [  VCODE_W-1:0]               goal;
  logic [  VCODE_W-1:0]               goal_nxt;
  logic [   FRAC_W-1:0]               rate;
  logic [  VCODE_W-1:0]               slew_int;
  logic                               target_below;
  logic [ TARGET_W-1:0]               slew_nxt;
  logic                               slew_done_nxt;
  logic                               load;
  logic                               waiting_nxt;
  logic                               taken;
  logic                               released_r;
  logic                               released_nxt;

  assign running = (state_r == RAIL_SOFT_START) || (state_r == RAIL_RUN);
  assign running_nxt = (state_nxt == RAIL_SOFT_START) || (state_nxt == RAIL_RUN);

  // Soft start waits at zero for its first sample. The sample is loaded under the same condition
  // as the compensator takes it, and it bypasses the register in its hand-over cycle, so the
  // compensator forms that sample's error against the loaded target. The wait is only ever set
  // in soft start, so the load needs no state decode.
  assign load = waiting_r && i_vsample_valid && (i_prot_state == PROT_NORMAL);
  assign waiting_nxt = (state_nxt == RAIL_SOFT_START)
      && ((state_r != RAIL_SOFT_START) || (waiting_r && !load));

  assign goal = active_r.vtarget;
  assign goal_nxt = commit_go ? shadow_r.vtarget : active_r.vtarget;
  assign rate = active_r.slew_rate;

  // We step from the register and from the sample side by side and pick one at the end. With
  // the bypass mux ahead of the adders, the protection state's decode sat in series with the
  // carry chain and missed setup at the slow corner.
  assign step_base[HELD] = slew_r;
  assign step_base[LOADED] = {i_vsample, FRAC_W'(0)};

  for (genvar b = 0; b < NUM_BASES; b++) begin : g_step
    logic [ VCODE_W-1:0] base_int;
    logic [  FRAC_W-1:0] base_frac;
    logic [ VCODE_W-1:0] base_int_inc;
    logic [    FRAC_W:0] frac_sum;
    logic [TARGET_W-1:0] step_up;
    logic [TARGET_W-1:0] step_down;
    logic                below;
    logic                above;
    logic                reach_up;
    logic                reach_down;
    logic                hit_up;
    logic                hit_down;
    logic [TARGET_W-1:0] value;
    logic                done;

    assign base_int = step_base[b][TARGET_W-1:FRAC_W];
    assign base_frac = step_base[b][FRAC_W-1:0];
    assign base_int_inc = base_int + VCODE_W'(1);
    assign frac_sum = {1'b0, base_frac} + {1'b0, rate};
    assign step_up = step_base[b] + TARGET_W'(rate);
    assign step_down = step_base[b] - TARGET_W'(rate);
    assign below = (base_int < goal);
    assign above = (base_int > goal) || ((base_int == goal) && (base_frac != '0));

    // Reaching the goal is decided from the fraction carry and an integer compare, both in
    // parallel with the step adders, to keep one carry chain per cycle.
    assign reach_up = frac_sum[FRAC_W] && (base_int_inc == goal);
    assign reach_down = (base_int == goal) && (base_frac <= rate);

    // A step that lands exactly on a goal that a commit changes in the same edge
    assign hit_up = (frac_sum[FRAC_W-1:0] == '0)
        && (frac_sum[FRAC_W] ? (base_int_inc == goal_nxt) : (base_int == goal_nxt));
    assign hit_down = (base_frac == rate) && (base_int == goal_nxt);

    always_comb begin
      if ((rate == '0) || !(below || above) || (below && reach_up) || (above && reach_down)) begin
        value = {goal, FRAC_W'(0)};
        done  = (goal_nxt == goal);
      end else if (below) begin
        value = step_up;
        done  = hit_up;
      end else begin
        value = step_down;
        done  = hit_down;
      end
    end
  end

  assign slew_int = load ? i_vsample : slew_r[TARGET_W-1:FRAC_W];
  assign target_below = load ? g_step[LOADED].below : g_step[HELD].below;

  always_comb begin
    if (!running || !running_nxt || (waiting_r && !load)) begin
      slew_nxt = '0;
      slew_done_nxt = (goal_nxt == '0);
    end else if (load) begin
      slew_nxt = g_step[LOADED].value;
      slew_done_nxt = g_step[LOADED].done;
    end else begin
      slew_nxt = g_step[HELD].value;
      slew_done_nxt = g_step[HELD].done;
    end
  end

  // A sample at or below SOFT_DISCHARGED finds no charge to keep, so the low side is released for
  // the rest of the soft start.
  assign taken = i_vsample_valid && (state_r == RAIL_SOFT_START) && (i_prot_state == PROT_NORMAL);

  always_comb begin
    released_nxt = released_r || (taken && (i_vsample <= VCODE_W'(SOFT_DISCHARGED)));
    if (state_nxt != RAIL_SOFT_START) begin
      released_nxt = 1'b0;
    end
  end

  // Descent from a pre-charge above the target. The first sample of a soft start decides it in
  // its hand-over cycle against the VTARGET of that cycle, and a later sample at or below VTARGET
  // ends it, in run as well.
  logic accepting;
  logic sample_taken;
  logic sample_above;
  logic descending_r;
  logic descending_nxt;

  assign accepting = running && (i_prot_state == PROT_NORMAL);
  assign sample_taken = i_vsample_valid && accepting;
  assign sample_above = (i_vsample > goal);

  always_comb begin
    descending_nxt = descending_r;
    if (load) begin
      descending_nxt = sample_above;
    end else if (sample_taken && !sample_above) begin
      descending_nxt = 1'b0;
    end
    // A rail that stops accepting samples leaves soft start and run at the next edge, so the
    // next state alone clears the level in every cycle without acceptance
    if (!running_nxt) begin
      descending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      descending_r <= 1'b0;
    end else begin
      descending_r <= descending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_r <= '0;
      slew_done_r <= RST_STATUS[STATUS_SLEW_DONE_BIT];
      waiting_r <= 1'b0;
      released_r <= 1'b0;
    end else begin
      slew_r <= slew_nxt;
      slew_done_r <= slew_done_nxt;
      waiting_r <= waiting_nxt;
      released_r <= released_nxt;
    end
  end

  // Slew done against the target of this cycle, which in the hand-over cycle is the loaded sample
  assign slew_done = load ? (i_vsample == goal) : slew_done_r;

  // No sinking while the soft start ramp rises from a charged output. A preset duty matches the
  // output, so with a legal VIN_GAIN the phases switch synchronously from their first pulse.
  logic preset_on;

  assign preset_on = (preset_gain(active_r.vin_gain) != '0);
  assign o_soft_rising = (state_r == RAIL_SOFT_START) && ((waiting_r && !load) || target_below)
      && !released_r && !preset_on;
  assign o_descending = descending_r;

  // Telemetry averages
  // The voltage average is never negative, so its sign bit goes unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [TELEM_V_W-1:0] telem_v;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [TELEM_I_W-1:0] telem_i;
  logic                        telem_clear;

  assign telem_clear = (state_r == RAIL_OFF);

  nvr_ctrl_ema #(
      .IN_W(VCODE_W + 1)
  ) u_telem_v (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (telem_clear),
      .i_shift  (telem_shift_r),
      .i_valid  (i_vsample_valid),
      .i_value  ({1'b0, i_vsample}),
      .o_average(telem_v)
  );

  nvr_ctrl_ema #(
      .IN_W(RAIL_CUR_W)
  ) u_telem_i (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (telem_clear),
      .i_shift  (telem_shift_r),
      .i_valid  (i_rail_current_valid),
      .i_value  (i_rail_current),
      .o_average(telem_i)
  );

  // Swap done as software sees it. The compensator registers its flag against the bank of the
  // cycle before, so we hold it low while a bank change waits for its commit and in the cycle
  // after the active bank changes.
  assign swap_done = i_swap_done && !o_swap_pending && (last_bank_r == active_r.bank_select);

  // Interrupt events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_done_q <= RST_STATUS[STATUS_SLEW_DONE_BIT];
      swap_done_q <= RST_STATUS[STATUS_SWAP_DONE_BIT];
      last_bank_r <= CFG_RESET.bank_select;
      overrun_q   <= '0;
    end else begin
      slew_done_q <= slew_done;
      swap_done_q <= swap_done;
      last_bank_r <= active_r.bank_select;
      overrun_q   <= i_overrun_count;
    end
  end

  assign o_slew_done_rise = slew_done && !slew_done_q;
  assign o_swap_done_rise = swap_done && !swap_done_q;
  assign o_overrun_event  = (i_overrun_count != overrun_q);

  // Read mux
  logic [APB_DATA_W-1:0] word;

  always_comb begin
    word = '0;
    case (i_offset)
      RREG_CTRL: begin
        word[CTRL_EN_BIT] = en_r;
        word[CTRL_LATCH_MODE_BIT] = latch_r;
        word[CTRL_COMMIT_BIT] = pending_r;
      end
      RREG_STATUS: begin
        word[STATUS_STATE_LSB+:STATUS_STATE_W] = state_r;
        word[STATUS_PROT_LSB+:STATUS_PROT_W] = i_prot_state;
        word[STATUS_COMMIT_PENDING_BIT] = pending_r;
        word[STATUS_SLEW_DONE_BIT] = slew_done;
        word[STATUS_SWAP_DONE_BIT] = swap_done;
        word[STATUS_ACTIVE_BANK_BIT] = active_r.bank_select;
        word[STATUS_ACTIVE_COUNT_LSB+:STATUS_ACTIVE_COUNT_W] = i_active_count;
        word[STATUS_ASSIGNED_COUNT_LSB+:STATUS_ASSIGNED_COUNT_W] = i_assigned_count;
        word[STATUS_HEALTHY_COUNT_LSB+:STATUS_HEALTHY_COUNT_W] = i_healthy_count;
        word[STATUS_DRIVE_COUNT_LSB+:STATUS_DRIVE_COUNT_W] = i_drive_count;
      end
      RREG_VADC_TIMEOUT: word[VADC_TIMEOUT_VALUE_LSB+:VADC_TIMEOUT_VALUE_W] = vadc_timeout_r;
      RREG_HICCUP: begin
        word[HICCUP_TIME_LSB+:HICCUP_TIME_W]   = hiccup_time_r;
        word[HICCUP_RETRY_LSB+:HICCUP_RETRY_W] = retry_limit_r;
      end
      RREG_TELEM_CFG: word[TELEM_CFG_SHIFT_LSB+:TELEM_CFG_SHIFT_W] = telem_shift_r;
      RREG_TELEM_V: word[TELEM_V_VALUE_LSB+:TELEM_V_VALUE_W] = telem_v[TELEM_V_VALUE_W-1:0];
      RREG_TELEM_I: word[TELEM_I_VALUE_LSB+:TELEM_I_VALUE_W] = telem_i;
      RREG_SLEW_VALUE: word[SLEW_VALUE_TARGET_LSB+:SLEW_VALUE_TARGET_W] = slew_int;
      RREG_OVERRUN: word[OVERRUN_COUNT_LSB+:OVERRUN_COUNT_W] = i_overrun_count;
      RREG_FAULT_STATUS: begin
        word[FAULT_STATUS_CODE_LSB+:FAULT_STATUS_CODE_W] = i_last_fault;
        word[FAULT_STATUS_RETRIES_LSB+:FAULT_STATUS_RETRIES_W] = i_retry_count;
      end
      RREG_WINDOW: begin
        word[WINDOW_OV_LSB+:WINDOW_OV_W] = i_window_ov;
        word[WINDOW_UV_LSB+:WINDOW_UV_W] = i_window_uv;
      end
      default: word = pack_word(shadow_r, i_offset);
    endcase
  end

  assign o_rdata = i_peek ? word : '0;

  // Outputs
  assign o_cfg = active_r;
  assign o_direct.enable = en_r;
  assign o_direct.latch_mode = latch_r;
  assign o_direct.vadc_timeout = vadc_timeout_r;
  assign o_direct.hiccup_time = hiccup_time_r;
  assign o_direct.retry_limit = retry_limit_r;
  assign o_direct.telem_shift = telem_shift_r;
  assign o_commit = commit_r;
  assign o_state = state_r;
  assign o_target = slew_int;
  assign o_slew_done = slew_done;
  assign o_fault_clear = fault_clear_r;
  assign o_on = (state_r != RAIL_OFF);
  assign o_swap_pending = pending_r && (shadow_r.bank_select != active_r.bank_select);
  assign o_swap_done = swap_done;

`ifndef SYNTHESIS
  // Commit moves every active field in one cycle
  a_commit_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (active_r != $past(
      active_r
  )) |-> commit_r);

  // No shadow write while a commit is pending
  a_shadow_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && pending_r
  ) |-> (shadow_r == $past(
      shadow_r
  )));

  // Shadow changes only through an accepted write
  a_shadow_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (shadow_r != $past(
      shadow_r
  )) |-> $past(
      write_shadow
  ));

  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r |-> !pending_r);

  a_state_follows_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == RAIL_OFF) == !en_r);

  a_slew_done_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slew_done_r == (slew_r == {active_r.vtarget, FRAC_W'(0)}));

  // In the hand-over cycle slew done compares the loaded sample
  a_slew_done_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> (o_slew_done == (o_target == active_r.vtarget)));

  a_slew_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running |-> (slew_r == '0));

  // The wait for the first sample holds the target at zero, only in soft start
  a_wait_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r |-> (slew_r == '0) && (state_r == RAIL_SOFT_START));

  // The loaded sample is the target the compensator sees
  a_load_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> (o_target == i_vsample));

  // A release lives only in soft start, holds to its end and ends the hold-off
  a_release_soft_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != RAIL_SOFT_START) |-> !released_r);

  a_release_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && released_r && (state_nxt == RAIL_SOFT_START)
  ) |-> released_r);

  a_released_not_rising :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) released_r |-> !o_soft_rising);

  // No hold-off with the preset on
  a_preset_not_rising :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (active_r.vin_gain >= VIN_GAIN_W'(VIN_GAIN_MIN))
      && (active_r.vin_gain <= VIN_GAIN_W'(VIN_GAIN_MAX)) |-> !o_soft_rising);

  // A commit copies the whole shadow in one edge, FAST_ADD included
  a_commit_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && commit_r |-> (active_r == $past(
      shadow_r
  )));

  a_period_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (shadow_r.period >= PERIOD_W'(PERIOD_MIN)) && (shadow_r.period <= PERIOD_W'(PERIOD_MAX)));
  // Swap done stays low from a bank change request until the old bank is free
  a_swap_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap_pending |-> !swap_done);

  a_swap_done_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (active_r.bank_select != $past(
      active_r.bank_select
  )) |-> !swap_done);

  // Descending only in soft start and run, and low after any cycle without accepted samples
  a_descending_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) descending_r |-> running);

  a_descending_accepting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accepting |=> !descending_r);

  // Rises only from the first sample of a soft start
  a_descending_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && !descending_r
  ) && descending_r |-> $past(
      load && sample_above && (state_r == RAIL_SOFT_START)
  ));

  // A descent keeps the target at or above VTARGET, so the rail is not rising with it unless a
  // commit has moved VTARGET since the first sample
  logic goal_moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      goal_moved_r <= 1'b0;
    end else begin
      goal_moved_r <= (goal_moved_r && !load) || (goal_nxt != goal);
    end
  end

  a_descending_not_rising :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load && sample_above) || (descending_r && !goal_moved_r) |-> !o_soft_rising);
`endif

endmodule
