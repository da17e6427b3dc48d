// Neckar-VR current captures of one phase: valley, peak, high time and ADC timeout
//
// We delay the rise and fall events of the modulator by the ADC conversion latency to line them
// up with the strobes of samples taken at the edges. The valley is the last sample strobed before
// the delayed rise and the peak the first one strobed after the delayed fall, which ends the
// period. A skipped period ends at its phase start and reports the latest sample twice. We also
// time runs of lone clipped samples for the dead-phase rule and flag a run that lasts a period.
// The ADC silence level is raised in every phase state, and protection decides when it counts.
module nvr_sense_capture
  import nvr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and state
    input logic         [    IADC_LAT_W-1:0] i_latency,
    input logic         [IADC_TIMEOUT_W-1:0] i_timeout,
    input logic         [      PERIOD_W-1:0] i_period,
    input logic                              i_dead_on,
    input phase_state_e                      i_phase_state,

    // Modulator events
    input logic i_phase_start,
    input logic i_phase_skipped,
    input logic i_phase_rise,
    input logic i_phase_fall,

    // Current ADC
    input logic               i_iadc_valid,
    input logic [ICODE_W-1:0] i_iadc_data,
    input logic               i_lone_low,
    input logic               i_lone_high,

    // Period captures
    output logic                o_capture_valid,
    output logic [ ICODE_W-1:0] o_capture_valley,
    output logic [ ICODE_W-1:0] o_capture_peak,
    output logic [TIMING_W-1:0] o_capture_width,
    output logic                o_capture_clipped,
    output logic                o_lone_dead,
    output logic                o_iadc_timeout
);

  localparam int DELAY_TAPS = 1 << IADC_LAT_W;
  localparam logic [TIMING_W-1:0] WIDTH_MAX = '1;
  localparam logic [IADC_TIMEOUT_W-1:0] SILENCE_MAX = '1;
  localparam logic [ICODE_W-1:0] CODE_MAX = ICODE_W'(ICODE_MAX);
  localparam logic [PERIOD_W-1:0] RUN_AGE_MAX = '1;

  logic                      driven;
  logic                      isolated;

  // Edge delay lines, tap k is the event k cycles ago
  logic [    DELAY_TAPS-2:0] rise_line_r;
  logic [    DELAY_TAPS-2:0] fall_line_r;
  logic [    DELAY_TAPS-1:0] rise_taps;
  logic [    DELAY_TAPS-1:0] fall_taps;
  logic                      rise_late;
  logic                      fall_late;

  // High time
  logic                      high_r;
  logic                      high_nxt;
  logic [      TIMING_W-1:0] high_count_r;
  logic [      TIMING_W-1:0] high_count_nxt;
  logic [      TIMING_W-1:0] fall_width_r;
  logic [      TIMING_W-1:0] fall_width_now;
  logic                      fall_driven_r;
  logic                      fall_driven_now;

  // Captures
  logic [       ICODE_W-1:0] latest_r;
  logic [       ICODE_W-1:0] valley_r;
  logic [       ICODE_W-1:0] held_valley_r;
  logic [      TIMING_W-1:0] held_width_r;
  logic                      wait_peak_r;
  logic                      wait_peak_nxt;
  logic                      peak_taken;
  logic                      skip_done;
  logic                      period_done;
  logic [       ICODE_W-1:0] done_valley;
  logic [       ICODE_W-1:0] done_peak;
  logic [      TIMING_W-1:0] done_width;
  logic                      capture_valid_r;
  logic [       ICODE_W-1:0] capture_valley_r;
  logic [       ICODE_W-1:0] capture_peak_r;
  logic [      TIMING_W-1:0] capture_width_r;
  logic                      capture_clipped_r;

  // Runs of lone clipped samples
  logic                      active;
  logic                      lone_sample;
  logic                      same_end;
  logic                      run_r;
  logic                      run_nxt;
  logic                      run_high_r;
  logic                      run_high_nxt;
  logic [      PERIOD_W-1:0] run_age_r;
  logic [      PERIOD_W-1:0] run_age_nxt;
  logic                      lone_dead_r;

  // ADC silence
  logic [IADC_TIMEOUT_W-1:0] silence_r;
  logic [IADC_TIMEOUT_W-1:0] silence_nxt;
  logic                      timeout_r;

  assign driven = (i_phase_state == PHASE_WAKE) || (i_phase_state == PHASE_ACTIVE) ||
      (i_phase_state == PHASE_SHED);
  assign isolated = (i_phase_state == PHASE_ISOLATED);

  // Latency-aligned edges
  assign rise_taps = {rise_line_r, i_phase_rise};
  assign fall_taps = {fall_line_r, i_phase_fall};
  assign rise_late = rise_taps[i_latency];
  assign fall_late = fall_taps[i_latency];

  // High time counted from the undelayed edges
  always_comb begin
    high_nxt       = high_r;
    high_count_nxt = high_count_r;
    if (i_phase_rise) begin
      high_nxt       = 1'b1;
      high_count_nxt = TIMING_W'(1);
    end else if (i_phase_fall) begin
      high_nxt = 1'b0;
    end else if (high_r && (high_count_r != WIDTH_MAX)) begin
      high_count_nxt = high_count_r + TIMING_W'(1);
    end
  end

  // Bypass for zero latency, where the delayed fall is the fall itself
  assign fall_width_now = i_phase_fall ? (high_r ? high_count_r : '0) : fall_width_r;
  assign fall_driven_now = i_phase_fall ? driven : fall_driven_r;

  // Period end
  assign peak_taken = wait_peak_r && i_iadc_valid;
  assign skip_done = i_phase_start && i_phase_skipped && driven;
  assign period_done = skip_done || (peak_taken && !isolated);
  assign done_valley = skip_done ? latest_r : held_valley_r;
  assign done_peak = skip_done ? latest_r : i_iadc_data;
  assign done_width = skip_done ? '0 : held_width_r;

  // A newer period end drops an older one still waiting for its peak
  always_comb begin
    wait_peak_nxt = wait_peak_r;
    if (peak_taken || skip_done || isolated) begin
      wait_peak_nxt = 1'b0;
    end
    if (fall_late) begin
      wait_peak_nxt = fall_driven_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rise_line_r       <= '0;
      fall_line_r       <= '0;
      high_r            <= 1'b0;
      high_count_r      <= '0;
      fall_width_r      <= '0;
      fall_driven_r     <= 1'b0;
      latest_r          <= '0;
      valley_r          <= '0;
      held_valley_r     <= '0;
      held_width_r      <= '0;
      wait_peak_r       <= 1'b0;
      capture_valid_r   <= 1'b0;
      capture_valley_r  <= '0;
      capture_peak_r    <= '0;
      capture_width_r   <= '0;
      capture_clipped_r <= 1'b0;
    end else begin
      rise_line_r   <= rise_taps[DELAY_TAPS-2:0];
      fall_line_r   <= fall_taps[DELAY_TAPS-2:0];
      high_r        <= high_nxt;
      high_count_r  <= high_count_nxt;
      fall_width_r  <= fall_width_now;
      fall_driven_r <= fall_driven_now;
      if (i_iadc_valid) begin
        latest_r <= i_iadc_data;
      end

      // A strobe in the delayed rise cycle was taken at the edge and is not the valley
      if (rise_late) begin
        valley_r <= latest_r;
      end
      if (fall_late) begin
        held_valley_r <= valley_r;
        held_width_r  <= fall_width_now;
      end
      wait_peak_r <= wait_peak_nxt;

      capture_valid_r <= period_done;
      if (period_done) begin
        capture_valley_r <= done_valley;
        capture_peak_r <= done_peak;
        capture_width_r <= done_width;
        capture_clipped_r <= (done_valley == '0) || (done_valley == CODE_MAX) ||
            (done_peak == '0) || (done_peak == CODE_MAX);
      end
    end
  end

  assign o_capture_valid = capture_valid_r;
  assign o_capture_valley = capture_valley_r;
  assign o_capture_peak = capture_peak_r;
  assign o_capture_width = capture_width_r;
  assign o_capture_clipped = capture_clipped_r;

  // Run timing, the age is the number of cycles since the first sample of the run
  assign active = (i_phase_state == PHASE_ACTIVE);
  assign lone_sample = i_iadc_valid && (i_lone_low || i_lone_high);
  assign same_end = run_r && (run_high_r ? i_lone_high : i_lone_low);

  always_comb begin
    run_nxt = run_r;
    run_high_nxt = run_high_r;
    run_age_nxt = !run_r ? '0 : (run_age_r == RUN_AGE_MAX) ? run_age_r : run_age_r + PERIOD_W'(1);
    if (!active || !i_dead_on) begin
      run_nxt = 1'b0;
      run_age_nxt = '0;
    end else if (i_iadc_valid && !same_end) begin
      run_nxt = lone_sample;
      run_high_nxt = i_lone_high;
      run_age_nxt = lone_sample ? PERIOD_W'(1) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      run_high_r  <= 1'b0;
      run_age_r   <= '0;
      lone_dead_r <= 1'b0;
    end else begin
      run_r       <= run_nxt;
      run_high_r  <= run_high_nxt;
      run_age_r   <= run_age_nxt;
      lone_dead_r <= active && i_dead_on && i_iadc_valid && same_end && (run_age_r >= i_period);
    end
  end

  assign o_lone_dead = lone_dead_r;

  // ADC silence, a count of zero turns the check off
  assign silence_nxt = i_iadc_valid ? '0 :
      (silence_r == SILENCE_MAX) ? silence_r : silence_r + IADC_TIMEOUT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silence_r <= '0;
      timeout_r <= 1'b0;
    end else begin
      silence_r <= silence_nxt;
      timeout_r <= (i_timeout != '0) && (silence_nxt >= i_timeout);
    end
  end

  assign o_iadc_timeout = timeout_r;

`ifndef SYNTHESIS
  // A lone clipped sample is clipped at its own end
  a_lone_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_iadc_valid && i_lone_low |-> (i_iadc_data == '0) && !i_lone_high);
  a_lone_code_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_iadc_valid && i_lone_high |-> (i_iadc_data == CODE_MAX));

  // A dead run has lasted a period of an active phase with the rule on
  a_run_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_lone_dead |-> $past(
      run_r && active && i_dead_on && (run_age_r >= i_period)
  ));

  // Every sample of a run is lone at the same end
  a_run_broken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_iadc_valid && !(i_lone_low || i_lone_high) |=> !run_r);
  a_run_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active |=> !run_r);

  // One period end per cycle and never two in a row
  a_capture_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture_valid |=> !o_capture_valid);

  // A pulsed period ends on a strobe
  a_peak_on_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_capture_valid && (o_capture_width != '0) |-> $past(
      i_iadc_valid
  ));

  // Silence level in any phase state, dropped by the next strobe
  a_timeout_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_iadc_timeout |-> $past(
      !i_iadc_valid && (i_timeout != '0)
  ));
  a_timeout_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_iadc_valid && (i_timeout != '0) && (silence_r >= i_timeout) |=> o_iadc_timeout);
`endif

endmodule
