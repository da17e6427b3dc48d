// Per-phase modulator. The phase counts its own period, normally P, and lengthens or shortens it
// by at most P/4 until it starts when the master counter equals its offset. Edges come from
// comparing the dithered width with two counters that step by two per cycle, so the compare
// register holds the width itself. The output stage keeps dead time and minimum on and off times
// with its own counters, whatever the modulator asks for. A width between SKIP and MIN_ON pulses at
// MIN_ON in just enough periods to average the width. A period that starts during a rising soft
// start never turns the low side on, so a pre-biased output is not pulled down, and a skipped
// period of a descending rail sinks current through its first half.
module nvr_dpwm_phase
  import nvr_pkg::*;
#(
    parameter int PHASE_INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Rail settings and state
    input logic        [PERIOD_W-1:0] i_period,
    input logic        [TIMING_W-1:0] i_min_on,
    input logic        [TIMING_W-1:0] i_min_off,
    input logic        [  DEAD_W-1:0] i_dead_time,
    input logic        [TIMING_W-1:0] i_skip_threshold,
    input logic                       i_diode_emulation,
    input rail_state_e                i_rail_state,
    input prot_state_e                i_prot_state,
    input logic                       i_soft_rising,
    input logic                       i_descending,
    input logic                       i_counting_nxt,
    input logic        [PERIOD_W-1:0] i_master_count,
    input logic        [PERIOD_W-1:0] i_master_count_nxt,
    input logic        [ONTIME_W-1:0] i_ontime,
    input logic        [PERIOD_W-1:0] i_fresh_limit,
    input logic signed [PERIOD_W+1:0] i_fresh_rise_start,
    input logic signed [PERIOD_W+1:0] i_fresh_fall_start,

    // Phase inputs
    input logic signed  [  TRIM_W-1:0] i_share_trim,
    input phase_state_e                i_phase_state,
    input logic         [PERIOD_W-1:0] i_phase_offset,
    input logic                        i_isolated,
    input logic                        i_oc_cut,

    // Events and status
    output logic o_start,
    output logic o_skipped,
    output logic o_rise,
    output logic o_fall,
    output logic o_blank,
    output logic o_running,
    output logic o_settled,
    output logic o_shed_done,

    // Power stage
    output logic o_pwm_high,
    output logic o_pwm_low,
    output logic o_stage_en
);

  localparam int WIDTH_W = PERIOD_W + 1;
  localparam int POS_W = PERIOD_W + 2;
  localparam int SUM_W = ONTIME_W + 2;
  localparam int HIGH_GAP_W = TIMING_W;
  localparam int LOW_GAP_W = DEAD_W;
  localparam int HIGH_TIME_W = TIMING_W;
  localparam logic [ONTIME_W-1:0] ONTIME_MAX = '1;
  localparam logic [HIGH_GAP_W-1:0] HIGH_GAP_MAX = '1;
  localparam logic [LOW_GAP_W-1:0] LOW_GAP_MAX = '1;
  localparam logic [HIGH_TIME_W-1:0] HIGH_TIME_MAX = '1;
  localparam int ELAPSED_W = 3;
  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = '1;
  localparam logic [ELAPSED_W-1:0] REBASE_WINDOW = 3'd3;
  localparam int HOLD_W = 2;
  localparam logic [HOLD_W-1:0] ARM_HOLD = 2'd2;

  // Rail and phase conditions
  logic rail_drives;
  logic member;
  logic isolate;
  logic crowbar;
  logic drive;

  assign rail_drives = ((i_rail_state == RAIL_SOFT_START) || (i_rail_state == RAIL_RUN)) &&
                       (i_prot_state == PROT_NORMAL);
  assign member = (i_phase_state == PHASE_ACTIVE) || (i_phase_state == PHASE_SHED);
  assign isolate = i_isolated || (i_phase_state == PHASE_ISOLATED);

  // Period state
  logic                          running_r;
  logic                          running_nxt;
  logic        [   PERIOD_W-1:0] remain_r;
  logic        [   PERIOD_W-1:0] remain_nxt;
  logic        [   PERIOD_W-1:0] base_period_r;
  logic        [   PERIOD_W-1:0] base_period_nxt;
  logic        [   PERIOD_W-1:0] limit_r;
  logic        [   PERIOD_W-1:0] limit_nxt;
  logic signed [      POS_W-1:0] rise_pos_r;
  logic signed [      POS_W-1:0] rise_pos_nxt;
  logic signed [      POS_W-1:0] fall_pos_r;
  logic signed [      POS_W-1:0] fall_pos_nxt;
  logic        [   DITHER_W-1:0] period_index_r;
  logic        [   DITHER_W-1:0] period_index_nxt;
  logic                          last;
  logic                          start_first;
  logic                          start_now;
  logic                          shed_end;

  // Next-period prediction pipeline
  logic        [   PERIOD_W-1:0] predict_start_r;
  logic        [   PERIOD_W-1:0] predict_period1_r;
  logic signed [   PERIOD_W+1:0] predict_miss_r;
  logic        [   PERIOD_W-1:0] predict_period2_r;
  logic        [   PERIOD_W-1:0] predict_length_r;
  logic        [   PERIOD_W-1:0] predict_period3_r;
  logic        [   PERIOD_W-1:0] next_length_r;
  logic        [   PERIOD_W-1:0] next_period_r;
  logic        [   PERIOD_W-1:0] next_limit_r;
  logic signed [      POS_W-1:0] next_rise_pos_r;
  logic signed [      POS_W-1:0] next_fall_pos_r;

  // Width pipeline
  logic                          frozen;
  logic        [   ONTIME_W-1:0] ontime_r;
  logic        [   ONTIME_W-1:0] ontime_nxt;
  logic        [   PERIOD_W-1:0] width_r;
  logic        [   PERIOD_W-1:0] width_nxt;
  logic                          skip_r;
  logic                          skip_nxt;
  logic                          skip_now;
  logic                          zero_width;
  logic                          skip_follow;
  logic                          new_period_r;

  // Light-load count
  logic                          decide_again;
  logic                          redecide;
  logic                          light_decide;
  logic                          light_band;
  logic                          light_pulse;
  logic        [   TIMING_W-1:0] light_start;
  logic        [   TIMING_W-1:0] light_operand;
  logic        [   TIMING_W-1:0] light_next;
  logic        [   TIMING_W-1:0] light_count_r;
  logic        [   TIMING_W-1:0] light_count_nxt;
  logic        [   TIMING_W-1:0] light_base_r;
  logic        [   TIMING_W-1:0] light_base_nxt;

  // Edge state
  logic                          period_drive_r;
  logic                          period_drive_nxt;
  logic                          rise_done_r;
  logic                          rise_done_nxt;
  logic                          pulse_seen_r;
  logic                          pulse_seen_nxt;
  logic                          oc_block_r;
  logic                          oc_block_nxt;
  logic                          carry_r;
  logic                          carry_nxt;
  logic                          pending_r;
  logic                          pending_nxt;
  logic        [     DEAD_W-1:0] pending_count_r;
  logic        [     DEAD_W-1:0] pending_count_nxt;
  logic                          pulsed_r;
  logic                          pulsed_nxt;
  logic                          soft_period_r;
  logic                          soft_now;
  logic                          sink_low_r;
  logic                          sink_low_now;
  logic                          sink_window;
  logic                          shed_finished_r;
  logic                          shed_finished_nxt;
  logic        [  ELAPSED_W-1:0] elapsed_r;
  logic        [  ELAPSED_W-1:0] elapsed_nxt;
  logic                          at_zero_r;
  logic                          at_zero_nxt;
  logic                          rebase_r;
  logic                          rebase_candidate;
  logic                          rebase_apply;
  logic        [     HOLD_W-1:0] arm_hold_r;
  logic        [     HOLD_W-1:0] arm_hold_nxt;
  logic                          arm;
  logic                          rise_go;
  logic                          fall_go;
  logic                          fall_reached;
  logic                          min_on_met;
  logic                          hold_off;

  // Output stage
  logic                          high_r;
  logic                          high_nxt;
  logic                          low_r;
  logic                          low_nxt;
  logic                          enable_r;
  logic                          enable_nxt;
  logic                          drive_enable;
  logic        [ HIGH_GAP_W-1:0] high_gap_r;
  logic        [ HIGH_GAP_W-1:0] high_gap_nxt;
  logic        [  LOW_GAP_W-1:0] low_gap_r;
  logic        [  LOW_GAP_W-1:0] low_gap_nxt;
  logic        [HIGH_TIME_W-1:0] high_time_r;
  logic        [HIGH_TIME_W-1:0] high_time_nxt;

  // Event outputs
  logic                          start_r;
  logic                          skipped_r;
  logic                          rise_r;
  logic                          fall_r;
  logic                          blank_r;
  logic                          shed_done_r;

  assign crowbar = (i_prot_state == PROT_CROWBAR) && enable_r && !isolate;

  // Soft start mode, taken with the rail state at the period start
  assign soft_now = start_now ? i_soft_rising : soft_period_r;

  // Sink mode, taken in the same cycle as the soft start mode. Only a skipped period of a driving
  // phase sinks, and a phase that starts running sinks from its first count, a cycle before its
  // drive condition is up.
  assign sink_low_now = start_now ? (i_descending && !i_soft_rising && skip_now && rail_drives &&
                                     member && !isolate) : sink_low_r;

  // A shed period drives nothing in its last count, so a phase taken back in that cycle never
  // releases a rise that the end of the shed would cut at once
  assign drive = running_r && rail_drives && member && !isolate && !shed_end;

  // Period start and end
  assign last = running_r && (remain_r == PERIOD_W'(1));
  assign start_first = !running_r && (i_phase_state == PHASE_ACTIVE) && !isolate &&
                       i_counting_nxt && (i_master_count_nxt == i_phase_offset);

  // A shed phase still high at its period end (only with MIN_ON above half a period) runs on
  // one more period, so the pulse is never cut short.
  assign shed_end = (i_phase_state == PHASE_SHED) && !shed_finished_r &&
                    (!running_r || (last && !high_r));

  always_comb begin
    running_nxt = running_r || start_first;
    if (!i_counting_nxt || isolate || !member || shed_end) begin
      running_nxt = 1'b0;
    end
  end

  assign start_now = start_first || (last && running_nxt);

  // Prediction of where the next period starts. The master count at the next start is the
  // present count plus the cycles left, so the pipeline can run a few cycles stale.
  logic        [  PERIOD_W:0] start_sum;
  logic signed [PERIOD_W+1:0] start_wrap;
  logic signed [PERIOD_W+1:0] miss;
  logic signed [PERIOD_W+1:0] miss_twice;
  logic signed [PERIOD_W+1:0] miss_wrapped;
  logic signed [PERIOD_W+1:0] period_signed;
  logic signed [PERIOD_W+1:0] quarter;
  logic signed [PERIOD_W+1:0] miss_limited;
  logic signed [PERIOD_W+1:0] length_signed;

  always_comb begin
    start_sum  = {1'b0, i_master_count} + {1'b0, remain_r};
    start_wrap = $signed({1'b0, start_sum}) - $signed({2'b0, i_period});
  end

  always_comb begin
    period_signed = $signed({2'b0, predict_period1_r});
    miss = $signed({2'b0, i_phase_offset}) - $signed({2'b0, predict_start_r});
    miss_twice = miss <<< 1;
    miss_wrapped = miss;
    if (miss_twice > period_signed) begin
      miss_wrapped = miss - period_signed;
    end else if (miss_twice <= -period_signed) begin
      miss_wrapped = miss + period_signed;
    end
  end

  always_comb begin
    quarter = $signed({2'b0, predict_period2_r >> 2});
    miss_limited = predict_miss_r;
    if (predict_miss_r > quarter) begin
      miss_limited = quarter;
    end else if (predict_miss_r < -quarter) begin
      miss_limited = -quarter;
    end
    length_signed = $signed({2'b0, predict_period2_r});
    if (running_r) begin
      length_signed = length_signed + miss_limited;
    end
  end

  // Width limit of the period, and the compare counters at its first cycle
  logic        [PERIOD_W-1:0] predict_limit;
  logic signed [   POS_W-1:0] predict_rise_start;
  logic signed [   POS_W-1:0] predict_fall_start;

  nvr_dpwm_geometry u_geometry (
      .i_length    (predict_length_r),
      .i_min_off   (i_min_off),
      .i_dead_time (i_dead_time),
      .o_limit     (predict_limit),
      .o_rise_start(predict_rise_start),
      .o_fall_start(predict_fall_start)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      predict_start_r   <= '0;
      predict_period1_r <= PERIOD_W'(PERIOD_RESET);
      predict_miss_r    <= '0;
      predict_period2_r <= PERIOD_W'(PERIOD_RESET);
      predict_length_r  <= PERIOD_W'(PERIOD_RESET);
      predict_period3_r <= PERIOD_W'(PERIOD_RESET);
      next_length_r     <= PERIOD_W'(PERIOD_RESET);
      next_period_r     <= PERIOD_W'(PERIOD_RESET);
      next_limit_r      <= '0;
      next_rise_pos_r   <= '0;
      next_fall_pos_r   <= '0;
    end else begin
      predict_start_r   <= (start_wrap < 0) ? start_sum[PERIOD_W-1:0] : start_wrap[PERIOD_W-1:0];
      predict_period1_r <= i_period;
      predict_miss_r    <= miss_wrapped;
      predict_period2_r <= predict_period1_r;
      predict_length_r  <= length_signed[PERIOD_W-1:0];
      predict_period3_r <= predict_period2_r;
      next_length_r     <= predict_length_r;
      next_period_r     <= predict_period3_r;
      next_limit_r      <= predict_limit;
      next_rise_pos_r   <= predict_rise_start;
      next_fall_pos_r   <= predict_fall_start;
    end
  end

  // Stage one of the width: on-time plus trim, clamped. A phase finishing an old-length period
  // after a change of P keeps the on-time it had, because the incoming one is for the new P.
  logic signed [SUM_W-1:0] ontime_sum;

  assign frozen = running_r && (base_period_r != i_period);

  always_comb begin
    ontime_sum = $signed({2'b0, i_ontime}) + SUM_W'(i_share_trim);
    ontime_nxt = ontime_sum[ONTIME_W-1:0];
    if (ontime_sum < 0) begin
      ontime_nxt = '0;
    end else if (ontime_sum > $signed({2'b0, ONTIME_MAX})) begin
      ontime_nxt = ONTIME_MAX;
    end
    if (frozen) begin
      ontime_nxt = ontime_r;
    end
  end

  // Stage two: dither, skip and limits. In the last cycle of a period it already uses the next
  // period's index and limit, so the compare register is right from the first count.
  logic                use_next;
  logic [DITHER_W-1:0] index_sel;
  logic [PERIOD_W-1:0] limit_sel;
  logic                dither_add;
  logic [ WIDTH_W-1:0] width_dithered;

  assign use_next = !running_r || last;

  always_comb begin
    index_sel = running_r ? period_index_r + 1'b1 : '0;
    limit_sel = next_limit_r;
    if (!use_next) begin
      index_sel = period_index_r;
      limit_sel = limit_r;
    end
  end

  always_comb begin
    dither_add = bitrev4(index_sel) < ontime_r[DITHER_W-1:0];
    width_dithered = {1'b0, ontime_r[ONTIME_W-1:DITHER_W]} + WIDTH_W'(dither_add);
    if ({3'b0, i_min_on} > limit_sel) begin
      width_nxt = limit_sel;
    end else if (width_dithered < WIDTH_W'(i_min_on)) begin
      width_nxt = PERIOD_W'(i_min_on);
    end else if (width_dithered > {1'b0, limit_sel}) begin
      width_nxt = limit_sel;
    end else begin
      width_nxt = width_dithered[PERIOD_W-1:0];
    end
    zero_width = (width_dithered == '0) && (i_min_on == '0);
    skip_now = (width_dithered < WIDTH_W'(i_skip_threshold)) || (limit_sel == '0) || zero_width ||
               (light_band && !light_pulse);
  end

  // Light-load decision. In the band the integer part is below MIN_ON, so its low TIMING_W bits
  // are all of it, and the dither bit enters as a carry to keep the decision as shallow as the
  // width limits.
  localparam int LIGHT_W = TIMING_W + 2;

  logic        [TIMING_W-1:0] light_width;
  logic signed [ LIGHT_W-1:0] light_excess;
  logic signed [ LIGHT_W-1:0] light_surplus;

  always_comb begin
    light_width = ontime_r[DITHER_W+:TIMING_W];
    light_band = (width_dithered >= WIDTH_W'(i_skip_threshold)) &&
                 (width_dithered < WIDTH_W'(i_min_on));
    light_excess = $signed({2'b0, light_operand}) + $signed({2'b0, light_width}) +
        LIGHT_W'(dither_add) - $signed({2'b0, i_min_on});
    light_surplus = light_excess - $signed({2'b0, i_min_on});
    light_pulse = light_excess >= 0;

    // Without a pulse the sum stays below MIN_ON, so it fits the count
    light_next = light_operand + light_width + TIMING_W'(dither_add);

    // Held below a lowered MIN_ON, so a setting change cannot release a run of pulses
    if (light_surplus >= 0) begin
      light_next = i_min_on - 1'b1;
    end else if (light_pulse) begin
      light_next = light_excess[TIMING_W-1:0];
    end
  end

  // The skip decision holds from the period start, so a duty that rises in a skipped period
  // waits for the next one. A period that takes a new P decides again until its new on-time has
  // passed both width stages, and so does a period moved onto a new P until it may arm. A width
  // of zero still skips at once, because the edge counters would give it one count. A skipped
  // sink period never decides again, because its low side is already on.
  assign decide_again = !sink_low_r && (rebase_r || (arm_hold_r != '0) ||
                        (new_period_r && (elapsed_r < ELAPSED_W'(2))));
  assign skip_follow = start_now || !running_r || decide_again;
  assign skip_nxt = skip_follow ? skip_now : (skip_r || zero_width);

  // The count moves once per period. A period that decides again starts over from the count it
  // began with, so only its last decision counts.
  assign redecide = running_r && !last && decide_again;
  assign light_decide = start_now || redecide;

  // Start value of the count. Phases that start together would otherwise skip the same periods.
  localparam int LIGHT_SCALED_W = TIMING_W + DITHER_W;
  localparam logic [DITHER_W-1:0] LIGHT_STEP = bitrev4(DITHER_W'(PHASE_INDEX));

  assign light_start = TIMING_W'((LIGHT_SCALED_W'(i_min_on) * LIGHT_SCALED_W'(LIGHT_STEP)) >> DITHER_W);

  assign light_operand = redecide ? light_base_r : light_count_r;

  always_comb begin
    light_base_nxt  = start_now ? light_operand : light_base_r;
    light_count_nxt = light_count_r;
    if (light_decide) begin
      light_count_nxt = light_band ? light_next : light_operand;
    end
    // A stopped phase holds the start value, so the multiply stays off the decision path. The
    // first decision therefore sees the MIN_ON of the cycle before its start cycle.
    if (!running_nxt) begin
      light_base_nxt  = '0;
      light_count_nxt = light_start;
    end
  end

  // Edge decisions, one cycle ahead of the outputs
  logic signed [POS_W-1:0] width_signed;

  assign width_signed = $signed({2'b0, width_r});
  assign fall_reached = width_signed <= fall_pos_r;
  assign min_on_met = (HIGH_TIME_W + 1)'(high_time_r) + 1'b1 >= (HIGH_TIME_W + 1)'(i_min_on);

  // A period that began at the boundary is moved onto the new P when the commit arrives in the
  // next few cycles, before anything of its pulse has happened. Arming waits until the new
  // on-time has passed both width stages. A skipped sink period stays where it is, because its
  // low side already runs toward the old half period.
  assign rebase_candidate = running_r && at_zero_r && frozen && !rise_done_r && !rebase_r &&
                            !sink_low_r && (elapsed_r <= REBASE_WINDOW) && !last;
  assign rebase_apply = rebase_r && !rise_done_r && !start_now && running_nxt;

  assign arm = drive && period_drive_r && !rise_done_r && !oc_block_r && !i_oc_cut && !skip_r &&
               !rebase_r && (arm_hold_r == '0) &&
               (rise_pos_r >= -1) && (width_signed >= rise_pos_r);

  always_comb begin
    rise_go = 1'b0;
    if (arm) begin
      rise_go = (i_dead_time == '0);
    end else if (pending_r) begin
      rise_go = (pending_count_r <= DEAD_W'(1));
    end
    rise_go = rise_go && drive && !i_oc_cut && !high_r && (low_gap_r >= i_dead_time) &&
              (high_gap_r >= i_min_off);
  end

  always_comb begin
    fall_go = 1'b0;
    if (high_r) begin
      fall_go = i_oc_cut || !drive || ((fall_reached || carry_r) && min_on_met);
    end
  end

  // Stage enable rule in priority order, with the cut and the shed condition of the caller
  function automatic logic enable_for(input logic cut, input logic shed_on);
    if (cut) begin
      return 1'b0;
    end else if (i_prot_state == PROT_CROWBAR) begin
      return enable_r;
    end else if (i_rail_state != RAIL_OFF) begin
      return (i_phase_state == PHASE_WAKE) || (i_phase_state == PHASE_ACTIVE) ||
          ((i_phase_state == PHASE_SHED) && shed_on);
    end
    return 1'b0;
  endfunction

  // Stage enable and outputs in priority order
  always_comb begin
    shed_finished_nxt = (i_phase_state == PHASE_SHED) && (shed_finished_r || shed_end);

    // The enable register takes the registered phase state only, so the update path of nvr_phase
    // ends at its own state register. An isolated phase therefore keeps its enable one cycle past
    // its PWM, which lets its replacement's enable rise in the same cycle as it falls.
    enable_nxt = enable_for(i_phase_state == PHASE_ISOLATED, 1'b1);

    // The edge logic stops at once on isolation and at the end of a shed period
    drive_enable = enable_for(isolate, !shed_finished_nxt);

    high_nxt = 1'b0;
    if (drive_enable && drive) begin
      high_nxt = high_r ? !fall_go : rise_go;
    end

    pending_nxt = (arm || pending_r) && !rise_go && drive && !i_oc_cut && !start_now;
    hold_off = (i_diode_emulation && skip_r && !rise_done_r) || soft_now;

    low_nxt = 1'b0;
    if (!drive_enable) begin
      low_nxt = 1'b0;
    end else if (crowbar) begin
      low_nxt = high_gap_r >= HIGH_GAP_W'(i_dead_time);
    end else if (drive || start_first) begin
      low_nxt = !high_nxt && !pending_nxt && (high_gap_r >= HIGH_GAP_W'(i_dead_time)) &&
                ((drive && pulsed_r && !hold_off) || (sink_low_now && sink_window));
    end
  end

  // Period bookkeeping
  always_comb begin
    remain_nxt       = remain_r - 1'b1;
    base_period_nxt  = base_period_r;
    limit_nxt        = limit_r;
    rise_pos_nxt     = rise_pos_r - POS_W'(2);
    fall_pos_nxt     = fall_pos_r + POS_W'(2);
    period_index_nxt = period_index_r;
    rise_done_nxt    = rise_done_r || arm;
    pulse_seen_nxt   = pulse_seen_r || (high_nxt && !high_r);
    oc_block_nxt     = oc_block_r || i_oc_cut;
    carry_nxt        = carry_r && high_nxt;
    period_drive_nxt = period_drive_r && drive;
    if (start_now) begin
      remain_nxt = next_length_r;
      base_period_nxt = next_period_r;
      limit_nxt = next_limit_r;
      rise_pos_nxt = next_rise_pos_r;
      fall_pos_nxt = next_fall_pos_r;
      period_index_nxt = index_sel;
      rise_done_nxt = high_nxt;
      pulse_seen_nxt = high_nxt;
      oc_block_nxt = i_oc_cut;
      carry_nxt = high_nxt;
      period_drive_nxt = rail_drives && member && !isolate;
    end
    if (rebase_apply) begin
      remain_nxt = i_period - PERIOD_W'(elapsed_r) - 1'b1;
      base_period_nxt = i_period;
      limit_nxt = i_fresh_limit;
      rise_pos_nxt = i_fresh_rise_start - ((POS_W'(elapsed_r) + 1'b1) <<< 1);
      fall_pos_nxt = i_fresh_fall_start + ((POS_W'(elapsed_r) + 1'b1) <<< 1);
    end
    if (!running_nxt) begin
      remain_nxt       = remain_r;
      rise_pos_nxt     = rise_pos_r;
      fall_pos_nxt     = fall_pos_r;
      period_drive_nxt = 1'b0;
    end

    pending_count_nxt = pending_count_r;
    if (arm) begin
      pending_count_nxt = i_dead_time;
    end else if (pending_r && (pending_count_r > DEAD_W'(1))) begin
      pending_count_nxt = pending_count_r - 1'b1;
    end

    pulsed_nxt  = drive && enable_nxt && (pulsed_r || high_nxt);

    elapsed_nxt = (elapsed_r == ELAPSED_MAX) ? ELAPSED_MAX : elapsed_r + 1'b1;
    at_zero_nxt = at_zero_r;
    if (start_now) begin
      elapsed_nxt = '0;
      at_zero_nxt = (i_master_count_nxt == '0);
    end
    arm_hold_nxt = (arm_hold_r == '0) ? '0 : arm_hold_r - 1'b1;
    if (rebase_apply) begin
      arm_hold_nxt = ARM_HOLD;
    end
  end

  // The fall counter reads 2 * (c - h) + 3 at count c, so the next count lies before h while it
  // reads 1 or less
  assign sink_window = fall_pos_nxt <= 1;

  // Gap and high-time counters
  always_comb begin
    high_gap_nxt = (high_gap_r == HIGH_GAP_MAX) ? HIGH_GAP_MAX : high_gap_r + 1'b1;
    if (high_nxt) begin
      high_gap_nxt = '0;
    end
    low_gap_nxt = (low_gap_r == LOW_GAP_MAX) ? LOW_GAP_MAX : low_gap_r + 1'b1;
    if (low_nxt) begin
      low_gap_nxt = '0;
    end
    high_time_nxt = '0;
    if (high_nxt && high_r) begin
      high_time_nxt = (high_time_r == HIGH_TIME_MAX) ? HIGH_TIME_MAX : high_time_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r       <= 1'b0;
      remain_r        <= PERIOD_W'(PERIOD_RESET);
      base_period_r   <= PERIOD_W'(PERIOD_RESET);
      limit_r         <= '0;
      rise_pos_r      <= '0;
      fall_pos_r      <= '0;
      period_index_r  <= '0;
      ontime_r        <= '0;
      width_r         <= '0;
      skip_r          <= 1'b1;
      period_drive_r  <= 1'b0;
      rise_done_r     <= 1'b0;
      pulse_seen_r    <= 1'b0;
      oc_block_r      <= 1'b0;
      carry_r         <= 1'b0;
      pending_r       <= 1'b0;
      pending_count_r <= '0;
      pulsed_r        <= 1'b0;
      soft_period_r   <= 1'b0;
      sink_low_r      <= 1'b0;
      new_period_r    <= 1'b0;
      light_count_r   <= '0;
      light_base_r    <= '0;
      shed_finished_r <= 1'b0;
      elapsed_r       <= '0;
      at_zero_r       <= 1'b0;
      rebase_r        <= 1'b0;
      arm_hold_r      <= '0;
      high_r          <= 1'b0;
      low_r           <= 1'b0;
      enable_r        <= 1'b0;
      high_gap_r      <= HIGH_GAP_MAX;
      low_gap_r       <= LOW_GAP_MAX;
      high_time_r     <= '0;
      start_r         <= 1'b0;
      skipped_r       <= 1'b0;
      rise_r          <= 1'b0;
      fall_r          <= 1'b0;
      blank_r         <= 1'b0;
      shed_done_r     <= 1'b0;
    end else begin
      running_r <= running_nxt;
      remain_r <= remain_nxt;
      base_period_r <= base_period_nxt;
      limit_r <= limit_nxt;
      rise_pos_r <= rise_pos_nxt;
      fall_pos_r <= fall_pos_nxt;
      period_index_r <= period_index_nxt;
      ontime_r <= ontime_nxt;
      width_r <= width_nxt;
      skip_r <= skip_nxt;
      period_drive_r <= period_drive_nxt;
      rise_done_r <= rise_done_nxt;
      pulse_seen_r <= pulse_seen_nxt;
      oc_block_r <= oc_block_nxt;
      carry_r <= carry_nxt;
      pending_r <= pending_nxt;
      pending_count_r <= pending_count_nxt;
      pulsed_r <= pulsed_nxt;
      soft_period_r <= soft_now;
      sink_low_r <= sink_low_now && running_nxt;
      new_period_r <= start_now ? frozen : new_period_r;
      light_count_r <= light_count_nxt;
      light_base_r <= light_base_nxt;
      shed_finished_r <= shed_finished_nxt;
      elapsed_r <= elapsed_nxt;
      at_zero_r <= at_zero_nxt;
      rebase_r <= rebase_candidate;
      arm_hold_r <= arm_hold_nxt;
      high_r <= high_nxt && enable_nxt;
      low_r <= low_nxt && enable_nxt;
      enable_r <= enable_nxt;
      high_gap_r <= high_gap_nxt;
      low_gap_r <= low_gap_nxt;
      high_time_r <= high_time_nxt;
      start_r <= start_now;
      skipped_r <= start_now && running_r && !pulse_seen_r;
      rise_r <= high_nxt && !high_r;
      fall_r <= !high_nxt && high_r;
      blank_r <= high_nxt && ((HIGH_TIME_W + 1)'(high_time_nxt) < (HIGH_TIME_W + 1)'(i_min_on));
      shed_done_r <= shed_end;
    end
  end

  assign o_start     = start_r;
  assign o_skipped   = skipped_r;
  assign o_rise      = rise_r;
  assign o_fall      = fall_r;
  assign o_blank     = blank_r;
  assign o_running   = running_r;
  assign o_settled   = !running_r || (base_period_r == i_period);
  assign o_shed_done = shed_done_r;
  assign o_pwm_high  = high_r;
  assign o_pwm_low   = low_r;
  assign o_stage_en  = enable_r;

`ifndef SYNTHESIS
  logic forced_r;
  logic [HIGH_TIME_W:0] pulse_length_r;
  logic [HIGH_GAP_W:0] off_length_r;
  logic [DEAD_W:0] low_off_length_r;
  logic [TIMING_W-1:0] min_on_r;
  logic [TIMING_W-1:0] min_off_r;
  logic [DEAD_W-1:0] dead_r;
  logic crowbar_r;
  logic first_pulse_r;
  logic state_enable_r;
  logic light_decided_r;
  logic light_period_r;
  logic light_skip_r;
  logic sink_level_r;
  logic sink_mode_r;
  logic sink_mode;
  logic early_low;
  logic early_low_r;
  logic [PERIOD_W:0] period_count_r;
  logic [PERIOD_W:0] period_count;
  logic [PERIOD_W:0] period_half;
  logic [TIMING_W-1:0] light_model_r;
  logic [TIMING_W-1:0] light_entry_r;
  logic [TIMING_W-1:0] light_entry;
  int light_sum;
  int light_step;

  // Period mode, count and half length at the outputs, with the mode from the inputs of the
  // deciding cycle
  assign sink_mode = start_r ? sink_level_r : sink_mode_r;
  assign period_count = start_r ? '0 : period_count_r;
  assign period_half = (period_count + (PERIOD_W + 1)'(remain_r)) >> 1;
  assign early_low = o_pwm_low && !crowbar_r && !first_pulse_r;

  // Light-load count model. Every decision of a period starts from the count the period began
  // with, whichever cycle it comes in.
  assign light_entry = start_now ? light_model_r : light_entry_r;

  always_comb begin
    light_sum  = int'(light_entry) + int'(width_dithered);
    light_step = int'(light_entry);
    if ((width_dithered >= WIDTH_W'(i_skip_threshold)) &&
        (width_dithered < WIDTH_W'(i_min_on))) begin
      light_step = light_sum;
      if (light_sum >= int'(i_min_on)) begin
        light_step = light_sum - int'(i_min_on);
        if (light_step > int'(i_min_on) - 1) begin
          light_step = int'(i_min_on) - 1;
        end
      end
    end
  end

  // Reference lengths for the timing checks, counted from the outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forced_r         <= 1'b0;
      pulse_length_r   <= '0;
      off_length_r     <= '1;
      low_off_length_r <= '1;
      min_on_r         <= '0;
      min_off_r        <= '0;
      dead_r           <= '0;
      crowbar_r        <= 1'b0;
      first_pulse_r    <= 1'b0;
      state_enable_r   <= 1'b0;
      light_decided_r  <= 1'b0;
      light_period_r   <= 1'b0;
      light_skip_r     <= 1'b0;
      sink_level_r     <= 1'b0;
      sink_mode_r      <= 1'b0;
      early_low_r      <= 1'b0;
      period_count_r   <= '0;
      light_model_r    <= '0;
      light_entry_r    <= '0;
    end else begin
      forced_r <= i_oc_cut || !drive || !enable_nxt;
      pulse_length_r <= high_r ? ((&pulse_length_r) ? pulse_length_r : pulse_length_r + 1'b1) : '0;
      off_length_r <= high_r ? '0 : ((&off_length_r) ? off_length_r : off_length_r + 1'b1);
      low_off_length_r <= low_r ? '0 :
                          ((&low_off_length_r) ? low_off_length_r : low_off_length_r + 1'b1);
      min_on_r <= i_min_on;
      min_off_r <= i_min_off;
      dead_r <= i_dead_time;
      crowbar_r <= i_prot_state == PROT_CROWBAR;
      first_pulse_r <= o_stage_en && (first_pulse_r || o_pwm_high);
      state_enable_r <= (i_rail_state != RAIL_OFF) && ((i_phase_state == PHASE_WAKE) ||
          (i_phase_state == PHASE_ACTIVE) || (i_phase_state == PHASE_SHED));
      light_decided_r <= light_decide && light_band && running_nxt;
      if (!running_nxt) begin
        light_period_r <= 1'b0;
        light_skip_r   <= 1'b0;
      end else if (light_decide) begin
        light_period_r <= light_band;
        light_skip_r   <= light_band && !light_pulse;
      end
      sink_level_r <= i_descending && !i_soft_rising;
      sink_mode_r <= sink_mode;
      early_low_r <= early_low || (early_low_r && !start_r);
      period_count_r <= (&period_count) ? period_count : period_count + 1'b1;
      if (!running_nxt) begin
        light_model_r <= light_start;
      end else if (light_decide) begin
        light_model_r <= TIMING_W'(light_step);
      end
      light_entry_r <= light_entry;
    end
  end

  // Never high and low together
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pwm_high && o_pwm_low));

  // Dead time both ways
  a_dead_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      o_pwm_high
  ) |-> low_off_length_r >= (DEAD_W + 1)'(dead_r));
  a_dead_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      o_pwm_low
  ) |-> off_length_r >= (HIGH_GAP_W + 1)'(dead_r));

  // Minimum on-time unless forced off, minimum off-time always
  a_min_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      o_pwm_high
  ) && !forced_r |-> pulse_length_r >= (HIGH_TIME_W + 1)'(min_on_r));
  a_min_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      o_pwm_high
  ) |-> off_length_r >= (HIGH_GAP_W + 1)'(min_off_r));

  // Isolation turns the PWM off in the next cycle and the enable one cycle after the state shows it
  a_isolated_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) isolate |=> !o_pwm_high && !o_pwm_low);
  a_isolated_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_phase_state == PHASE_ISOLATED) |=> !o_stage_en);

  // Outside the crowbar the enable is the phase state of the cycle before
  a_enable_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !crowbar_r |-> (o_stage_en == state_enable_r));

  // Outputs off without enable
  a_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_stage_en |-> !o_pwm_high && !o_pwm_low);

  // At most one rise per period
  a_one_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pulse_seen_r && !start_now |-> !(high_nxt && !high_r));
  a_rise_needs_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) high_nxt && !high_r |-> rise_done_nxt);

  // No low side in a period that started in a rising soft start, the crowbar excepted
  a_soft_no_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    soft_now && (i_prot_state != PROT_CROWBAR) |=> !o_pwm_low);

  // No low side before the first pulse after the enable rises, except in the crowbar and in the
  // first half of a sink period, and such a sink period has no pulse
  a_low_after_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_low |-> running_r && sink_mode && (period_count < period_half));
  a_sink_no_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_low_r && !start_r |-> !(o_pwm_high && (pulse_length_r == '0)));

  // The crowbar never raises an enable
  a_crowbar_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prot_state == PROT_CROWBAR && !o_stage_en |-> !enable_nxt);

  // Light-load count below the MIN_ON it was decided with
  a_light_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      light_decided_r |-> light_count_r < min_on_r);

  // One light-load step per period
  a_light_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) light_count_r == light_model_r);

  // A light-load period has no pulse, or one of at least MIN_ON unless forced
  a_light_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      light_skip_r && !rise_done_r && !start_now |-> !(high_nxt && !high_r));
  a_light_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      o_pwm_high
  ) && light_period_r && !light_skip_r &&
      !forced_r |-> pulse_length_r >= (HIGH_TIME_W + 1)'(min_on_r));

  // Shed completion stops the phase, and only the crowbar drives it low
  a_shed_done_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shed_done |-> !o_running && !o_pwm_high && (!o_pwm_low || crowbar_r));
`endif

endmodule
