// One rail of the compensator: sample hold, product sequence, accumulation, clamps and on-time
//
// An accepted sample starts an update as soon as the rail is free and otherwise waits in a
// one-deep hold. The update scales the error by the gain of its driving count in three stages,
// issues b0 e'[n] in the next own MAC slot and then the six terms of the next partial sum, one per
// own slot. Products come back tagged and are added in issue order, b0 e'[n] into the output and
// the rest into the next partial. The output goes through the history clamp, boost and duty clamp
// and reaches the trace together with its on-time. The first sample of a soft start also presets
// the first partial and the output history to clamp((v * VIN_GAIN) >> 12) << 14, formed in a
// small multiplier of the rail's own. After a change of gain the history clamp gets a headroom
// below DMIN, while the duty keeps the clamp at DMIN.
module nvr_comp_rail
  import nvr_pkg::*;
  import nvr_comp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_own_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the compensator's fields of the rail settings are read.
    input  rail_cfg_t                    i_rail_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  coef_bank_t  [           1:0] i_coef,
    input  rail_state_e                  i_rail_state,
    input  prot_state_e                  i_prot_state,
    input  logic        [   VCODE_W-1:0] i_target,
    input  logic                         i_vsample_valid,
    input  logic        [   VCODE_W-1:0] i_vsample,
    input  logic        [   COUNT_W-1:0] i_drive_count,
    input  logic                         i_rail_current_valid,
    input  logic signed [RAIL_CUR_W-1:0] i_rail_current,
    output logic                         o_issue_valid,
    output mac_op_e                      o_issue_op,
    output coef_t                        o_issue_coef,
    output logic signed [     ACC_W-1:0] o_issue_operand,
    output logic                         o_flush,
    input  logic                         i_product_valid,
    input  mac_op_e                      i_product_op,
    input  logic signed [     ACC_W-1:0] i_product,
    output logic                         o_error_valid,
    output logic signed [     ERR_W-1:0] o_error,
    output logic                         o_duty_valid,
    output logic        [    DUTY_W-1:0] o_duty,
    output logic        [  ONTIME_W-1:0] o_ontime,
    output logic        [           1:0] o_bank_in_use,
    output logic                         o_swap_done,
    output logic        [ OVERRUN_W-1:0] o_overrun_count
);

  localparam int ERR_CALC_W = ERR_W + 2;
  localparam int MAG_W = ERR_W + 1;
  localparam int SHIFTED_W = MAG_W + (1 << BOOST_SHIFT_W) - 1;
  localparam int DUTY_SUM_W = BOOST_W + 1;
  localparam logic signed [ERR_W-1:0] ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};

  // Acceptance
  logic accept;
  logic accept_r;

  assign accept  = ((i_rail_state == RAIL_SOFT_START) || (i_rail_state == RAIL_RUN))
                && (i_prot_state == PROT_NORMAL);
  assign o_flush = !accept;

  // Droop
  logic [VCODE_W-1:0] droop;

  nvr_comp_droop u_droop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (!accept),
      .i_current_valid(i_rail_current_valid),
      .i_current      (i_rail_current),
      .i_load_line    (i_rail_cfg.droop),
      .o_droop        (droop)
  );

  // Error, latched with the gain and the settings it will be computed with
  logic signed  [ERR_CALC_W-1:0] error_calc;
  logic                          error_fits;
  logic         [    GAIN_W-1:0] gain;
  comp_sample_t                  sample;

  nvr_comp_gain_table u_gain_table (
      .i_count(i_drive_count),
      .o_gain (gain)
  );

  assign error_calc = ERR_CALC_W'(i_target) - ERR_CALC_W'(droop) - ERR_CALC_W'(i_vsample);

  assign error_fits = (&error_calc[ERR_CALC_W-1:ERR_W-1]) || !(|error_calc[ERR_CALC_W-1:ERR_W-1]);

  always_comb begin
    sample.gain            = gain;
    sample.duty_min        = i_rail_cfg.duty_min;
    sample.duty_max        = i_rail_cfg.duty_max;
    sample.boost_enable    = i_rail_cfg.boost_enable;
    sample.boost_threshold = i_rail_cfg.boost_threshold;
    sample.boost_shift     = i_rail_cfg.boost_shift;
    if (!error_fits) begin
      sample.error = error_calc[ERR_CALC_W-1] ? ERR_MIN : ERR_MAX;
    end else begin
      sample.error = error_calc[ERR_W-1:0];
    end
  end

  // Raw error of every accepted sample
  logic                    error_valid_r;
  logic signed [ERR_W-1:0] error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r <= 1'b0;
      error_r       <= '0;
    end else begin
      error_valid_r <= i_vsample_valid && accept;
      if (i_vsample_valid && accept) begin
        error_r <= sample.error;
      end
    end
  end

  assign o_error_valid = error_valid_r;
  assign o_error       = error_r;

  // Hold and update start
  logic                      sample_in;
  logic                      active_r;
  logic         [STEP_W-1:0] step_r;
  logic                      hold_valid_r;
  comp_sample_t              hold_r;
  logic                      start;
  comp_sample_t              start_sample;
  logic                      overrun;
  logic                      active_nxt;
  logic         [STEP_W-1:0] step_nxt;
  logic                      hold_valid_nxt;
  comp_sample_t              hold_nxt;

  assign sample_in    = i_vsample_valid && accept;
  assign start        = accept && !active_r && (hold_valid_r || sample_in);
  assign start_sample = hold_valid_r ? hold_r : sample;
  assign overrun      = sample_in && hold_valid_r && active_r;

  always_comb begin
    hold_valid_nxt = hold_valid_r;
    hold_nxt       = hold_r;
    if (!accept) begin
      hold_valid_nxt = 1'b0;
      hold_nxt       = '0;
    end else if (sample_in && (hold_valid_r || active_r)) begin
      hold_valid_nxt = 1'b1;
      hold_nxt       = sample;
    end else if (start) begin
      hold_valid_nxt = 1'b0;
    end
  end

  // Issue sequence, one product every other cycle from the b0 issue. Step 0 waits for the first
  // own slot after the start.
  always_comb begin
    active_nxt = active_r;
    step_nxt   = step_r;
    if (!accept) begin
      active_nxt = 1'b0;
      step_nxt   = '0;
    end else if (start) begin
      active_nxt = 1'b1;
      step_nxt   = '0;
    end else if (active_r) begin
      if (step_r == STEP_W'(LAST_ISSUE_STEP)) begin
        active_nxt = 1'b0;
        step_nxt   = '0;
      end else if ((step_r != '0) || i_own_slot) begin
        step_nxt = step_r + STEP_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r     <= 1'b0;
      active_r     <= 1'b0;
      step_r       <= '0;
      hold_valid_r <= 1'b0;
      hold_r       <= '0;
    end else begin
      accept_r     <= accept;
      active_r     <= active_nxt;
      step_r       <= step_nxt;
      hold_valid_r <= hold_valid_nxt;
      hold_r       <= hold_nxt;
    end
  end

  // Banks, the pending partial's bank follows the active bank until soft start begins
  logic         pend_bank_r;
  logic         cur_bank_r;
  logic         pend_bank_now;
  logic         pend_bank_nxt;
  logic         cur_bank_nxt;
  logic         inflight_r;
  logic         inflight_nxt;
  comp_sample_t cur_r;
  comp_sample_t cur_nxt;

  assign pend_bank_now = accept_r ? pend_bank_r : i_rail_cfg.bank_select;

  always_comb begin
    pend_bank_nxt = pend_bank_now;
    cur_bank_nxt  = cur_bank_r;
    inflight_nxt  = inflight_r;
    cur_nxt       = cur_r;
    if (!accept) begin
      pend_bank_nxt = i_rail_cfg.bank_select;
      cur_bank_nxt  = i_rail_cfg.bank_select;
      inflight_nxt  = 1'b0;
      cur_nxt       = '0;
    end else if (start) begin
      pend_bank_nxt = i_rail_cfg.bank_select;
      cur_bank_nxt  = pend_bank_now;
      inflight_nxt  = 1'b1;
      cur_nxt       = start_sample;
    end else if (o_duty_valid) begin
      inflight_nxt = 1'b0;
    end
  end

  // Error normalization from the start, held until the next start
  logic                    scaled_valid;
  logic signed [ERR_W-1:0] scaled_error;

  nvr_comp_gain u_gain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(!accept),
      .i_valid(start),
      .i_error(start_sample.error),
      .i_gain (start_sample.gain),
      .o_valid(scaled_valid),
      .o_error(scaled_error)
  );

  logic shift_history;

  // Soft-start preset
  //
  // The first start after the rail begins accepting samples is the first sample of the soft
  // start, never a held one. Its 12 by 16 multiply, clamp and partial load take six cycles, and
  // the b0 product of that update is added nine cycles after the start at the earliest.
  localparam int PRESET_SLICE_W = 4;
  localparam int PRESET_SLICES = VIN_GAIN_W / PRESET_SLICE_W;
  localparam int PRESET_PART_W = VCODE_W + PRESET_SLICE_W;
  localparam int PRESET_PAIR_W = PRESET_PART_W + PRESET_SLICE_W;
  localparam int PRESET_PAIRS = PRESET_SLICES / 2;
  localparam int PRESET_PRODUCT_W = VCODE_W + VIN_GAIN_W;
  localparam int PRESET_STAGES = 4;

  logic                                               first_r;
  logic                                               preset_start;
  logic        [PRESET_STAGES-1:0]                    preset_valid_r;
  logic        [      VCODE_W-1:0]                    preset_code_r;
  logic        [   VIN_GAIN_W-1:0]                    preset_gain_r;
  logic        [PRESET_SLICES-1:0][PRESET_PART_W-1:0] preset_part_r;
  logic        [ PRESET_PAIRS-1:0][PRESET_PAIR_W-1:0] preset_pair_r;
  logic        [       DUTY_W-1:0]                    preset_raw;
  logic        [       DUTY_W-1:0]                    preset_raw_r;
  logic        [       DUTY_W-1:0]                    preset_duty;
  logic signed [        ACC_W-1:0]                    y0_r;
  logic                                               preset_load_r;
  logic                                               y1_preset_r;
  logic                                               y2_preset_r;

  assign preset_start = start && first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      first_r <= 1'b1;
    end else if (start) begin
      first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      preset_valid_r <= '0;
      preset_code_r  <= '0;
      preset_gain_r  <= '0;
      preset_part_r  <= '0;
      preset_pair_r  <= '0;
      preset_raw_r   <= '0;
    end else begin
      preset_valid_r <= {preset_valid_r[PRESET_STAGES-2:0], preset_start};
      if (preset_start) begin
        preset_code_r <= i_vsample;
        preset_gain_r <= preset_gain(i_rail_cfg.vin_gain);
      end
      if (preset_valid_r[0]) begin
        for (int slice = 0; slice < PRESET_SLICES; slice++) begin
          preset_part_r[slice] <= PRESET_PART_W'(preset_code_r)
              * PRESET_PART_W'(preset_gain_r[slice*PRESET_SLICE_W+:PRESET_SLICE_W]);
        end
      end
      if (preset_valid_r[1]) begin
        for (int pair = 0; pair < PRESET_PAIRS; pair++) begin
          preset_pair_r[pair] <= PRESET_PAIR_W'(preset_part_r[2*pair])
              + (PRESET_PAIR_W'(preset_part_r[2*pair+1]) << PRESET_SLICE_W);
        end
      end
      if (preset_valid_r[2]) begin
        preset_raw_r <= preset_raw;
      end
    end
  end

  assign preset_raw = DUTY_W'((PRESET_PRODUCT_W'(preset_pair_r[0])
      + (PRESET_PRODUCT_W'(preset_pair_r[1]) << (2 * PRESET_SLICE_W))) >> VIN_GAIN_FRAC);

  // Same order as the history clamp, so crossed limits give DMAX
  always_comb begin
    if (preset_raw_r < cur_r.duty_min) begin
      preset_duty = (cur_r.duty_min > cur_r.duty_max) ? cur_r.duty_max : cur_r.duty_min;
    end else if (preset_raw_r > cur_r.duty_max) begin
      preset_duty = cur_r.duty_max;
    end else begin
      preset_duty = preset_raw_r;
    end
  end

  // Y0 stays in place of the two history outputs until real outputs have shifted in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      y0_r          <= '0;
      preset_load_r <= 1'b0;
      y1_preset_r   <= 1'b0;
      y2_preset_r   <= 1'b0;
    end else begin
      preset_load_r <= preset_valid_r[PRESET_STAGES-1];
      if (preset_valid_r[PRESET_STAGES-1]) begin
        y0_r <= $signed(ACC_W'({preset_duty, {DUTY_SHIFT{1'b0}}}));
      end
      if (preset_start) begin
        y1_preset_r <= 1'b1;
        y2_preset_r <= 1'b1;
      end else if (shift_history) begin
        y1_preset_r <= 1'b0;
        y2_preset_r <= y1_preset_r;
      end
    end
  end

  // Headroom after a gain change
  //
  // We form the history floor at the update start and register it with the sample, so the clamp
  // stage compares the output with a flop as it does with the limits. Both candidate floors are
  // subtracted in parallel with the gain compare, which only selects one.
  logic                           window_open;
  logic        [      GAIN_W-1:0] last_gain_r;
  logic        [    WINDOW_W-1:0] window_r;
  logic        [    WINDOW_W-1:0] window_nxt;
  logic        [  HEADROOM_W-1:0] headroom_r;
  logic        [  HEADROOM_W-1:0] headroom_kept;
  logic        [  HEADROOM_W-1:0] headroom_nxt;
  logic signed [FLOOR_DIFF_W-1:0] floor_window;
  logic signed [FLOOR_DIFF_W-1:0] floor_kept;
  logic signed [       ACC_W-1:0] floor_nxt;
  logic signed [       ACC_W-1:0] floor_r;

  assign window_open = start && !first_r && (start_sample.gain != last_gain_r);

  always_comb begin
    if (window_r != '0) begin
      headroom_kept = HEADROOM_W'(HEADROOM_MAX);
    end else if (headroom_r > HEADROOM_W'(HEADROOM_STEP)) begin
      headroom_kept = headroom_r - HEADROOM_W'(HEADROOM_STEP);
    end else begin
      headroom_kept = '0;
    end
  end

  always_comb begin
    if (window_open) begin
      window_nxt = WINDOW_W'(WINDOW_OUTPUTS - 1);
    end else if (window_r != '0) begin
      window_nxt = window_r - WINDOW_W'(1);
    end else begin
      window_nxt = '0;
    end
  end

  assign headroom_nxt = window_open ? HEADROOM_W'(HEADROOM_MAX) : headroom_kept;
  assign floor_window = $signed({2'b00, start_sample.duty_min}) - FLOOR_DIFF_W'(HEADROOM_MAX);
  assign floor_kept = $signed({2'b00, start_sample.duty_min}) - $signed({3'b000, headroom_kept});
  assign floor_nxt = ACC_W'(window_open ? floor_window : floor_kept) <<< DUTY_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      last_gain_r <= '0;
      window_r    <= '0;
      headroom_r  <= '0;
      floor_r     <= '0;
    end else if (start) begin
      last_gain_r <= start_sample.gain;
      window_r    <= window_nxt;
      headroom_r  <= headroom_nxt;
      floor_r     <= floor_nxt;
    end
  end

  // Product selection
  logic        [STEP_W-2:0] issue_index;
  logic                     issue_bank;
  logic signed [ ERR_W-1:0] issue_error;
  logic signed [ ERR_W-1:0] error1_r;
  logic signed [ ERR_W-1:0] error2_r;
  logic signed [ ACC_W-1:0] y1_r;
  logic signed [ ACC_W-1:0] y2_r;
  logic signed [ ACC_W-1:0] history_r;

  assign issue_index   = step_r[STEP_W-1:1] - (STEP_W - 1)'(FIRST_ISSUE_STEP / 2);
  assign o_issue_valid = active_r && (step_r >= STEP_W'(FIRST_ISSUE_STEP)) && !step_r[0];
  assign o_issue_op    = mac_op_e'(issue_index);

  always_comb begin
    issue_error = '0;
    issue_bank  = pend_bank_now;
    case (o_issue_op)
      OP_B0: begin
        issue_error = scaled_error;
        issue_bank  = cur_bank_r;
      end
      OP_B1:   issue_error = scaled_error;
      OP_B2:   issue_error = error1_r;
      OP_B3:   issue_error = error2_r;
      default: issue_error = '0;
    endcase
  end

  always_comb begin
    case (o_issue_op)
      OP_A2:   o_issue_operand = y1_preset_r ? y0_r : y1_r;
      OP_A3:   o_issue_operand = y2_preset_r ? y0_r : y2_r;
      OP_A1:   o_issue_operand = history_r;
      default: o_issue_operand = {issue_error, {ERR_SHIFT{1'b0}}};
    endcase
    o_issue_coef = i_coef[issue_bank][coef_index(o_issue_op)];
  end

  // History, shifted when a1 y[n] issues
  assign shift_history = o_issue_valid && (o_issue_op == OP_A1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      error1_r <= '0;
      error2_r <= '0;
      y1_r     <= '0;
      y2_r     <= '0;
    end else if (shift_history) begin
      error1_r <= scaled_error;
      error2_r <= error1_r;
      y1_r     <= history_r;
      y2_r     <= y1_r;
    end
  end

  // Accumulation
  //
  // We register each product before the saturating add so that the 33-bit adder starts at a flop.
  // This costs the duty one cycle, and the partial is still complete a cycle before the next b0
  // product is added.
  logic                    product_valid_r;
  mac_op_e                 product_op_r;
  logic signed [ACC_W-1:0] product_r;
  logic                    partial_done_r;
  logic signed [ACC_W-1:0] partial_r;
  logic signed [ACC_W-1:0] output_r;
  logic                    output_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      product_valid_r <= 1'b0;
      product_op_r    <= OP_B0;
    end else begin
      product_valid_r <= i_product_valid;
      product_op_r    <= i_product_op;
    end
  end

  // Product data carries no reset, product_valid_r qualifies it
  always_ff @(posedge i_clk) begin
    product_r <= i_product;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      partial_r      <= '0;
      partial_done_r <= 1'b0;
      output_r       <= '0;
      output_valid_r <= 1'b0;
    end else begin
      partial_done_r <= product_valid_r && (product_op_r == OP_A1);
      output_valid_r <= product_valid_r && (product_op_r == OP_B0);
      if (preset_load_r) begin
        partial_r <= y0_r;
      end else if (product_valid_r) begin
        case (product_op_r)
          OP_B0:   output_r <= sat_add(partial_r, product_r);
          OP_B1:   partial_r <= product_r;
          default: partial_r <= sat_add(partial_r, product_r);
        endcase
      end
    end
  end

  // Boost, computed ahead from the sample in progress
  logic signed [        MAG_W-1:0] error_wide;
  logic        [        MAG_W-1:0] error_mag;
  logic        [        MAG_W-1:0] boost_over_r;
  logic                            boost_on_r;
  logic                            boost_negative_r;
  logic        [BOOST_SHIFT_W-1:0] boost_shift_r;
  logic        [    SHIFTED_W-1:0] boost_shifted;
  logic        [      BOOST_W-2:0] boost_mag;
  logic signed [      BOOST_W-1:0] boost_r;

  assign error_wide = MAG_W'(cur_r.error);
  assign error_mag = error_wide[MAG_W-1] ? MAG_W'(-error_wide) : MAG_W'(error_wide);
  assign boost_shifted = SHIFTED_W'(boost_over_r) << boost_shift_r;
  assign boost_mag     = (|boost_shifted[SHIFTED_W-1:BOOST_W-1]) ? (BOOST_W - 1)'(BOOST_LIMIT)
                                                                   : boost_shifted[BOOST_W-2:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boost_over_r     <= '0;
      boost_on_r       <= 1'b0;
      boost_negative_r <= 1'b0;
      boost_shift_r    <= '0;
      boost_r          <= '0;
    end else begin
      boost_over_r     <= error_mag - MAG_W'(cur_r.boost_threshold);
      boost_on_r       <= cur_r.boost_enable && (error_mag > MAG_W'(cur_r.boost_threshold));
      boost_negative_r <= cur_r.error[ERR_W-1];
      boost_shift_r    <= cur_r.boost_shift;
      if (!boost_on_r) begin
        boost_r <= '0;
      end else if (boost_negative_r) begin
        boost_r <= -$signed({1'b0, boost_mag});
      end else begin
        boost_r <= $signed({1'b0, boost_mag});
      end
    end
  end

  // History clamp, then boost and duty clamp
  //
  // Both clamps are min(max(x, lo), hi). We compare x with both limits and the limits with each
  // other in parallel rather than clamping twice in series, which would not fit one cycle.
  //
  // The history takes the headroom floor, but the duty is clamped at DMIN as before. We clamp the
  // output twice side by side, so the duty needs no second max in series and keeps its latency.
  logic signed [     ACC_W-1:0] y_min;
  logic signed [     ACC_W-1:0] y_max;
  logic                         limits_crossed;
  logic signed [     ACC_W-1:0] y_nxt;
  logic signed [     ACC_W-1:0] y_r;
  logic signed [     ACC_W-1:0] history_nxt;
  logic                         y_valid_r;
  logic signed [DUTY_SUM_W-1:0] duty_sum;
  logic        [    DUTY_W-1:0] duty_nxt;
  logic        [    DUTY_W-1:0] duty_r;
  logic                         duty_valid_r;

  assign y_min          = $signed(ACC_W'({cur_r.duty_min, {DUTY_SHIFT{1'b0}}}));
  assign y_max          = $signed(ACC_W'({cur_r.duty_max, {DUTY_SHIFT{1'b0}}}));
  assign limits_crossed = cur_r.duty_min > cur_r.duty_max;

  always_comb begin
    if (output_r < y_min) begin
      y_nxt = limits_crossed ? y_max : y_min;
    end else if (output_r > y_max) begin
      y_nxt = y_max;
    end else begin
      y_nxt = output_r;
    end
  end

  always_comb begin
    if (limits_crossed) begin
      history_nxt = y_max;
    end else if (output_r < floor_r) begin
      history_nxt = floor_r;
    end else if (output_r > y_max) begin
      history_nxt = y_max;
    end else begin
      history_nxt = output_r;
    end
  end

  assign duty_sum = DUTY_SUM_W'(y_r >>> DUTY_SHIFT) + DUTY_SUM_W'(boost_r);

  always_comb begin
    if (duty_sum < $signed(DUTY_SUM_W'(cur_r.duty_min))) begin
      duty_nxt = limits_crossed ? cur_r.duty_max : cur_r.duty_min;
    end else if (duty_sum > $signed(DUTY_SUM_W'(cur_r.duty_max))) begin
      duty_nxt = cur_r.duty_max;
    end else begin
      duty_nxt = duty_sum[DUTY_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      y_r          <= '0;
      history_r    <= '0;
      y_valid_r    <= 1'b0;
      duty_r       <= '0;
      duty_valid_r <= 1'b0;
    end else begin
      y_valid_r    <= output_valid_r;
      duty_valid_r <= y_valid_r;
      if (output_valid_r) begin
        y_r       <= y_nxt;
        history_r <= history_nxt;
      end
      if (y_valid_r) begin
        duty_r <= duty_nxt;
      end
    end
  end

  // On-time of the held duty
  nvr_comp_ontime u_ontime (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (!accept),
      .i_duty  (duty_r),
      .i_period(i_rail_cfg.period),
      .o_ontime(o_ontime)
  );

  // Trace, aligned with the on-time
  logic              trace_valid_r;
  logic [DUTY_W-1:0] trace_duty_r;
  logic              duty_out_valid_r;
  logic [DUTY_W-1:0] duty_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      trace_valid_r    <= 1'b0;
      trace_duty_r     <= '0;
      duty_out_valid_r <= 1'b0;
    end else begin
      trace_valid_r    <= duty_valid_r;
      trace_duty_r     <= duty_r;
      duty_out_valid_r <= trace_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      duty_out_r <= '0;
    end else if (trace_valid_r && accept) begin
      duty_out_r <= trace_duty_r;
    end
  end

  assign o_duty_valid = duty_out_valid_r;
  assign o_duty       = duty_out_r;

  // Bank status
  //
  // Swap done is registered from the settings of the cycle before, so in the cycle after a commit
  // changes the bank it still describes the old one. The register block masks that cycle with its
  // own active bank.
  logic [1:0] in_use_nxt;
  logic [1:0] in_use_r;
  logic       swap_done_r;

  always_comb begin
    in_use_nxt = '0;
    in_use_nxt[i_rail_cfg.bank_select] = 1'b1;
    in_use_nxt[pend_bank_nxt] = 1'b1;
    if (inflight_nxt) begin
      in_use_nxt[cur_bank_nxt] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_bank_r <= 1'b0;
      cur_bank_r  <= 1'b0;
      inflight_r  <= 1'b0;
      cur_r       <= '0;
      in_use_r    <= 2'b01;
      swap_done_r <= 1'b1;
    end else begin
      pend_bank_r <= pend_bank_nxt;
      cur_bank_r  <= cur_bank_nxt;
      inflight_r  <= inflight_nxt;
      cur_r       <= cur_nxt;
      in_use_r    <= in_use_nxt;
      swap_done_r <= !in_use_nxt[!i_rail_cfg.bank_select];
    end
  end

  assign o_bank_in_use = in_use_r;
  assign o_swap_done   = swap_done_r;

  // Overrun count, saturating
  logic [OVERRUN_W-1:0] overrun_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_count_r <= '0;
    end else if (overrun && (overrun_count_r != '1)) begin
      overrun_count_r <= overrun_count_r + OVERRUN_W'(1);
    end
  end

  assign o_overrun_count = overrun_count_r;

`ifndef SYNTHESIS
  // Bank of the partial being built
  logic partial_bank_r;
  logic partial_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      partial_bank_r <= 1'b0;
      partial_seen_r <= 1'b0;
    end else if (o_issue_valid && (o_issue_op == OP_B1)) begin
      partial_bank_r <= issue_bank;
      partial_seen_r <= 1'b1;
    end
  end

  // The normalized error is ready for the b0 issue
  logic scaled_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      scaled_ready_r <= 1'b0;
    end else if (start) begin
      scaled_ready_r <= 1'b0;
    end else if (scaled_valid) begin
      scaled_ready_r <= 1'b1;
    end
  end

  property p_scaled_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && (o_issue_op == OP_B0) |-> scaled_valid || scaled_ready_r;
  endproperty
  a_scaled_ready :
  assert property (p_scaled_ready);

  // Products only in own slots
  property p_own_slot;
    @(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> i_own_slot;
  endproperty
  a_own_slot :
  assert property (p_own_slot);

  // Update bounds from the start cycle
  property p_duty_bound_own;
    @(posedge i_clk) disable iff (!i_rst_n || !accept)
    start && i_own_slot |-> ##START_DUTY_BOUND o_duty_valid;
  endproperty
  a_duty_bound_own :
  assert property (p_duty_bound_own);

  property p_duty_bound_other;
    @(posedge i_clk) disable iff (!i_rst_n || !accept)
    start && !i_own_slot |-> ##(DUTY_STEP + OTHER_START_LEAD) o_duty_valid;
  endproperty
  a_duty_bound_other :
  assert property (p_duty_bound_other);

  property p_partial_bound_own;
    @(posedge i_clk) disable iff (!i_rst_n || !accept)
    start && i_own_slot |-> ##START_PARTIAL_BOUND partial_done_r;
  endproperty
  a_partial_bound_own :
  assert property (p_partial_bound_own);

  property p_partial_bound_other;
    @(posedge i_clk) disable iff (!i_rst_n || !accept)
    start && !i_own_slot |-> ##(PARTIAL_STEP + OTHER_START_LEAD) partial_done_r;
  endproperty
  a_partial_bound_other :
  assert property (p_partial_bound_other);

  // Seven products per update, a1 y[n] last
  property p_last_issue_own;
    @(posedge i_clk) disable iff (!i_rst_n || !accept)
    start && i_own_slot |-> ##START_ISSUE_BOUND (o_issue_valid && o_issue_op == OP_A1);
  endproperty
  a_last_issue_own :
  assert property (p_last_issue_own);

  property p_last_issue_other;
    @(posedge i_clk) disable iff (!i_rst_n || !accept)
    start && !i_own_slot
    |-> ##(LAST_ISSUE_STEP + OTHER_START_LEAD) (o_issue_valid && o_issue_op == OP_A1);
  endproperty
  a_last_issue_other :
  assert property (p_last_issue_other);

  // The output is clamped before a1 y[n] uses it
  property p_output_ready;
    @(posedge i_clk) disable iff (!i_rst_n) shift_history |-> !output_valid_r && !y_valid_r;
  endproperty
  a_output_ready :
  assert property (p_output_ready);

  // The partial is complete before the next b0 product arrives
  logic partial_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      partial_pending_r <= 1'b0;
    end else if (product_valid_r && (product_op_r == OP_B1)) begin
      partial_pending_r <= 1'b1;
    end else if (product_valid_r && (product_op_r == OP_A1)) begin
      partial_pending_r <= 1'b0;
    end
  end

  property p_partial_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
    product_valid_r && (product_op_r == OP_B0) |-> !partial_pending_r;
  endproperty
  a_partial_ready :
  assert property (p_partial_ready);

  // Sense-to-duty bound of every sample, held ones included
  localparam int AGE_W = 6;
  logic [AGE_W-1:0] hold_age_r;
  logic [AGE_W-1:0] update_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      hold_age_r   <= '0;
      update_age_r <= '0;
    end else begin
      if (sample_in && (hold_valid_r || active_r)) begin
        hold_age_r <= AGE_W'(1);
      end else if (hold_age_r != '1) begin
        hold_age_r <= hold_age_r + AGE_W'(1);
      end
      if (start) begin
        update_age_r <= hold_valid_r ? hold_age_r + AGE_W'(1) : AGE_W'(1);
      end else if (update_age_r != '1) begin
        update_age_r <= update_age_r + AGE_W'(1);
      end
    end
  end

  property p_sample_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_duty_valid |-> update_age_r <= AGE_W'(SAMPLE_DUTY_BOUND);
  endproperty
  a_sample_bound :
  assert property (p_sample_bound);

  // Duty within the limits it was computed with
  property p_duty_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    y_valid_r && (cur_r.duty_min <= cur_r.duty_max)
    |-> (duty_nxt >= cur_r.duty_min) && (duty_nxt <= cur_r.duty_max);
  endproperty
  a_duty_range :
  assert property (p_duty_range);

  // A held sample starts in the first free cycle, so the hold never holds two
  property p_hold_drains;
    @(posedge i_clk) disable iff (!i_rst_n)
    hold_valid_r && !active_r && accept |-> start && (start_sample == hold_r);
  endproperty
  a_hold_drains :
  assert property (p_hold_drains);

  // The count before a replacement is kept in a register cleared by reset, so no check compares
  // with a value from before a reset
  logic                 overrun_seen_r;
  logic [OVERRUN_W-1:0] overrun_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_seen_r   <= 1'b0;
      overrun_expect_r <= '0;
    end else begin
      overrun_seen_r   <= sample_in && hold_valid_r && active_r && (overrun_count_r != '1);
      overrun_expect_r <= overrun_count_r + OVERRUN_W'(1);
    end
  end

  property p_hold_overrun;
    @(posedge i_clk) disable iff (!i_rst_n) overrun_seen_r |-> overrun_count_r == overrun_expect_r;
  endproperty
  a_hold_overrun :
  assert property (p_hold_overrun);

  // All seven coefficients of one output from one bank
  property p_bank_constant;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && partial_seen_r && (o_issue_op != OP_B1) |-> issue_bank == partial_bank_r;
  endproperty
  a_bank_constant :
  assert property (p_bank_constant);

  // The bank of every output in flight is reported in use
  property p_bank_reported;
    @(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> o_bank_in_use[cur_bank_r];
  endproperty
  a_bank_reported :
  assert property (p_bank_reported);
  // Swap done only when the next partial and any output in flight share the one bank in use
  property p_swap_done_free;
    @(posedge i_clk) disable iff (!i_rst_n) o_swap_done |-> $onehot(
        o_bank_in_use
    ) && o_bank_in_use[pend_bank_r] && (!inflight_r || o_bank_in_use[cur_bank_r]);
  endproperty
  a_swap_done_free :
  assert property (p_swap_done_free);

  // Products are added one cycle after they return
  logic                    product_seen_r;
  logic signed [ACC_W-1:0] product_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      product_seen_r <= 1'b0;
      product_copy_r <= '0;
    end else begin
      product_seen_r <= i_product_valid;
      product_copy_r <= i_product;
    end
  end

  property p_product_registered;
    @(posedge i_clk) disable iff (!i_rst_n || !accept)
    product_seen_r |-> product_valid_r && (product_r == product_copy_r);
  endproperty
  a_product_registered :
  assert property (p_product_registered);

  // Preset from the first sample of a soft start, which is never held
  property p_preset_fresh;
    @(posedge i_clk) disable iff (!i_rst_n)
    preset_start |-> !hold_valid_r && (i_rail_state == RAIL_SOFT_START);
  endproperty
  a_preset_fresh :
  assert property (p_preset_fresh);

  // The preset reaches only the first output and the first two history reads
  logic       preset_busy_r;
  logic       output_seen_r;
  logic [1:0] shift_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      preset_busy_r <= 1'b0;
      output_seen_r <= 1'b0;
      shift_count_r <= '0;
    end else begin
      if (preset_start) begin
        preset_busy_r <= 1'b1;
      end else if (preset_load_r) begin
        preset_busy_r <= 1'b0;
      end
      if (output_valid_r) begin
        output_seen_r <= 1'b1;
      end
      if (shift_history && (shift_count_r != '1)) begin
        shift_count_r <= shift_count_r + 2'd1;
      end
    end
  end

  property p_preset_first_output;
    @(posedge i_clk) disable iff (!i_rst_n)
    preset_load_r |-> !output_seen_r && !product_valid_r && (partial_r == '0);
  endproperty
  a_preset_first_output :
  assert property (p_preset_first_output);

  property p_preset_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
    (product_valid_r && (product_op_r == OP_B0)) || (o_issue_valid && (o_issue_op == OP_A2))
    |-> !preset_busy_r && !preset_load_r;
  endproperty
  a_preset_ready :
  assert property (p_preset_ready);

  property p_preset_history;
    @(posedge i_clk) disable iff (!i_rst_n)
    (shift_count_r != '0) |-> !y1_preset_r && ((shift_count_r == 2'd1) || !y2_preset_r);
  endproperty
  a_preset_history :
  assert property (p_preset_history);

  // Y0 against the rule, computed here with a plain multiply
  logic [   VCODE_W-1:0] check_code_r;
  logic [VIN_GAIN_W-1:0] check_gain_r;
  logic [    DUTY_W-1:0] check_raw;
  logic [    DUTY_W-1:0] check_duty;

  always_ff @(posedge i_clk) begin
    if (preset_start) begin
      check_code_r <= i_vsample;
      check_gain_r <= ((i_rail_cfg.vin_gain >= VIN_GAIN_W'(VIN_GAIN_MIN))
          && (i_rail_cfg.vin_gain <= VIN_GAIN_W'(VIN_GAIN_MAX))) ? i_rail_cfg.vin_gain : '0;
    end
  end

  assign check_raw = DUTY_W'((PRESET_PRODUCT_W'(check_code_r) * PRESET_PRODUCT_W'(check_gain_r))
      >> VIN_GAIN_FRAC);
  assign check_duty = (check_raw > cur_r.duty_min)
      ? ((check_raw < cur_r.duty_max) ? check_raw : cur_r.duty_max)
      : ((cur_r.duty_min < cur_r.duty_max) ? cur_r.duty_min : cur_r.duty_max);

  property p_preset_value;
    @(posedge i_clk) disable iff (!i_rst_n) preset_load_r |-> y0_r == $signed(
        ACC_W'({check_duty, {DUTY_SHIFT{1'b0}}})
    );
  endproperty
  a_preset_value :
  assert property (p_preset_value);

  // Traced duty against the clamp at DMIN of the same output, boost included
  logic signed [ ACC_W-1:0]             check_low;
  logic signed [ ACC_W-1:0]             check_clamped;
  logic signed [ ACC_W-1:0]             check_clamped_r;
  int                                   check_sum;
  int                                   check_raised;
  logic        [DUTY_W-1:0]             check_trace;
  logic        [       2:0]             check_trace_valid_r;
  logic        [       2:0][DUTY_W-1:0] check_trace_r;

  assign check_low = (output_r > y_min) ? output_r : y_min;
  assign check_clamped = (check_low < y_max) ? check_low : y_max;
  assign check_sum = int'(check_clamped_r >>> DUTY_SHIFT) + int'(boost_r);
  assign check_raised = (check_sum > int'(cur_r.duty_min)) ? check_sum : int'(cur_r.duty_min);
  assign check_trace   = (check_raised < int'(cur_r.duty_max)) ? DUTY_W'(check_raised)
                                                                : cur_r.duty_max;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      check_clamped_r     <= '0;
      check_trace_valid_r <= '0;
      check_trace_r       <= '0;
    end else begin
      if (output_valid_r) begin
        check_clamped_r <= check_clamped;
      end
      check_trace_valid_r <= {check_trace_valid_r[1:0], y_valid_r};
      check_trace_r       <= {check_trace_r[1:0], check_trace};
    end
  end

  property p_duty_without_headroom;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_duty_valid |-> check_trace_valid_r[2] && (o_duty == check_trace_r[2]);
  endproperty
  a_duty_without_headroom :
  assert property (p_duty_without_headroom);

  // History within the headroom, and at DMIN or above without one
  int check_history;
  int check_history_min;

  assign check_history = int'(history_r);
  assign check_history_min = (int'(cur_r.duty_min) - HEADROOM_MAX) * (1 << DUTY_SHIFT);

  property p_history_floor;
    @(posedge i_clk) disable iff (!i_rst_n)
    y_valid_r && !limits_crossed |-> (check_history >= check_history_min)
        && ((headroom_r != '0) || (history_r >= y_min));
  endproperty
  a_history_floor :
  assert property (p_history_floor);

  // Window openings and the headroom of every started output
  logic                  check_started_r;
  logic [    GAIN_W-1:0] check_last_gain_r;
  logic                  check_opened_r;
  logic                  check_update_r;
  logic [           4:0] check_since_open_r;
  logic [HEADROOM_W-1:0] check_headroom_r;
  int                    check_decayed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      check_started_r    <= 1'b0;
      check_last_gain_r  <= '0;
      check_opened_r     <= 1'b0;
      check_update_r     <= 1'b0;
      check_since_open_r <= '1;
      check_headroom_r   <= '0;
    end else begin
      check_opened_r   <= window_open;
      check_update_r   <= start;
      check_headroom_r <= headroom_r;
      if (start) begin
        check_started_r   <= 1'b1;
        check_last_gain_r <= start_sample.gain;
        if (window_open) begin
          check_since_open_r <= '0;
        end else if (check_since_open_r != '1) begin
          check_since_open_r <= check_since_open_r + 5'd1;
        end
      end
    end
  end

  property p_window_open;
    @(posedge i_clk) disable iff (!i_rst_n)
    window_open == (start && check_started_r && (start_sample.gain != check_last_gain_r));
  endproperty
  a_window_open :
  assert property (p_window_open);

  property p_headroom_rise;
    @(posedge i_clk) disable iff (!i_rst_n) (headroom_r > check_headroom_r) |-> check_opened_r;
  endproperty
  a_headroom_rise :
  assert property (p_headroom_rise);

  assign check_decayed = (int'(check_headroom_r) > HEADROOM_STEP)
      ? int'(check_headroom_r) - HEADROOM_STEP : 0;

  property p_headroom_value;
    @(posedge i_clk) disable iff (!i_rst_n)
    check_update_r |-> (check_since_open_r < 5'(WINDOW_OUTPUTS))
        ? (headroom_r == HEADROOM_W'(HEADROOM_MAX)) : (int'(headroom_r) == check_decayed);
  endproperty
  a_headroom_value :
  assert property (p_headroom_value);

  int check_floor;

  assign check_floor = (int'(cur_r.duty_min) - int'(headroom_r)) * (1 << DUTY_SHIFT);

  property p_floor_value;
    @(posedge i_clk) disable iff (!i_rst_n) check_update_r |-> int'(floor_r) == check_floor;
  endproperty
  a_floor_value :
  assert property (p_floor_value);
`endif

endmodule
