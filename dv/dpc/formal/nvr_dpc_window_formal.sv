// Formal harness for the DPC window: event counts, the computation and its publish
module nvr_dpc_window_formal
  import nvr_dpc_pkg::*;
#(
    parameter int    NUM_EVENTS = 8,
    parameter string CHECK      = "all"
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings, moving only at a window end or while disabled
    input logic                                            i_enable,
    input logic        [       WINDOW_W-1:0]               i_window,
    input logic        [     NUM_EVENTS-1:0][WEIGHT_W-1:0] i_weight,
    input logic        [       ENERGY_W-1:0]               i_leakage,
    input logic        [        SCALE_W-1:0]               i_telem_scale,
    input logic        [TELEM_TIMEOUT_W-1:0]               i_telem_timeout,
    input logic                                            i_pl1_en,
    input logic                                            i_pl2_en,
    input logic                                            i_pl1_measured,
    input logic                                            i_pl2_measured,
    input logic        [       ENERGY_W-1:0]               i_pl1,
    input logic        [       ENERGY_W-1:0]               i_pl2,
    input logic        [          TAU_W-1:0]               i_k1,
    input logic        [          TAU_W-1:0]               i_k2,
    input logic                                            i_peak_current_en,
    input logic                                            i_peak_energy_en,
    input logic        [       ENERGY_W-1:0]               i_peak_energy,
    input logic        [    PEAK_HOLD_W-1:0]               i_peak_hold,
    input logic        [        TELEM_W-1:0]               i_icc_max,
    input logic                                            i_cap_en,
    input logic signed [         GAIN_W-1:0]               i_kp,
    input logic signed [         GAIN_W-1:0]               i_ki,
    input logic        [   GAIN_SHIFT_W-1:0]               i_pi_shift,
    input logic        [        RATIO_W-1:0]               i_ratio_min,
    input logic                                            i_window_change,

    // Domain edge, event and telemetry
    input logic                    i_edge_enable,
    input logic [  NUM_EVENTS-1:0] i_event,
    input logic                    i_telem_valid,
    input logic [RAIL_INDEX_W-1:0] i_telem_rail,
    input logic [     TELEM_W-1:0] i_telem_voltage,
    input logic [     TELEM_W-1:0] i_telem_current
);

  localparam int AGE_W = 8;
  localparam logic [AGE_W-1:0] AGE_TOP = '1;
  localparam logic [AGE_W-1:0] PUBLISH_AGE = AGE_W'(PUBLISH_DELAY);

  // Unit outputs that these proofs do not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           stale_now;
  logic                           stale_status;
  logic                           energy_saturated;
  logic        [    ENERGY_W-1:0] window_estimate;
  logic        [    ENERGY_W-1:0] window_measured;
  logic        [      WIDE_W-1:0] energy_estimate;
  logic        [      WIDE_W-1:0] energy_measured;
  logic        [      WIDE_W-1:0] window_count;
  logic        [   COUNTER_W-1:0] telem_dropped;
  logic                           dropped_status;
  logic        [    ENERGY_W-1:0] average1;
  logic        [    ENERGY_W-1:0] average2;
  logic signed [    MARGIN_W-1:0] margin1;
  logic signed [    MARGIN_W-1:0] margin2;
  logic                           margin_saturated;
  logic                           peak_active;
  logic                           peak_status;
  logic        [     RATIO_W-1:0] cap_ratio;
  logic                           cap_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           window_end;
  logic                           publish;
  logic                           result_valid;
  logic        [    ENERGY_W-1:0] estimate;
  logic        [    ENERGY_W-1:0] measured;
  logic                           stale;
  logic                           sample_valid;
  logic        [RAIL_INDEX_W-1:0] sample_rail;
  logic        [     TELEM_W-1:0] sample_current;
  logic                           margin_valid;
  logic signed [    MARGIN_W-1:0] control_margin;

  nvr_dpc_meter #(
      .NUM_DOMAINS(1),
      .NUM_EVENTS (NUM_EVENTS),
      .NUM_RAILS  (1)
  ) u_meter (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (i_enable),
      .i_window          (i_window),
      .i_weight          (i_weight),
      .i_leakage         (i_leakage),
      .i_telem_scale     (i_telem_scale),
      .i_telem_timeout   (i_telem_timeout),
      .i_edge_enable     (i_edge_enable),
      .i_event           (i_event),
      .i_telem_valid     (i_telem_valid),
      .i_telem_rail      (i_telem_rail),
      .i_telem_voltage   (i_telem_voltage),
      .i_telem_current   (i_telem_current),
      .o_window_end      (window_end),
      .o_publish         (publish),
      .o_result_valid    (result_valid),
      .o_estimate        (estimate),
      .o_measured        (measured),
      .o_stale           (stale),
      .o_stale_now       (stale_now),
      .o_stale_status    (stale_status),
      .o_energy_saturated(energy_saturated),
      .o_window_estimate (window_estimate),
      .o_window_measured (window_measured),
      .o_energy_estimate (energy_estimate),
      .o_energy_measured (energy_measured),
      .o_window_count    (window_count),
      .o_sample_valid    (sample_valid),
      .o_sample_rail     (sample_rail),
      .o_sample_current  (sample_current),
      .o_telem_dropped   (telem_dropped),
      .o_dropped_status  (dropped_status)
  );

  nvr_dpc_limit #(
      .NUM_RAILS(1)
  ) u_limit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (i_enable),
      .i_pl1_en          (i_pl1_en),
      .i_pl2_en          (i_pl2_en),
      .i_pl1_measured    (i_pl1_measured),
      .i_pl2_measured    (i_pl2_measured),
      .i_pl1             (i_pl1),
      .i_pl2             (i_pl2),
      .i_k1              (i_k1),
      .i_k2              (i_k2),
      .i_peak_current_en (i_peak_current_en),
      .i_peak_energy_en  (i_peak_energy_en),
      .i_peak_energy     (i_peak_energy),
      .i_peak_hold       (i_peak_hold),
      .i_icc_max         (i_icc_max),
      .i_window_end      (window_end),
      .i_window_change   (i_window_change),
      .i_result_valid    (result_valid),
      .i_estimate        (estimate),
      .i_measured        (measured),
      .i_stale           (stale),
      .i_publish         (publish),
      .i_sample_valid    (sample_valid),
      .i_sample_rail     (sample_rail),
      .i_sample_current  (sample_current),
      .o_margin_valid    (margin_valid),
      .o_control_margin  (control_margin),
      .o_average1        (average1),
      .o_average2        (average2),
      .o_margin1         (margin1),
      .o_margin2         (margin2),
      .o_margin_saturated(margin_saturated),
      .o_peak_active     (peak_active),
      .o_peak_status     (peak_status)
  );

  nvr_dpc_cap u_cap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_cap_en      (i_cap_en),
      .i_limit_en    (i_pl1_en | i_pl2_en),
      .i_kp          (i_kp),
      .i_ki          (i_ki),
      .i_pi_shift    (i_pi_shift),
      .i_ratio_min   (i_ratio_min),
      .i_margin_valid(margin_valid),
      .i_margin      (control_margin),
      .i_publish     (publish),
      .o_cap_ratio   (cap_ratio),
      .o_cap_status  (cap_status)
  );

  // Reset in the first cycle, checks from the cycle after. The solver starts from any state, so
  // these two harness flags need initial values.
  /* verilator lint_off PROCASSINIT */
  logic first_r = 1'b1;
  logic checking_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      checking_r <= 1'b1;
    end
  end

  // Settings move only with a commit, at a window end or while disabled
  localparam int SETTINGS_W = 1 + WINDOW_W + NUM_EVENTS * WEIGHT_W + 4 * ENERGY_W + SCALE_W + TELEM_TIMEOUT_W + 8 +
      2 * TAU_W + PEAK_HOLD_W + TELEM_W + 2 * GAIN_W + GAIN_SHIFT_W + RATIO_W;

  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_q;
  logic                  settings_free_q;

  assign settings = {
    i_enable,
    i_window,
    i_weight,
    i_leakage,
    i_telem_scale,
    i_telem_timeout,
    i_pl1_en,
    i_pl2_en,
    i_pl1_measured,
    i_pl2_measured,
    i_pl1,
    i_pl2,
    i_k1,
    i_k2,
    i_peak_current_en,
    i_peak_energy_en,
    i_peak_energy,
    i_peak_hold,
    i_icc_max,
    i_cap_en,
    i_kp,
    i_ki,
    i_pi_shift,
    i_ratio_min
  };

  always_ff @(posedge i_clk) begin
    settings_q      <= settings;
    settings_free_q <= !i_rst_n || !i_enable || window_end;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (!first_r) begin
      assume (settings_free_q || settings == settings_q);
    end
    assume (!i_enable || i_window >= WINDOW_W'(WINDOW_MIN));
    assume (!i_window_change || window_end);
  end

  // Cycles since the window end, j in cycle w + j
  logic [AGE_W-1:0] since_end_r;
  logic             in_computation;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      since_end_r <= '0;
    end else if (window_end) begin
      since_end_r <= AGE_W'(1);
    end else if (since_end_r != '0 && since_end_r != AGE_TOP) begin
      since_end_r <= since_end_r + 1'b1;
    end
  end

  assign in_computation = since_end_r != '0 && since_end_r < PUBLISH_AGE;

  // Results seen since the window end
  logic estimate_seen_r;
  logic measured_seen_r;
  logic margin_seen_r;
  logic skipped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || window_end) begin
      estimate_seen_r <= 1'b0;
      measured_seen_r <= 1'b0;
      margin_seen_r   <= 1'b0;
      skipped_r       <= i_rst_n && i_window_change;
    end else begin
      estimate_seen_r <= estimate_seen_r || result_valid;
      measured_seen_r <= measured_seen_r || u_meter.measured_valid;
      margin_seen_r   <= margin_seen_r || margin_valid;
    end
  end

  // Events counted in the window, as the specification counts them
  logic                     hit;
  logic [EVENT_COUNT_W-1:0] count_r;
  logic [EVENT_COUNT_W-1:0] count_q;
  logic [EVENT_COUNT_W-1:0] expected_r;
  logic                     end_q;
  logic                     snapshot_check_r;

  assign hit = i_event[0] && i_edge_enable && i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || window_end) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + EVENT_COUNT_W'(hit);
    end
    count_q <= i_rst_n ? count_r : '0;
    if (window_end) begin
      expected_r <= count_r + EVENT_COUNT_W'(hit);
    end
    if (!i_rst_n) begin
      end_q            <= 1'b0;
      snapshot_check_r <= 1'b0;
    end else begin
      end_q            <= window_end;
      snapshot_check_r <= end_q;
    end
  end

  // The snapshot holds exactly the events of the window that just ended
  if (CHECK == "all" || CHECK == "event_count") begin : g_event_count
    a_event_count :
    assert property (@(posedge i_clk) !checking_r || !snapshot_check_r ||
                     u_meter.u_estimate.snapshot_r[0] == expected_r);
    a_count_model :
    assert property (@(posedge i_clk) !checking_r || u_meter.u_estimate.count_r[0] == count_q);
  end

  // Publish exactly 128 cycles after the window end
  if (CHECK == "all" || CHECK == "publish_time") begin : g_publish_time
    a_publish_time :
    assert property (@(posedge i_clk) !checking_r || publish == (since_end_r == PUBLISH_AGE));
  end

  // Estimate and measured energy inside the computation, both ready before the publish
  if (CHECK == "all" || CHECK == "result_time") begin : g_result_time
    a_result_time :
    assert property (@(posedge i_clk) !checking_r ||
                     ((!result_valid || in_computation) &&
                      (!u_meter.measured_valid || in_computation) &&
                      (!publish || (estimate_seen_r && measured_seen_r))));
  end

  // Margins inside the computation, present before the publish unless the window skips them
  if (CHECK == "all" || CHECK == "margin_time") begin : g_margin_time
    a_margin_time :
    assert property (@(posedge i_clk) !checking_r ||
                     ((!margin_valid || (in_computation && !skipped_r)) &&
                      (!publish || margin_seen_r || skipped_r)));
  end

  // New integrator and cap ratio staged before the publish
  if (CHECK == "all" || CHECK == "cap_time") begin : g_cap_time
    a_cap_time :
    assert property (@(posedge i_clk) !checking_r || !publish || !margin_seen_r ||
                     !i_cap_en || !(i_pl1_en || i_pl2_en) ||
                     (u_cap.ready_r && u_cap.step_r == '0));
  end

  // Lemmas, proved in every task. They tie the meter's timer and computation age to the cycles
  // since the window end.
  a_model_age :
  assert property (@(posedge i_clk) !checking_r ||
                   (in_computation || since_end_r == PUBLISH_AGE ?
                    (u_meter.active_r && !window_end && u_meter.age_r == since_end_r &&
                     u_meter.timer_r == WINDOW_W'(since_end_r - 1'b1)) :
                    !u_meter.active_r));

endmodule
