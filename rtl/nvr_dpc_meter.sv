// Window timer, energy meter and the published window results
//
// We time the windows while the DPC is enabled and start the computation of each finished
// window at fixed ages after its end: the estimate walk, then the scale of the rail power sums.
// Results wait in staging registers, including the next 64-bit totals, and move together at the
// publish edge 128 cycles after the window end. A disable at the window end abandons all of it.
module nvr_dpc_meter
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter int NUM_EVENTS  = 8,
    parameter int NUM_RAILS   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Active settings
    input logic                                            i_enable,
    input logic [              WINDOW_W-1:0]               i_window,
    input logic [NUM_DOMAINS*NUM_EVENTS-1:0][WEIGHT_W-1:0] i_weight,
    input logic [           NUM_DOMAINS-1:0][ENERGY_W-1:0] i_leakage,
    input logic [               SCALE_W-1:0]               i_telem_scale,
    input logic [       TELEM_TIMEOUT_W-1:0]               i_telem_timeout,

    // Domain edges and activity events
    input logic [           NUM_DOMAINS-1:0] i_edge_enable,
    input logic [NUM_DOMAINS*NUM_EVENTS-1:0] i_event,

    // Rail telemetry
    input logic                    i_telem_valid,
    input logic [RAIL_INDEX_W-1:0] i_telem_rail,
    input logic [     TELEM_W-1:0] i_telem_voltage,
    input logic [     TELEM_W-1:0] i_telem_current,

    // Window timing and the results of the computation
    output logic                o_window_end,
    output logic                o_publish,
    output logic                o_result_valid,
    output logic [ENERGY_W-1:0] o_estimate,
    output logic [ENERGY_W-1:0] o_measured,
    output logic                o_stale,

    // Published values and status
    output logic                o_stale_now,
    output logic                o_stale_status,
    output logic                o_energy_saturated,
    output logic [ENERGY_W-1:0] o_window_estimate,
    output logic [ENERGY_W-1:0] o_window_measured,
    output logic [  WIDE_W-1:0] o_energy_estimate,
    output logic [  WIDE_W-1:0] o_energy_measured,
    output logic [  WIDE_W-1:0] o_window_count,

    // Accepted samples and drops
    output logic                    o_sample_valid,
    output logic [RAIL_INDEX_W-1:0] o_sample_rail,
    output logic [     TELEM_W-1:0] o_sample_current,
    output logic [   COUNTER_W-1:0] o_telem_dropped,
    output logic                    o_dropped_status
);

  localparam int NUM_TERMS = NUM_DOMAINS * NUM_EVENTS + NUM_DOMAINS;
  localparam int AGE_W = $clog2(PUBLISH_DELAY + 1);
  localparam int HALF_W = WIDE_W / 2;

  // Ages after the window end, cycle w + age
  // Both walks issue one term per cycle from the cycle after their start.
  localparam int ESTIMATE_PIPELINE = 5;
  localparam int SCALE_PIPELINE = 7;
  localparam int ESTIMATE_START = 1;
  localparam int ESTIMATE_READY = ESTIMATE_START + NUM_TERMS + ESTIMATE_PIPELINE;
  localparam int MEASURE_START = 4;
  localparam int MEASURE_READY = MEASURE_START + NUM_RAILS + SCALE_PIPELINE;
  localparam int RESULT_LIMIT = 64;

  if (ESTIMATE_READY > RESULT_LIMIT) begin : g_estimate_too_slow
    $error("nvr_dpc_meter: %0d estimate terms miss the result deadline", NUM_TERMS);
  end
  if (MEASURE_READY >= ESTIMATE_READY) begin : g_measure_too_slow
    $error("nvr_dpc_meter: the measured energy must be ready before the estimate");
  end

  // Window timer
  logic [WINDOW_W-1:0] timer_r;
  logic [WINDOW_W-1:0] timer_nxt;
  logic                window_end_r;

  always_comb begin
    if (!i_enable || window_end_r) begin
      timer_nxt = '0;
    end else begin
      timer_nxt = timer_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r      <= '0;
      window_end_r <= 1'b0;
    end else begin
      timer_r      <= timer_nxt;
      window_end_r <= i_enable && (timer_nxt == i_window - 1'b1);
    end
  end

  assign o_window_end = window_end_r;

  // Computation age
  logic             active_r;
  logic [AGE_W-1:0] age_r;
  logic             publish_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      age_r     <= '0;
      publish_r <= 1'b0;
    end else if (!i_enable) begin
      active_r  <= 1'b0;
      age_r     <= '0;
      publish_r <= 1'b0;
    end else begin
      publish_r <= active_r && (age_r == AGE_W'(PUBLISH_DELAY - 1));
      if (window_end_r) begin
        active_r <= 1'b1;
        age_r    <= AGE_W'(1);
      end else if (active_r) begin
        active_r <= (age_r != AGE_W'(PUBLISH_DELAY));
        age_r    <= age_r + 1'b1;
      end
    end
  end

  assign o_publish = publish_r;

  // Estimate
  logic                estimate_start;
  logic                estimate_valid;
  logic [ENERGY_W-1:0] estimate;
  logic                estimate_saturated;

  assign estimate_start = active_r && (age_r == AGE_W'(ESTIMATE_START));

  nvr_dpc_meter_estimate #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_EVENTS (NUM_EVENTS)
  ) u_estimate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_enable),
      .i_weight     (i_weight),
      .i_leakage    (i_leakage),
      .i_edge_enable(i_edge_enable),
      .i_event      (i_event),
      .i_window_end (window_end_r),
      .i_start      (estimate_start),
      .o_valid      (estimate_valid),
      .o_estimate   (estimate),
      .o_saturated  (estimate_saturated)
  );

  // Telemetry
  logic [NUM_RAILS-1:0][POWER_SUM_W-1:0] power_sum;
  logic [NUM_RAILS-1:0]                  stale;

  nvr_dpc_meter_telem #(
      .NUM_RAILS(NUM_RAILS)
  ) u_telem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_telem_timeout (i_telem_timeout),
      .i_window_end    (window_end_r),
      .i_telem_valid   (i_telem_valid),
      .i_telem_rail    (i_telem_rail),
      .i_telem_voltage (i_telem_voltage),
      .i_telem_current (i_telem_current),
      .o_sample_valid  (o_sample_valid),
      .o_sample_rail   (o_sample_rail),
      .o_sample_current(o_sample_current),
      .o_telem_dropped (o_telem_dropped),
      .o_dropped_status(o_dropped_status),
      .o_power_sum     (power_sum),
      .o_stale         (stale)
  );

  // Measured energy
  logic                measure_start;
  logic                measured_valid;
  logic [ENERGY_W-1:0] measured;
  logic                measured_saturated;

  assign measure_start = active_r && (age_r == AGE_W'(MEASURE_START));

  nvr_dpc_meter_scale #(
      .NUM_RAILS(NUM_RAILS)
  ) u_scale (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_enable),
      .i_telem_scale(i_telem_scale),
      .i_start      (measure_start),
      .i_power_sum  (power_sum),
      .o_valid      (measured_valid),
      .o_measured   (measured),
      .o_saturated  (measured_saturated)
  );

  // Results for the limit unit
  assign o_result_valid = estimate_valid;
  assign o_estimate     = estimate;
  assign o_measured     = measured;
  assign o_stale        = |stale;

  // Next totals
  // A 64-bit add does not fit one cycle, so we add the low words when the results arrive and
  // the high words a cycle later. Only the publish edge changes a total.
  logic              stage_high_r;
  logic [  HALF_W:0] estimate_low_r;
  logic [  HALF_W:0] measured_low_r;
  logic [  HALF_W:0] count_low_r;
  logic [WIDE_W-1:0] estimate_total_nxt_r;
  logic [WIDE_W-1:0] measured_total_nxt_r;
  logic [WIDE_W-1:0] count_nxt_r;
  logic [WIDE_W-1:0] estimate_total_r;
  logic [WIDE_W-1:0] measured_total_r;
  logic [WIDE_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_high_r         <= 1'b0;
      estimate_low_r       <= '0;
      measured_low_r       <= '0;
      count_low_r          <= '0;
      estimate_total_nxt_r <= '0;
      measured_total_nxt_r <= '0;
      count_nxt_r          <= '0;
    end else begin
      stage_high_r <= estimate_valid;
      if (estimate_valid) begin
        estimate_low_r <= {1'b0, estimate_total_r[HALF_W-1:0]} + {1'b0, estimate};
        measured_low_r <= {1'b0, measured_total_r[HALF_W-1:0]} + {1'b0, measured};
        count_low_r    <= {1'b0, count_r[HALF_W-1:0]} + 1'b1;
      end
      if (stage_high_r) begin
        estimate_total_nxt_r <= {
          estimate_total_r[WIDE_W-1:HALF_W] + HALF_W'(estimate_low_r[HALF_W]),
          estimate_low_r[HALF_W-1:0]
        };
        measured_total_nxt_r <= {
          measured_total_r[WIDE_W-1:HALF_W] + HALF_W'(measured_low_r[HALF_W]),
          measured_low_r[HALF_W-1:0]
        };
        count_nxt_r <= {
          count_r[WIDE_W-1:HALF_W] + HALF_W'(count_low_r[HALF_W]), count_low_r[HALF_W-1:0]
        };
      end
    end
  end

  // Publish
  logic [ ENERGY_W-1:0] window_estimate_r;
  logic [ ENERGY_W-1:0] window_measured_r;
  logic [NUM_RAILS-1:0] stale_published_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_estimate_r <= '0;
      window_measured_r <= '0;
      estimate_total_r  <= '0;
      measured_total_r  <= '0;
      count_r           <= '0;
      stale_published_r <= '0;
    end else begin
      if (publish_r) begin
        window_estimate_r <= estimate;
        window_measured_r <= measured;
        estimate_total_r  <= estimate_total_nxt_r;
        measured_total_r  <= measured_total_nxt_r;
        count_r           <= count_nxt_r;
      end
      if (!i_enable) begin
        stale_published_r <= '0;
      end else if (publish_r) begin
        stale_published_r <= stale;
      end
    end
  end

  assign o_window_estimate  = window_estimate_r;
  assign o_window_measured  = window_measured_r;
  assign o_energy_estimate  = estimate_total_r;
  assign o_energy_measured  = measured_total_r;
  assign o_window_count     = count_r;
  assign o_stale_now        = |stale_published_r;
  assign o_stale_status     = publish_r && |(stale & ~stale_published_r);
  assign o_energy_saturated = publish_r && (estimate_saturated || measured_saturated);

`ifndef SYNTHESIS
  // Legal settings, moving only at a window end while enabled
  property p_window_legal;
    @(posedge i_clk) disable iff (!i_rst_n) i_enable |-> (i_window >= WINDOW_W'(WINDOW_MIN));
  endproperty
  a_window_legal :
  assert property (p_window_legal);

  property p_disable_at_end;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $fell(
        i_enable
    ) |-> $past(
        window_end_r
    );
  endproperty
  a_disable_at_end :
  assert property (p_disable_at_end);

  localparam int SETTINGS_W = WINDOW_W + NUM_DOMAINS * NUM_EVENTS * WEIGHT_W
      + NUM_DOMAINS * ENERGY_W + SCALE_W + TELEM_TIMEOUT_W;

  logic [SETTINGS_W-1:0] settings;

  assign settings = {i_window, i_weight, i_leakage, i_telem_scale, i_telem_timeout};

  property p_settings_steady;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n && i_enable && !window_end_r
    ) && i_enable |-> $stable(
        settings
    );
  endproperty
  a_settings_steady :
  assert property (p_settings_steady);

  // The registered window end matches the timer
  property p_window_end;
    @(posedge i_clk) disable iff (!i_rst_n)
        window_end_r == (i_enable && (timer_r == i_window - 1'b1));
  endproperty
  a_window_end :
  assert property (p_window_end);

  // Each step finishes at its fixed age
  property p_estimate_age;
    @(posedge i_clk) disable iff (!i_rst_n)
        estimate_valid |-> active_r && (age_r == AGE_W'(ESTIMATE_READY));
  endproperty
  a_estimate_age :
  assert property (p_estimate_age);

  property p_measure_age;
    @(posedge i_clk) disable iff (!i_rst_n)
        measured_valid |-> active_r && (age_r == AGE_W'(MEASURE_READY));
  endproperty
  a_measure_age :
  assert property (p_measure_age);

  property p_publish_age;
    @(posedge i_clk) disable iff (!i_rst_n)
        publish_r |-> i_enable && active_r && (age_r == AGE_W'(PUBLISH_DELAY));
  endproperty
  a_publish_age :
  assert property (p_publish_age);

  // The next window cannot end before the publish
  property p_one_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) window_end_r |-> !active_r;
  endproperty
  a_one_in_flight :
  assert property (p_one_in_flight);
`endif

endmodule
