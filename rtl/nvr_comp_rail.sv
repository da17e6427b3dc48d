// One rail of the compensator: sample hold, product sequence, accumulation, clamps and on-time
//
// An accepted sample starts an update as soon as the rail is free and otherwise waits in a
// one-deep hold. The update scales its error at the gain of the output before for b0 and at its
// own gain for the history, then issues b0 f[n] and the six terms of the next partial sum, one per
// own MAC slot. The duty comes from the clamped output, while the history takes the output
// unclamped, the partial sum when the output lies beyond a limit in the direction of its error, or
// DMAX while a limit that began in soft start holds the output back.
// At a change of gain a small pipeline of the rail's own rescales the history about a level R
// before each value is read again.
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
    input  logic                         i_rail_valley,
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
  localparam int LEVEL_SUM_W = ERR_W + 1;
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

  // Droop and the valley flag of its current
  logic [VCODE_W-1:0] droop;
  logic               valley;

  nvr_comp_droop u_droop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (!accept),
      .i_current_valid(i_rail_current_valid),
      .i_current      (i_rail_current),
      .i_valley       (i_rail_valley),
      .i_load_line    (i_rail_cfg.droop),
      .o_droop        (droop),
      .o_valley       (valley)
  );

  // Error, latched with the sample, gain, count and settings it will be computed with
  logic signed  [ERR_CALC_W-1:0] error_calc;
  logic                          error_fits;
  logic         [    GAIN_W-1:0] gain;
  logic         [   COUNT_W-1:0] count;
  logic                          soft_start;
  comp_sample_t                  sample;

  assign error_calc = ERR_CALC_W'(i_target) - ERR_CALC_W'(droop) - ERR_CALC_W'(i_vsample);

  assign error_fits = (&error_calc[ERR_CALC_W-1:ERR_W-1]) || !(|error_calc[ERR_CALC_W-1:ERR_W-1]);

  always_comb begin
    if (i_drive_count == '0) begin
      count = COUNT_W'(1);
    end else if (i_drive_count > COUNT_W'(MAX_PHASES)) begin
      count = COUNT_W'(MAX_PHASES);
    end else begin
      count = i_drive_count;
    end
  end

  assign soft_start = i_rail_state == RAIL_SOFT_START;

  always_comb begin
    sample.gain            = gain;
    sample.count           = count;
    sample.vsample         = i_vsample;
    sample.vin_gain        = preset_gain(i_rail_cfg.vin_gain);
    sample.valley          = valley;
    sample.soft_start      = soft_start;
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

  // Change of gain against the last update that started
  //
  // The first start after the rail begins accepting samples is the first sample of a soft start,
  // never a held one and never a change. The ratio is looked up from two registered counts in the
  // cycle after the start, well ahead of the first rescale product.
  logic               first_r;
  logic               change;
  logic               change_r;
  logic [ GAIN_W-1:0] last_gain_r;
  logic [COUNT_W-1:0] last_count_r;
  logic [COUNT_W-1:0] count_before_r;
  logic [RATIO_W-1:0] ratio;
  logic [RATIO_W-1:0] ratio_r;

  nvr_comp_gain_table u_gain_table (
      .i_count       (i_drive_count),
      .o_gain        (gain),
      .i_count_before(count_before_r),
      .i_count_after (cur_r.count),
      .o_ratio       (ratio)
  );

  assign change = !first_r && (start_sample.count != last_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      first_r        <= 1'b1;
      change_r       <= 1'b0;
      last_gain_r    <= '0;
      last_count_r   <= '0;
      count_before_r <= '0;
      ratio_r        <= '0;
    end else begin
      ratio_r <= ratio;
      if (start) begin
        first_r        <= 1'b0;
        change_r       <= change;
        last_gain_r    <= start_sample.gain;
        last_count_r   <= start_sample.count;
        count_before_r <= last_count_r;
      end
    end
  end

  // Error normalization, f[n] at the last gain from the start and e'[n] at the sample's own gain
  // one cycle later. Both are held until the next start.
  logic                     started_r;
  logic        [GAIN_W-1:0] pass_gain;
  logic                     output_error_valid;
  logic signed [NORM_W-1:0] output_error;
  logic                     history_error_valid;
  logic signed [NORM_W-1:0] history_error;

  assign pass_gain = start ? (first_r ? start_sample.gain : last_gain_r) : cur_r.gain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      started_r <= 1'b0;
    end else begin
      started_r <= start;
    end
  end

  nvr_comp_gain u_gain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (!accept),
      .i_valid        (start),
      .i_repeat       (started_r),
      .i_error        (start_sample.error),
      .i_gain         (pass_gain),
      .o_output_valid (output_error_valid),
      .o_output_error (output_error),
      .o_history_valid(history_error_valid),
      .o_history_error(history_error)
  );

  logic shift_history;

  // Preset and level multiply
  //
  // Every update runs a 12 by 16 multiply of the rail's own in four stages from the cycle after its
  // start. The first update of a soft start forms the preset duty from v, every later one the level
  // R from T - D, so R is registered five cycles after the start. We take T - D as e + v, which is
  // exact because e never saturates for 12-bit codes, to keep a second subtract of the target off
  // the error path in the hand-over cycle.
  localparam int PRESET_SLICE_W = 4;
  localparam int PRESET_SLICES = VIN_GAIN_W / PRESET_SLICE_W;
  localparam int PRESET_PART_W = VCODE_W + PRESET_SLICE_W;
  localparam int PRESET_PAIR_W = PRESET_PART_W + PRESET_SLICE_W;
  localparam int PRESET_PAIRS = PRESET_SLICES / 2;
  localparam int PRESET_PRODUCT_W = VCODE_W + VIN_GAIN_W;
  localparam int PRESET_STAGES = 4;

  logic                                               preset_start;
  logic                                               preset_update_r;
  logic signed [  LEVEL_SUM_W-1:0]                    level_sum;
  logic        [      VCODE_W-1:0]                    level_code;
  logic        [PRESET_STAGES-1:0]                    preset_valid_r;
  logic        [PRESET_STAGES-1:0]                    preset_first_r;
  logic        [      VCODE_W-1:0]                    preset_code_r;
  logic        [   VIN_GAIN_W-1:0]                    preset_gain_r;
  logic        [PRESET_SLICES-1:0][PRESET_PART_W-1:0] preset_part_r;
  logic        [ PRESET_PAIRS-1:0][PRESET_PAIR_W-1:0] preset_pair_r;
  logic        [       DUTY_W-1:0]                    preset_raw;
  logic        [       DUTY_W-1:0]                    preset_raw_r;
  logic        [       DUTY_W-1:0]                    preset_duty;
  logic                                               preset_done;
  logic                                               level_done;
  logic signed [        ACC_W-1:0]                    y0_r;
  logic                                               preset_load_r;
  logic                                               y1_preset_r;
  logic                                               y2_preset_r;
  logic signed [        ACC_W-1:0]                    level_r;
  logic        [    AVERAGE_W-1:0]                    average_r;

  assign preset_start = start && first_r;
  assign level_sum    = LEVEL_SUM_W'(cur_r.error) + $signed(LEVEL_SUM_W'(cur_r.vsample));
  assign level_code   = level_sum[LEVEL_SUM_W-1] ? '0 : level_sum[VCODE_W-1:0];
  assign preset_done  = preset_valid_r[PRESET_STAGES-1] && preset_first_r[PRESET_STAGES-1];
  assign level_done   = preset_valid_r[PRESET_STAGES-1] && !preset_first_r[PRESET_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      preset_update_r <= 1'b0;
      preset_valid_r <= '0;
      preset_first_r <= '0;
      preset_code_r <= '0;
      preset_gain_r <= '0;
      preset_part_r <= '0;
      preset_pair_r <= '0;
      preset_raw_r <= '0;
    end else begin
      preset_update_r <= preset_start;
      preset_valid_r  <= {preset_valid_r[PRESET_STAGES-2:0], started_r};
      preset_first_r  <= {preset_first_r[PRESET_STAGES-2:0], preset_update_r};
      if (started_r) begin
        preset_code_r <= preset_update_r ? cur_r.vsample : level_code;
        preset_gain_r <= cur_r.vin_gain;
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

  // Same order as the output clamp, so crossed limits give DMAX
  always_comb begin
    if (preset_raw_r < cur_r.duty_min) begin
      preset_duty = (cur_r.duty_min > cur_r.duty_max) ? cur_r.duty_max : cur_r.duty_min;
    end else if (preset_raw_r > cur_r.duty_max) begin
      preset_duty = cur_r.duty_max;
    end else begin
      preset_duty = preset_raw_r;
    end
  end

  // Level of the rescale, from the duty average when VIN_GAIN is not legal
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      level_r <= '0;
    end else if (level_done) begin
      if (cur_r.vin_gain != '0) begin
        level_r <= $signed(ACC_W'({preset_raw_r, {DUTY_SHIFT{1'b0}}}));
      end else begin
        level_r <= $signed(ACC_W'({average_r, {LEVEL_SHIFT{1'b0}}}));
      end
    end
  end

  // History registers and the rescale write-back
  logic                       frozen_r;
  logic signed   [NORM_W-1:0] error1_r;
  logic signed   [NORM_W-1:0] error2_r;
  logic signed   [ ACC_W-1:0] y1_r;
  logic signed   [ ACC_W-1:0] y2_r;
  logic signed   [ ACC_W-1:0] history_r;
  logic                       rescale_write;
  rescale_dest_e              rescale_write_dest;
  logic signed   [NORM_W-1:0] rescaled_error;
  logic signed   [ ACC_W-1:0] rescaled_output;

  // Product selection
  logic          [STEP_W-2:0] issue_index;
  logic                       issue_bank;
  logic signed   [NORM_W-1:0] issue_error;

  assign issue_index   = step_r[STEP_W-1:1] - (STEP_W - 1)'(FIRST_ISSUE_STEP / 2);
  assign o_issue_valid = active_r && (step_r >= STEP_W'(FIRST_ISSUE_STEP)) && !step_r[0];
  assign o_issue_op    = mac_op_e'(issue_index);

  always_comb begin
    issue_error = '0;
    issue_bank  = pend_bank_now;
    case (o_issue_op)
      OP_B0: begin
        issue_error = output_error;
        issue_bank  = cur_bank_r;
      end
      OP_B1:   issue_error = history_error;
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
      default: o_issue_operand = {issue_error, {(ACC_W - NORM_W) {1'b0}}};
    endcase
    o_issue_coef = i_coef[issue_bank][coef_index(o_issue_op)];
  end

  // Y0 stays in place of the two history outputs until real outputs have shifted in or a rescale
  // has written it back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      y0_r          <= '0;
      preset_load_r <= 1'b0;
      y1_preset_r   <= 1'b0;
      y2_preset_r   <= 1'b0;
    end else begin
      preset_load_r <= preset_done;
      if (preset_done) begin
        y0_r <= $signed(ACC_W'({preset_duty, {DUTY_SHIFT{1'b0}}}));
      end
      if (preset_start) begin
        y1_preset_r <= 1'b1;
        y2_preset_r <= 1'b1;
      end else if (shift_history) begin
        y1_preset_r <= 1'b0;
        y2_preset_r <= y1_preset_r;
      end else if (rescale_write && (rescale_write_dest == RESCALE_Y1)) begin
        y1_preset_r <= 1'b0;
      end else if (rescale_write && (rescale_write_dest == RESCALE_Y2)) begin
        y2_preset_r <= 1'b0;
      end
    end
  end

  // History, shifted when a1 y[n] issues. A frozen output enters with a zero error.
  assign shift_history = o_issue_valid && (o_issue_op == OP_A1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      error1_r <= '0;
      error2_r <= '0;
      y1_r     <= '0;
      y2_r     <= '0;
    end else if (shift_history) begin
      error1_r <= frozen_r ? '0 : history_error;
      error2_r <= error1_r;
      y1_r     <= history_r;
      y2_r     <= y1_r;
    end else if (rescale_write) begin
      case (rescale_write_dest)
        RESCALE_ERROR1: error1_r <= rescaled_error;
        RESCALE_ERROR2: error2_r <= rescaled_error;
        RESCALE_Y1:     y1_r <= rescaled_output;
        RESCALE_Y2:     y2_r <= rescaled_output;
        default:        ;
      endcase
    end
  end

  // Accumulation
  //
  // We register each product before the saturating add and split the 33-bit add across that
  // register. The low halves are added as the product arrives, against the partial of the next
  // cycle, and the high halves with their carry and the saturation one cycle later. This costs the
  // duty one cycle, and the partial is still complete a cycle before the next b0 product is added.
  // A frozen output starts the next partial from 0 instead of b1 e'[n].
  //
  // The early low half relies on the products of one rail coming back two cycles apart, in the
  // slots opposite its own, so no product changes the partial in the cycle another one arrives.
  // Only the preset can, and we take y0 for it.
  localparam int HALF_ACC_W = ACC_W / 2;

  logic                         product_valid_r;
  mac_op_e                      product_op_r;
  logic signed [     ACC_W-1:0] product_r;
  logic        [HALF_ACC_W-1:0] partial_low;
  logic        [  HALF_ACC_W:0] sum_low_r;
  logic        [  HALF_ACC_W:0] sum_high;
  logic signed [       ACC_W:0] sum;
  logic signed [     ACC_W-1:0] accumulated;
  logic                         partial_done_r;
  logic signed [     ACC_W-1:0] partial_r;
  logic signed [     ACC_W-1:0] output_r;
  logic                         output_valid_r;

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
  assign partial_low = preset_load_r ? y0_r[HALF_ACC_W-1:0] : partial_r[HALF_ACC_W-1:0];

  always_ff @(posedge i_clk) begin
    product_r <= i_product;
    sum_low_r <= (HALF_ACC_W + 1)'(partial_low) + (HALF_ACC_W + 1)'(i_product[HALF_ACC_W-1:0]);
  end

  assign sum_high = (HALF_ACC_W + 1)'($signed(
      partial_r[ACC_W-1:HALF_ACC_W]
  )) + (HALF_ACC_W + 1)'($signed(
      product_r[ACC_W-1:HALF_ACC_W]
  )) + (HALF_ACC_W + 1)'(sum_low_r[HALF_ACC_W]);
  assign sum = {sum_high, sum_low_r[HALF_ACC_W-1:0]};
  assign accumulated = sat_acc(sum);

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
          OP_B0:   output_r <= accumulated;
          OP_B1:   partial_r <= frozen_r ? '0 : product_r;
          default: partial_r <= accumulated;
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
  logic                            error_small_r;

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
      error_small_r    <= 1'b0;
    end else begin
      boost_over_r     <= error_mag - MAG_W'(cur_r.boost_threshold);
      boost_on_r       <= cur_r.boost_enable && (error_mag > MAG_W'(cur_r.boost_threshold));
      boost_negative_r <= cur_r.error[ERR_W-1];
      boost_shift_r    <= cur_r.boost_shift;
      error_small_r    <= error_mag <= MAG_W'(RECORD_ERROR);
      if (!boost_on_r) begin
        boost_r <= '0;
      end else if (boost_negative_r) begin
        boost_r <= -$signed({1'b0, boost_mag});
      end else begin
        boost_r <= $signed({1'b0, boost_mag});
      end
    end
  end

  // Output clamp and history, then boost and duty clamp
  //
  // Both clamps are min(max(x, lo), hi). We compare x with both limits and the limits with each
  // other in parallel rather than clamping twice in series, which would not fit one cycle.
  //
  // The duty always takes the clamped output. The history takes the output as it is, unless it
  // lies beyond a limit in the direction of f, and then the partial, which still holds p[n] in this
  // cycle. Above DMAX a soft start pins the history at DMAX with its error instead, and so does
  // every later output above DMAX until the error stops being positive. Crossed limits keep DMAX too. The same compares
  // mark an output within the limits for the duty average.
  logic signed [     ACC_W-1:0] y_min;
  logic signed [     ACC_W-1:0] y_max;
  logic                         limits_crossed;
  logic                         below_min;
  logic                         above_max;
  logic                         error_negative;
  logic                         error_positive;
  logic                         pinned;
  logic                         pinning_nxt;
  logic                         pinning_r;
  logic                         freeze;
  logic                         within_limits_r;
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
  assign below_min      = output_r < y_min;
  assign above_max      = output_r > y_max;
  assign error_negative = output_error[NORM_W-1];
  assign error_positive = !output_error[NORM_W-1] && (output_error != '0);

  always_comb begin
    if (below_min) begin
      y_nxt = limits_crossed ? y_max : y_min;
    end else if (above_max) begin
      y_nxt = y_max;
    end else begin
      y_nxt = output_r;
    end
  end

  assign pinned = !limits_crossed && above_max && error_positive && (cur_r.soft_start || pinning_r);
  assign freeze = !limits_crossed && !pinned
               && ((below_min && error_negative) || (above_max && error_positive));

  // Crossed limits enter DMAX with the error as a pin does, so they pin too. Only an output whose
  // error has turned and that lies within DMAX ends it, because one sample read at the target in
  // the middle of an excursion must not leave the next one to freeze.
  assign pinning_nxt = (pinning_r || pinned || (limits_crossed && error_positive))
                    && (error_positive || above_max);

  always_comb begin
    if (limits_crossed || pinned) begin
      history_nxt = y_nxt;
    end else if (freeze) begin
      history_nxt = partial_r;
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
      y_r             <= '0;
      history_r       <= '0;
      pinning_r       <= 1'b0;
      frozen_r        <= 1'b0;
      within_limits_r <= 1'b0;
      y_valid_r       <= 1'b0;
      duty_r          <= '0;
      duty_valid_r    <= 1'b0;
    end else begin
      y_valid_r    <= output_valid_r;
      duty_valid_r <= y_valid_r;
      if (output_valid_r) begin
        y_r             <= y_nxt;
        history_r       <= history_nxt;
        pinning_r       <= pinning_nxt;
        frozen_r        <= freeze;
        within_limits_r <= !limits_crossed && !below_min && !above_max;
      end else if (rescale_write && (rescale_write_dest == RESCALE_HISTORY)) begin
        history_r <= rescaled_output;
      end
      if (y_valid_r) begin
        duty_r <= duty_nxt;
      end
    end
  end

  // History rescale at a change of gain
  //
  // Each history value v becomes sat(R + (((v - R) * r + 2048) >>> 12)), with R = 0 and a 24-bit
  // saturation for the errors. One operand enters per cycle and passes the subtract, two 33 by 8
  // products, their sum with R and the saturation, one stage each, so y[n] staged beside the
  // history register is written back in time for the a1 issue.
  //
  // The byte products are radix 4. The subtract stage also forms 3 (v - R), and every two bits of
  // r then select 0, 1, 2 or 3 times the difference, so each byte adds four rows instead of eight.
  localparam int RESCALE_STAGES = 4;
  localparam int DIFF_W = ACC_W + 1;
  localparam int TRIPLE_W = DIFF_W + 2;
  localparam int RATIO_HALF_W = RATIO_W / 2;
  localparam int DIGIT_W = 2;
  localparam int MAX_MULTIPLE = (1 << DIGIT_W) - 1;
  localparam int RATIO_DIGITS = RATIO_W / DIGIT_W;
  localparam int HALF_DIGITS = RATIO_HALF_W / DIGIT_W;
  localparam int HALF_PRODUCT_W = DIFF_W + RATIO_HALF_W + 1;
  localparam int RESCALE_SUM_W = DIFF_W + RATIO_W + 1;
  localparam int RESCALED_W = RESCALE_SUM_W - RATIO_FRAC;
  localparam int RESCALE_SCHEDULE_W = 6;
  localparam int RESCALE_ROUND = 1 << (RATIO_FRAC - 1);
  localparam logic signed [NORM_W-1:0] NORM_MAX = {1'b0, {(NORM_W - 1) {1'b1}}};
  localparam logic signed [NORM_W-1:0] NORM_MIN = {1'b1, {(NORM_W - 1) {1'b0}}};
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  logic          [RESCALE_SCHEDULE_W-1:0] rescale_schedule_r;
  logic                                   rescale_issue;
  rescale_dest_e                          rescale_dest;
  logic signed   [             ACC_W-1:0] rescale_operand;
  logic          [    RESCALE_STAGES-1:0] rescale_valid_r;
  logic          [    RESCALE_STAGES-1:0] rescale_output_r;
  rescale_dest_e [    RESCALE_STAGES-1:0] rescale_dest_r;
  logic signed   [             ACC_W-1:0] rescale_value_r;
  logic signed   [             ACC_W-1:0] rescale_subtrahend;
  logic signed   [            DIFF_W-1:0] rescale_diff;
  logic signed   [            DIFF_W-1:0] rescale_diff_r;
  logic signed   [          TRIPLE_W-1:0] rescale_triple_r;
  logic signed   [    HALF_PRODUCT_W-1:0] rescale_low;
  logic signed   [    HALF_PRODUCT_W-1:0] rescale_high;
  logic signed   [    HALF_PRODUCT_W-1:0] rescale_low_r;
  logic signed   [    HALF_PRODUCT_W-1:0] rescale_high_r;
  logic signed   [             ACC_W-1:0] rescale_level;
  logic signed   [     RESCALE_SUM_W-1:0] rescale_sum;
  logic signed   [        RESCALED_W-1:0] rescaled_r;
  logic                                   rescaled_fits_output;
  logic                                   rescaled_fits_error;

  // Operands at s + 1, s + 2, s + 5 and s + 6, and y[n] from the clamp stage
  always_comb begin
    rescale_issue   = 1'b1;
    rescale_dest    = RESCALE_HISTORY;
    rescale_operand = history_nxt;
    if (rescale_schedule_r[0]) begin
      rescale_dest    = RESCALE_ERROR1;
      rescale_operand = ACC_W'(error1_r);
    end else if (rescale_schedule_r[1]) begin
      rescale_dest    = RESCALE_ERROR2;
      rescale_operand = ACC_W'(error2_r);
    end else if (rescale_schedule_r[4]) begin
      rescale_dest    = RESCALE_Y1;
      rescale_operand = y1_preset_r ? y0_r : y1_r;
    end else if (rescale_schedule_r[5]) begin
      rescale_dest    = RESCALE_Y2;
      rescale_operand = y2_preset_r ? y0_r : y2_r;
    end else begin
      rescale_issue = output_valid_r && change_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      rescale_schedule_r <= '0;
      rescale_valid_r    <= '0;
      rescale_output_r   <= '0;
      rescale_dest_r     <= {RESCALE_STAGES{RESCALE_HISTORY}};
    end else begin
      rescale_schedule_r <= {rescale_schedule_r[RESCALE_SCHEDULE_W-2:0], start && change};
      rescale_valid_r <= {rescale_valid_r[RESCALE_STAGES-2:0], rescale_issue};
      rescale_output_r <= {
        rescale_output_r[RESCALE_STAGES-2:0],
        (rescale_dest != RESCALE_ERROR1) && (rescale_dest != RESCALE_ERROR2)
      };
      rescale_dest_r <= {rescale_dest_r[RESCALE_STAGES-2:0], rescale_dest};
    end
  end

  assign rescale_subtrahend = rescale_output_r[0] ? level_r : '0;
  assign rescale_diff = DIFF_W'(rescale_value_r) - DIFF_W'(rescale_subtrahend);

  // Radix-4 rows, low byte first
  logic        [RATIO_DIGITS-1:0][MAX_MULTIPLE:1] ratio_select_r;
  logic signed [    TRIPLE_W-1:0]                 rescale_row    [RATIO_DIGITS];

  always_comb begin
    for (int digit = 0; digit < RATIO_DIGITS; digit++) begin
      rescale_row[digit] = ({TRIPLE_W{ratio_select_r[digit][1]}} & TRIPLE_W'(rescale_diff_r))
          | ({TRIPLE_W{ratio_select_r[digit][2]}} & (TRIPLE_W'(rescale_diff_r) <<< 1))
          | ({TRIPLE_W{ratio_select_r[digit][3]}} & rescale_triple_r);
    end
  end

  assign rescale_level = rescale_output_r[1] ? level_r : '0;

  always_comb begin
    rescale_low  = HALF_PRODUCT_W'(RESCALE_ROUND);
    rescale_high = HALF_PRODUCT_W'(rescale_level) <<< (RATIO_FRAC - RATIO_HALF_W);
    for (int digit = 0; digit < HALF_DIGITS; digit++) begin
      rescale_low += HALF_PRODUCT_W'(rescale_row[digit]) <<< (DIGIT_W * digit);
      rescale_high += HALF_PRODUCT_W'(rescale_row[HALF_DIGITS+digit]) <<< (DIGIT_W * digit);
    end
  end

  assign rescale_sum = RESCALE_SUM_W'(rescale_low_r) + (RESCALE_SUM_W'(rescale_high_r) <<< RATIO_HALF_W);

  // Rescale data carries no reset, rescale_valid_r qualifies it. The digit selects follow ratio_r
  // by a cycle, which still has them in place for the first product in s + 3.
  always_ff @(posedge i_clk) begin
    for (int digit = 0; digit < RATIO_DIGITS; digit++) begin
      for (int multiple = 1; multiple <= MAX_MULTIPLE; multiple++) begin
        ratio_select_r[digit][multiple] <= ratio_r[DIGIT_W*digit+:DIGIT_W] == DIGIT_W'(multiple);
      end
    end
    rescale_value_r <= rescale_operand;
    rescale_diff_r <= rescale_diff;
    rescale_triple_r <= TRIPLE_W'(rescale_diff) + (TRIPLE_W'(rescale_diff) <<< 1);
    rescale_low_r <= rescale_low;
    rescale_high_r <= rescale_high;
    rescaled_r <= RESCALED_W'(rescale_sum >>> RATIO_FRAC);
  end

  assign rescaled_fits_output = (&rescaled_r[RESCALED_W-1:ACC_W-1])
                             || !(|rescaled_r[RESCALED_W-1:ACC_W-1]);
  assign rescaled_fits_error = (&rescaled_r[RESCALED_W-1:NORM_W-1])
                            || !(|rescaled_r[RESCALED_W-1:NORM_W-1]);

  always_comb begin
    if (rescaled_fits_output) begin
      rescaled_output = rescaled_r[ACC_W-1:0];
    end else begin
      rescaled_output = rescaled_r[RESCALED_W-1] ? ACC_MIN : ACC_MAX;
    end
    if (rescaled_fits_error) begin
      rescaled_error = rescaled_r[NORM_W-1:0];
    end else begin
      rescaled_error = rescaled_r[RESCALED_W-1] ? NORM_MIN : NORM_MAX;
    end
  end

  assign rescale_write      = rescale_valid_r[RESCALE_STAGES-1];
  assign rescale_write_dest = rescale_dest_r[RESCALE_STAGES-1];

  // Duty average, A += ((d << 10) - A) >>> 8 in two steps from the traced duty
  //
  // A duty counts only when it is the filter's own output, within the limits and without boost.
  // Once a run sample near the target with the valley flag set has given such a duty, a duty also
  // needs the flag, because at light load the stages apply more than the traced duty.
  localparam int AVERAGE_STEP_W = AVERAGE_W + 1 - AVERAGE_SHIFT;

  logic signed [       AVERAGE_W:0] average_diff;
  logic                             counts;
  logic                             loaded_r;
  logic                             average_step_valid_r;
  logic signed [AVERAGE_STEP_W-1:0] average_step_r;

  assign average_diff = $signed({1'b0, duty_r, {AVERAGE_FRAC{1'b0}}}) - $signed({1'b0, average_r});
  assign counts = within_limits_r && (boost_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      average_r            <= '0;
      loaded_r             <= 1'b0;
      average_step_valid_r <= 1'b0;
      average_step_r       <= '0;
    end else begin
      average_step_valid_r <= duty_valid_r && counts && (cur_r.valley || !loaded_r);
      if (duty_valid_r) begin
        average_step_r <= AVERAGE_STEP_W'(average_diff >>> AVERAGE_SHIFT);
      end
      if (duty_valid_r && counts && error_small_r && !cur_r.soft_start && cur_r.valley) begin
        loaded_r <= 1'b1;
      end
      if (preset_done) begin
        average_r <= {preset_duty, {AVERAGE_FRAC{1'b0}}};
      end else if (average_step_valid_r) begin
        average_r <= AVERAGE_W'($signed({1'b0, average_r}) + (AVERAGE_W + 1)'(average_step_r));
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

  // Both normalized errors are ready for their issues
  logic output_ready_r;
  logic history_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      output_ready_r  <= 1'b0;
      history_ready_r <= 1'b0;
    end else if (start) begin
      output_ready_r  <= 1'b0;
      history_ready_r <= 1'b0;
    end else begin
      output_ready_r  <= output_ready_r || output_error_valid;
      history_ready_r <= history_ready_r || history_error_valid;
    end
  end

  property p_output_error_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && (o_issue_op == OP_B0) |-> output_error_valid || output_ready_r;
  endproperty
  a_output_error_ready :
  assert property (p_output_error_ready);

  property p_history_error_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_issue_valid && (o_issue_op == OP_B1)) || shift_history |-> history_ready_r;
  endproperty
  a_history_error_ready :
  assert property (p_history_error_ready);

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

  // Traced duty against the clamp of the same output, boost included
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

  property p_duty_clamped;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_duty_valid |-> check_trace_valid_r[2] && (o_duty == check_trace_r[2]);
  endproperty
  a_duty_clamped :
  assert property (p_duty_clamped);

  // Change of gain by the gain values, and both normalized errors with a plain multiply
  function automatic logic signed [NORM_W-1:0] check_normalize(input logic signed [ERR_W-1:0] value,
                                                               input logic [GAIN_W-1:0] scale);
    longint scaled;
    scaled = (longint'(value) * longint'(scale) + 64'sd8) >>> (GAIN_FRAC - NORM_FRAC);
    if (scaled > longint'(NORM_MAX)) begin
      return NORM_MAX;
    end else if (scaled < longint'(NORM_MIN)) begin
      return NORM_MIN;
    end
    return NORM_W'(scaled);
  endfunction

  logic                     check_started_r;
  logic                     check_update_r;
  logic                     check_change_r;
  logic        [GAIN_W-1:0] check_last_gain_r;
  logic signed [ ERR_W-1:0] check_error_r;
  logic        [GAIN_W-1:0] check_output_gain_r;
  logic        [GAIN_W-1:0] check_history_gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      check_started_r      <= 1'b0;
      check_update_r       <= 1'b0;
      check_change_r       <= 1'b0;
      check_last_gain_r    <= '0;
      check_error_r        <= '0;
      check_output_gain_r  <= '0;
      check_history_gain_r <= '0;
    end else begin
      check_update_r <= start;
      if (start) begin
        check_started_r      <= 1'b1;
        check_change_r       <= check_started_r && (start_sample.gain != check_last_gain_r);
        check_last_gain_r    <= start_sample.gain;
        check_error_r        <= start_sample.error;
        check_output_gain_r  <= check_started_r ? check_last_gain_r : start_sample.gain;
        check_history_gain_r <= start_sample.gain;
      end
    end
  end

  property p_change_flag;
    @(posedge i_clk) disable iff (!i_rst_n) check_update_r |-> change_r == check_change_r;
  endproperty
  a_change_flag :
  assert property (p_change_flag);

  property p_output_error_value;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && (o_issue_op == OP_B0)
    |-> issue_error == check_normalize(
        check_error_r, check_output_gain_r
    );
  endproperty
  a_output_error_value :
  assert property (p_output_error_value);

  property p_history_error_value;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && (o_issue_op == OP_B1)
    |-> issue_error == check_normalize(
        check_error_r, check_history_gain_r
    );
  endproperty
  a_history_error_value :
  assert property (p_history_error_value);

  // Facts of each hand-over, carried through the hold to the start of its update
  logic   check_hand_soft;
  longint check_hand_level;
  logic   check_hold_soft_r;
  logic   check_hold_valley_r;
  longint check_hold_level_r;
  logic   check_start_soft_r;
  logic   check_start_valley_r;
  longint check_start_level_r;

  assign check_hand_soft  = i_rail_state == RAIL_SOFT_START;
  assign check_hand_level = longint'(i_target) - longint'(droop);

  always_ff @(posedge i_clk) begin
    if (sample_in && (hold_valid_r || active_r)) begin
      check_hold_soft_r   <= check_hand_soft;
      check_hold_valley_r <= valley;
      check_hold_level_r  <= check_hand_level;
    end
    if (start) begin
      check_start_soft_r   <= hold_valid_r ? check_hold_soft_r : check_hand_soft;
      check_start_valley_r <= hold_valid_r ? check_hold_valley_r : valley;
      check_start_level_r  <= hold_valid_r ? check_hold_level_r : check_hand_level;
    end
  end

  property p_soft_start_latched;
    @(posedge i_clk) disable iff (!i_rst_n) start |=> cur_r.soft_start == check_start_soft_r;
  endproperty
  a_soft_start_latched :
  assert property (p_soft_start_latched);

  // History of every output against the rule
  longint                  check_u;
  longint                  check_lo;
  longint                  check_hi;
  longint                  check_f;
  logic                    check_pinned;
  logic                    check_pinning;
  logic                    check_pinning_r;
  logic                    check_frozen;
  logic                    check_inside;
  longint                  check_history;
  logic                    check_frozen_r;
  logic                    check_inside_r;
  logic                    check_history_valid_r;
  longint                  check_history_r;
  logic signed [ACC_W-1:0] check_partial_r;

  always_comb begin
    check_u = longint'(output_r);
    check_lo = longint'(cur_r.duty_min) * (longint'(1) << DUTY_SHIFT);
    check_hi = longint'(cur_r.duty_max) * (longint'(1) << DUTY_SHIFT);
    check_f = longint'(output_error);
    check_pinned = (cur_r.duty_min <= cur_r.duty_max) && (check_u > check_hi) && (check_f > 0)
        && (check_start_soft_r || check_pinning_r);
    check_pinning = (check_pinning_r || check_pinned
        || ((cur_r.duty_min > cur_r.duty_max) && (check_f > 0)))
        && ((check_f > 0) || (check_u > check_hi));
    check_frozen = (cur_r.duty_min <= cur_r.duty_max) && !check_pinned
        && (((check_u < check_lo) && (check_f < 0)) || ((check_u > check_hi) && (check_f > 0)));
    check_inside = (check_lo <= check_u) && (check_u <= check_hi);
    if ((cur_r.duty_min > cur_r.duty_max) || check_pinned) begin
      check_history = check_hi;
    end else if (check_frozen) begin
      check_history = longint'(check_partial_r);
    end else begin
      check_history = check_u;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      check_partial_r       <= '0;
      check_pinning_r       <= 1'b0;
      check_frozen_r        <= 1'b0;
      check_inside_r        <= 1'b0;
      check_history_valid_r <= 1'b0;
      check_history_r       <= '0;
    end else begin
      if (product_valid_r && (product_op_r == OP_B0)) begin
        check_partial_r <= partial_r;
      end
      check_history_valid_r <= output_valid_r;
      if (output_valid_r) begin
        check_pinning_r <= check_pinning;
        check_frozen_r  <= check_frozen;
        check_inside_r  <= check_inside;
        check_history_r <= check_history;
      end
    end
  end

  property p_history_rule;
    @(posedge i_clk) disable iff (!i_rst_n)
    check_history_valid_r
    |-> (frozen_r == check_frozen_r) && (pinning_r == check_pinning_r)
        && (longint'(history_r) == check_history_r);
  endproperty
  a_history_rule :
  assert property (p_history_rule);

  // A frozen output leaves p[n] in the history, starts the next partial from 0 and shifts in a
  // zero error
  logic                     check_b1_r;
  logic signed [ ACC_W-1:0] check_b1_partial_r;
  logic                     check_shift_r;
  logic signed [NORM_W-1:0] check_shift_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      check_b1_r          <= 1'b0;
      check_b1_partial_r  <= '0;
      check_shift_r       <= 1'b0;
      check_shift_error_r <= '0;
    end else begin
      check_b1_r          <= product_valid_r && (product_op_r == OP_B1);
      check_b1_partial_r  <= check_frozen_r ? '0 : product_r;
      check_shift_r       <= shift_history;
      check_shift_error_r <= check_frozen_r ? '0 : history_error;
    end
  end

  property p_frozen_history;
    @(posedge i_clk) disable iff (!i_rst_n)
    check_history_valid_r && check_frozen_r |-> history_r == check_partial_r;
  endproperty
  a_frozen_history :
  assert property (p_frozen_history);

  property p_frozen_partial;
    @(posedge i_clk) disable iff (!i_rst_n) check_b1_r |-> partial_r == check_b1_partial_r;
  endproperty
  a_frozen_partial :
  assert property (p_frozen_partial);

  property p_frozen_error;
    @(posedge i_clk) disable iff (!i_rst_n) check_shift_r |-> error1_r == check_shift_error_r;
  endproperty
  a_frozen_error :
  assert property (p_frozen_error);

  // Level of every update after the first, from T - D of its own hand-over, and the duty average,
  // which takes only duties that count and, once a run duty near the target has counted with the
  // valley flag, needs the flag
  longint check_level_code;
  longint check_level;
  int     check_magnitude;
  logic   check_counts;
  logic   check_learn;
  logic   check_loaded_r;
  longint check_average;

  assign check_level_code = (check_start_level_r > 0) ? check_start_level_r : 0;
  assign check_level = (cur_r.vin_gain != '0)
      ? ((check_level_code * longint'(cur_r.vin_gain)) >>> VIN_GAIN_FRAC) <<< DUTY_SHIFT
      : longint'(average_r) <<< LEVEL_SHIFT;
  assign check_magnitude = (cur_r.error < 0) ? -int'(cur_r.error) : int'(cur_r.error);
  assign check_counts = check_inside_r
      && !(cur_r.boost_enable && (check_magnitude > int'(cur_r.boost_threshold)));
  assign check_learn = check_counts && (check_start_valley_r || !check_loaded_r);
  assign check_average = !check_learn ? longint'(average_r) : longint'(average_r)
      + (((longint'(duty_r) <<< AVERAGE_FRAC) - longint'(average_r)) >>> AVERAGE_SHIFT);

  logic         check_level_valid_r;
  longint       check_level_r;
  logic   [1:0] check_average_valid_r;
  longint       check_average_r;
  logic         check_learn_r;
  longint       check_average_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      check_level_valid_r    <= 1'b0;
      check_level_r          <= '0;
      check_average_valid_r  <= '0;
      check_average_r        <= '0;
      check_learn_r          <= 1'b0;
      check_loaded_r         <= 1'b0;
      check_average_before_r <= '0;
    end else begin
      check_level_valid_r   <= level_done;
      check_level_r         <= check_level;
      check_average_valid_r <= {check_average_valid_r[0], duty_valid_r};
      if (duty_valid_r) begin
        check_average_r        <= check_average;
        check_learn_r          <= check_learn;
        check_average_before_r <= longint'(average_r);
        if (check_counts && (check_magnitude <= RECORD_ERROR) && !check_start_soft_r
            && check_start_valley_r) begin
          check_loaded_r <= 1'b1;
        end
      end
    end
  end

  property p_level_value;
    @(posedge i_clk) disable iff (!i_rst_n)
    check_level_valid_r |-> longint'(level_r) == check_level_r;
  endproperty
  a_level_value :
  assert property (p_level_value);

  property p_average_update;
    @(posedge i_clk) disable iff (!i_rst_n)
    check_average_valid_r[1] |-> longint'(average_r) == check_average_r;
  endproperty
  a_average_update :
  assert property (p_average_update);

  property p_average_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    check_average_valid_r[1] && !check_learn_r |-> longint'(average_r) == check_average_before_r;
  endproperty
  a_average_held :
  assert property (p_average_held);

  property p_average_loaded;
    @(posedge i_clk) disable iff (!i_rst_n) loaded_r == check_loaded_r;
  endproperty
  a_average_loaded :
  assert property (p_average_loaded);

  property p_average_preset;
    @(posedge i_clk) disable iff (!i_rst_n)
    preset_load_r |-> average_r == AVERAGE_W'(y0_r >>> LEVEL_SHIFT);
  endproperty
  a_average_preset :
  assert property (p_average_preset);

  // Every rescaled value against the rule, computed here with a plain multiply from the staged
  // operand, written once per change and before the issue that reads it
  logic signed   [RESCALE_STAGES-1:1][ACC_W-1:0] check_rescale_value_r;
  longint                                        check_rescale_level;
  longint                                        check_rescale_total;
  longint                                        check_rescale_result;
  logic                                          check_rescale_write_r;
  rescale_dest_e                                 check_rescale_dest_r;
  longint                                        check_rescale_result_r;
  logic          [               4:0]            check_rescaled_r;
  logic                                          check_issue_rescaled;
  logic signed   [         ACC_W-1:0]            check_rescale_register;

  always_comb begin
    check_rescale_level = rescale_output_r[RESCALE_STAGES-1] ? longint'(level_r) : 0;
    check_rescale_total = check_rescale_level +
        (((longint'($signed(check_rescale_value_r[RESCALE_STAGES-1])) - check_rescale_level) *
          longint'(ratio_r) + (longint'(1) <<< (RATIO_FRAC - 1))) >>> RATIO_FRAC);
    if (rescale_output_r[RESCALE_STAGES-1]) begin
      check_rescale_result = (check_rescale_total > longint'(ACC_MAX)) ? longint'(ACC_MAX)
          : ((check_rescale_total < longint'(ACC_MIN)) ? longint'(ACC_MIN) : check_rescale_total);
    end else begin
      check_rescale_result = (check_rescale_total > longint'(NORM_MAX)) ? longint'(NORM_MAX)
          : ((check_rescale_total < longint'(NORM_MIN)) ? longint'(NORM_MIN) : check_rescale_total);
    end
  end

  always_comb begin
    case (check_rescale_dest_r)
      RESCALE_ERROR1: check_rescale_register = ACC_W'(error1_r);
      RESCALE_ERROR2: check_rescale_register = ACC_W'(error2_r);
      RESCALE_Y1:     check_rescale_register = y1_r;
      RESCALE_Y2:     check_rescale_register = y2_r;
      default:        check_rescale_register = history_r;
    endcase
  end

  always_comb begin
    case (o_issue_op)
      OP_B2:   check_issue_rescaled = check_rescaled_r[RESCALE_ERROR1];
      OP_B3:   check_issue_rescaled = check_rescaled_r[RESCALE_ERROR2];
      OP_A2:   check_issue_rescaled = check_rescaled_r[RESCALE_Y1];
      OP_A3:   check_issue_rescaled = check_rescaled_r[RESCALE_Y2];
      OP_A1:   check_issue_rescaled = check_rescaled_r[RESCALE_HISTORY];
      default: check_issue_rescaled = 1'b1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accept) begin
      check_rescale_value_r  <= '0;
      check_rescale_write_r  <= 1'b0;
      check_rescale_dest_r   <= RESCALE_HISTORY;
      check_rescale_result_r <= '0;
      check_rescaled_r       <= '0;
    end else begin
      check_rescale_value_r  <= {check_rescale_value_r[RESCALE_STAGES-2:1], rescale_value_r};
      check_rescale_write_r  <= rescale_write;
      check_rescale_dest_r   <= rescale_write_dest;
      check_rescale_result_r <= check_rescale_result;
      if (start) begin
        check_rescaled_r <= '0;
      end else if (rescale_write) begin
        check_rescaled_r[rescale_write_dest] <= 1'b1;
      end
    end
  end

  property p_rescale_value;
    @(posedge i_clk) disable iff (!i_rst_n)
    check_rescale_write_r |-> longint'(check_rescale_register) == check_rescale_result_r;
  endproperty
  a_rescale_value :
  assert property (p_rescale_value);

  property p_rescale_staged_history;
    @(posedge i_clk) disable iff (!i_rst_n)
    rescale_valid_r[0] && (rescale_dest_r[0] == RESCALE_HISTORY) |-> rescale_value_r == history_r;
  endproperty
  a_rescale_staged_history :
  assert property (p_rescale_staged_history);

  property p_rescale_once;
    @(posedge i_clk) disable iff (!i_rst_n)
    rescale_write |-> check_change_r && !check_rescaled_r[rescale_write_dest];
  endproperty
  a_rescale_once :
  assert property (p_rescale_once);

  property p_rescale_before_issue;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && check_change_r |-> check_issue_rescaled;
  endproperty
  a_rescale_before_issue :
  assert property (p_rescale_before_issue);

  // The digit selects lag ratio_r by a cycle, so the ratio must already be in ratio_r when an
  // operand enters the subtract
  property p_rescale_ratio_settled;
    @(posedge i_clk) disable iff (!i_rst_n) rescale_valid_r[0] |-> ratio_r == ratio;
  endproperty
  a_rescale_ratio_settled :
  assert property (p_rescale_ratio_settled);

  property p_rescale_write_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
    rescale_write |-> !shift_history && !preset_start
        && ((rescale_write_dest != RESCALE_HISTORY) || !output_valid_r);
  endproperty
  a_rescale_write_apart :
  assert property (p_rescale_write_apart);

  // The low half of a sum is formed a cycle ahead, so no product may arrive while the partial
  // takes another product
  property p_product_spacing;
    @(posedge i_clk) disable iff (!i_rst_n)
    accept && product_valid_r && (product_op_r != OP_B0) |-> !i_product_valid;
  endproperty
  a_product_spacing :
  assert property (p_product_spacing);
`endif

endmodule
