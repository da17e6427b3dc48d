// Formal harness for the DPC droop path, sensor codes to domain edges
module nvr_dpc_edge_formal
  import nvr_dpc_pkg::*;
#(
    parameter int    SENSORS_PER_DOMAIN = 2,
    parameter string CHECK              = "all"
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings, free in every cycle
    input logic                                        i_enable,
    input logic                                        i_droop_en,
    input logic [  SENSOR_TIMEOUT_W-1:0]               i_sensor_timeout,
    input logic [            CODE_W-1:0]               i_emerg_level,
    input logic [            CODE_W-1:0]               i_warn_level,
    input logic [      WARN_COUNT_W-1:0]               i_warn_count,
    input logic [SENSORS_PER_DOMAIN-1:0][OFFSET_W-1:0] i_offset,
    input logic [SENSORS_PER_DOMAIN-1:0]               i_mask,
    input logic [           RATIO_W-1:0]               i_sw_ratio,
    input logic [           RATIO_W-1:0]               i_emerg_ratio,
    input logic [           RATIO_W-1:0]               i_warn_ratio,
    input logic [            HOLD_W-1:0]               i_hold,
    input logic [           RATIO_W-1:0]               i_safe_ratio,
    input logic [           RATIO_W-1:0]               i_ramp_step,
    input logic [   RAMP_INTERVAL_W-1:0]               i_ramp_interval,
    input logic [           RATIO_W-1:0]               i_throttle_ratio,
    input logic [           RATIO_W-1:0]               i_peak_ratio,

    // Other units and the register file
    input logic [           RATIO_W-1:0] i_cap_ratio,
    input logic                          i_throttle_active,
    input logic                          i_peak_active,
    input logic [SENSORS_PER_DOMAIN-1:0] i_lowest_read,
    input logic [SENSORS_PER_DOMAIN-1:0] i_lost_clear,

    // Sensor port
    input logic [       SENSORS_PER_DOMAIN-1:0] i_sensor_valid,
    input logic [SENSORS_PER_DOMAIN*CODE_W-1:0] i_sensor_code
);

  localparam logic [RATIO_W-1:0] ONE = RATIO_W'(RATIO_ONE);
  localparam logic [RATIO_W-1:0] FLOOR = RATIO_W'(RATIO_FLOOR);
  localparam int GAP_W = 8;

  // Unit outputs that these proofs do not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      warn_level;
  logic                                      domain_lost;
  logic                                      all_masked;
  logic [SENSORS_PER_DOMAIN-1:0]             lost_bits;
  logic                                      lost_set;
  logic [SENSORS_PER_DOMAIN-1:0][CODE_W-1:0] lowest;
  logic [         COUNTER_W-1:0]             emerg_events;
  logic [         COUNTER_W-1:0]             warn_events;
  logic                                      emerg_status;
  logic                                      warn_status;
  logic                                      droop_alert;
  logic                                      domain_clk;
  logic [            WIDE_W-1:0]             edges;
  logic                                      trace_valid;
  logic [           RATIO_W-1:0]             trace_ratio;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      emerg_level;
  logic                                      emerg_entry;
  logic                                      emerg_held;
  logic                                      warn_held;
  logic [           RATIO_W-1:0]             safe_ceiling;
  logic                                      edge_enable;
  logic [           RATIO_W-1:0]             ratio;

  nvr_dpc_sense #(
      .NUM_DOMAINS       (1),
      .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN)
  ) u_sense (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_droop_en      (i_droop_en),
      .i_sensor_timeout(i_sensor_timeout),
      .i_emerg_level   (i_emerg_level),
      .i_warn_level    (i_warn_level),
      .i_warn_count    (i_warn_count),
      .i_offset        (i_offset),
      .i_mask          (i_mask),
      .i_sensor_valid  (i_sensor_valid),
      .i_sensor_code   (i_sensor_code),
      .i_lowest_read   (i_lowest_read),
      .i_lost_clear    (i_lost_clear),
      .o_emerg_level   (emerg_level),
      .o_warn_level    (warn_level),
      .o_domain_lost   (domain_lost),
      .o_all_masked    (all_masked),
      .o_lost_bits     (lost_bits),
      .o_lost_set      (lost_set),
      .o_lowest        (lowest)
  );

  nvr_dpc_droop #(
      .NUM_DOMAINS(1)
  ) u_droop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_hold        (i_hold),
      .i_safe_ratio  (i_safe_ratio),
      .i_emerg_level (emerg_level),
      .i_warn_level  (warn_level),
      .i_domain_lost (domain_lost),
      .o_emerg_entry (emerg_entry),
      .o_safe_ceiling(safe_ceiling),
      .o_emerg_held  (emerg_held),
      .o_warn_held   (warn_held),
      .o_emerg_events(emerg_events),
      .o_warn_events (warn_events),
      .o_emerg_status(emerg_status),
      .o_warn_status (warn_status),
      .o_droop_alert (droop_alert)
  );

  nvr_dpc_clock #(
      .NUM_DOMAINS(1)
  ) u_clock (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_sw_ratio         (i_sw_ratio),
      .i_emerg_ratio      (i_emerg_ratio),
      .i_warn_ratio       (i_warn_ratio),
      .i_ramp_step        (i_ramp_step),
      .i_ramp_interval    (i_ramp_interval),
      .i_throttle_ratio   (i_throttle_ratio),
      .i_peak_ratio       (i_peak_ratio),
      .i_cap_ratio        (i_cap_ratio),
      .i_emerg_held       (emerg_held),
      .i_warn_held        (warn_held),
      .i_safe_ceiling     (safe_ceiling),
      .i_throttle_active  (i_throttle_active),
      .i_peak_active      (i_peak_active),
      .i_emerg_entry      (emerg_entry),
      .o_domain_clk       (domain_clk),
      .o_edge_enable      (edge_enable),
      .o_ratio            (ratio),
      .o_edges            (edges),
      .o_trace_ratio_valid(trace_valid),
      .o_trace_ratio      (trace_ratio)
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

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Ceilings as the specification states them
  function automatic logic [RATIO_W-1:0] limited(input logic [RATIO_W-1:0] value);
    return (value > ONE) ? ONE : value;
  endfunction

  function automatic logic [RATIO_W-1:0] lower(input logic [RATIO_W-1:0] a,
                                               input logic [RATIO_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [RATIO_W-1:0] floored(input logic [RATIO_W-1:0] value);
    return (value < FLOOR) ? FLOOR : value;
  endfunction

  logic [RATIO_W-1:0] droop_ceiling;
  logic [RATIO_W-1:0] ceiling;
  logic [RATIO_W-1:0] target_r;
  logic [RATIO_W-1:0] emerg_target_r;

  always_comb begin
    droop_ceiling = ONE;
    if (emerg_held) begin
      droop_ceiling = limited(i_emerg_ratio);
    end
    if (warn_held) begin
      droop_ceiling = lower(droop_ceiling, limited(i_warn_ratio));
    end
    ceiling = lower(limited(i_sw_ratio), limited(i_cap_ratio));
    ceiling = lower(ceiling, droop_ceiling);
    ceiling = lower(ceiling, limited(safe_ceiling));
    if (i_throttle_active) begin
      ceiling = lower(ceiling, limited(i_throttle_ratio));
    end
    if (i_peak_active) begin
      ceiling = lower(ceiling, limited(i_peak_ratio));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r       <= ONE;
      emerg_target_r <= ONE;
    end else begin
      target_r       <= floored(ceiling);
      emerg_target_r <= floored(lower(limited(i_emerg_ratio), ceiling));
    end
  end

  // Entry, arm and forced skip, from the domain level and the enable
  logic level_prev_r;
  logic arm_r;
  logic entry;
  logic skip;

  assign entry = i_enable && emerg_level && !level_prev_r;
  assign skip  = entry && arm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      level_prev_r <= 1'b0;
      arm_r        <= 1'b1;
    end else begin
      level_prev_r <= emerg_level;
      arm_r        <= !skip && (arm_r || edge_enable);
    end
  end

  // Emergency code at the port in cycle t, judged with the settings of cycle t + 1
  logic [SENSORS_PER_DOMAIN-1:0]             port_valid_r;
  logic [SENSORS_PER_DOMAIN-1:0][CODE_W-1:0] port_code_r;
  logic [SENSORS_PER_DOMAIN-1:0]             code_below;
  logic                                      rising_code;

  // A code strobed in a reset cycle is never acted on
  always_ff @(posedge i_clk) begin
    port_valid_r <= i_rst_n ? i_sensor_valid : '0;
    port_code_r  <= i_sensor_code;
  end

  always_comb begin
    for (int s = 0; s < SENSORS_PER_DOMAIN; s++) begin
      logic signed [CODE_W+1:0] sum;
      logic        [CODE_W-1:0] trimmed;
      sum = $signed({2'b00, port_code_r[s]}) + $signed(i_offset[s]);
      trimmed = (sum < 0) ? '0 : (sum > CODE_MAX) ? CODE_W'(CODE_MAX) : CODE_W'(sum);
      code_below[s] = port_valid_r[s] && !i_mask[s] && (trimmed < i_emerg_level);
    end
  end

  assign rising_code = i_enable && i_droop_en && (|code_below) && !level_prev_r && arm_r;

  // Cycle t + 2 of such a code, and the accumulator restarted there
  logic               skip_check_r;
  logic [RATIO_W-1:0] ratio_before_r;
  logic [RATIO_W-1:0] emerg_before_r;
  logic               waiting_r;
  logic               edge_check_r;
  logic [PHASE_W-1:0] phase_model_r;
  logic [  PHASE_W:0] phase_model_sum;
  logic               carry_model_r;

  assign phase_model_sum = {1'b0, phase_model_r} + ratio;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_check_r <= 1'b0;
      waiting_r    <= 1'b0;
      edge_check_r <= 1'b0;
    end else begin
      skip_check_r <= rising_code;
      waiting_r    <= rising_code || (waiting_r && i_enable && !edge_enable);
      edge_check_r <= waiting_r && i_enable;
    end
    ratio_before_r <= ratio;
    emerg_before_r <= emerg_target_r;
    phase_model_r  <= rising_code ? '0 : phase_model_sum[PHASE_W-1:0];
    carry_model_r  <= phase_model_sum[PHASE_W];
  end

  // Run of withheld edges and the forced skips in it
  logic [GAP_W-1:0] gap_r;
  logic             gap_skip_r;
  logic             skip_q;
  logic [GAP_W-1:0] run;
  logic             run_skip;
  logic [GAP_W-1:0] skip_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r      <= '0;
      gap_skip_r <= 1'b0;
      skip_q     <= 1'b0;
    end else begin
      gap_r      <= edge_enable ? '0 : ((&gap_r) ? gap_r : gap_r + 1'b1);
      gap_skip_r <= !edge_enable && (gap_skip_r || skip_q);
      skip_q     <= skip;
    end
    if (skip_q) begin
      skip_run_r <= run;
    end
  end

  // Length of the run up to this cycle, and whether a forced skip withheld one of its edges
  assign run      = edge_enable ? '0 : ((&gap_r) ? gap_r : gap_r + 1'b1);
  assign run_skip = !edge_enable && (gap_skip_r || skip_q);

  // Ratio history
  logic                     enable_q;
  logic [      RATIO_W-1:0] ratio_q;
  logic [      RATIO_W-1:0] target_q;
  logic [      RATIO_W-1:0] step_q;
  logic [RAMP_INTERVAL_W:0] interval_q;
  logic [RAMP_INTERVAL_W:0] since_rise_r;
  logic [RAMP_INTERVAL_W:0] since_rise_q;
  logic                     rise;

  assign rise = ratio > ratio_q;

  always_ff @(posedge i_clk) begin
    enable_q     <= i_enable;
    ratio_q      <= ratio;
    target_q     <= target_r;
    step_q       <= (i_ramp_step == '0) ? RATIO_W'(1) : i_ramp_step;
    interval_q   <= (i_ramp_interval == '0) ? 1 : {1'b0, i_ramp_interval};
    since_rise_q <= since_rise_r;
    if (!i_rst_n) begin
      since_rise_r <= '0;
    end else begin
      since_rise_r <= rise ? 1 : ((&since_rise_r) ? since_rise_r : since_rise_r + 1'b1);
    end
  end

  /* verilator lint_off PROCASSINIT */
  logic ratio_known_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    ratio_known_r <= checking_r && i_rst_n;
  end

  // Emergency code to withheld edge t + 3
  if (CHECK == "all" || CHECK == "skip_edge") begin : g_skip_edge
    a_skip_edge :
    assert property (@(posedge i_clk) !checking_r || !skip_check_r || !edge_enable);
  end

  // The ratio falls at the entry to the emergency ratio of the cycle before
  if (CHECK == "all" || CHECK == "skip_ratio") begin : g_skip_ratio
    a_skip_ratio :
    assert property (@(posedge i_clk) !checking_r || !skip_check_r || ratio == lower(
        ratio_before_r, emerg_before_r
    ));
  end

  // Up to the next enabled edge, the accumulator runs from 0 in cycle t + 2
  if (CHECK == "all" || CHECK == "skip_next_edge") begin : g_skip_next_edge
    a_skip_next_edge :
    assert property (@(posedge i_clk) !checking_r || !edge_check_r || edge_enable == carry_model_r);
  end

  // At most 64 cycles between enabled edges, 128 across one forced skip
  if (CHECK == "all" || CHECK == "edge_gap") begin : g_edge_gap
    a_edge_gap :
    assert property (@(posedge i_clk) !checking_r ||
                     gap_r <= (gap_skip_r ? GAP_W'(127) : GAP_W'(63)));
  end

  // Never above the target of the cycle before while enabled
  if (CHECK == "all" || CHECK == "ratio_target") begin : g_ratio_target
    a_ratio_target :
    assert property (@(posedge i_clk) !ratio_known_r || !enable_q || ratio <= target_q);
  end

  // A rise is one step at most, and rises are an interval apart
  if (CHECK == "all" || CHECK == "ratio_step") begin : g_ratio_step
    a_ratio_step :
    assert property (@(posedge i_clk) !ratio_known_r || !enable_q || !rise ||
                     ({1'b0, ratio} <= {1'b0, ratio_q} + {1'b0, step_q}));
  end
  if (CHECK == "all" || CHECK == "ratio_interval") begin : g_ratio_interval
    a_ratio_interval :
    assert property (@(posedge i_clk) !ratio_known_r || !enable_q || !rise ||
                     ({1'b0, since_rise_q} + 1'b1 >= {1'b0, interval_q}));
  end

  // Effective ratio between the floor and every edge
  if (CHECK == "all" || CHECK == "ratio_floor") begin : g_ratio_floor
    a_ratio_floor :
    assert property (@(posedge i_clk) !checking_r || (ratio >= FLOOR && ratio <= ONE));
  end

  // Lemmas, proved in every task. The first ones tie the model above to the unit registers, so
  // that k-induction starts from states that agree with it.
  localparam int PHASE_RUN_W = PHASE_W + GAP_W;
  localparam int STEP_SHIFT = $clog2(RATIO_FLOOR);

  a_model_ratio :
  assert property (@(posedge i_clk) !checking_r || (ratio >= FLOOR && ratio <= ONE &&
                   emerg_target_r <= target_r && emerg_target_r >= FLOOR && target_r <= ONE));
  a_model_target :
  assert property (@(posedge i_clk) !checking_r ||
                   (target_r == u_clock.g_domain[0].u_domain.target_r &&
                    emerg_target_r == u_clock.g_domain[0].u_domain.emerg_r));
  a_model_arm :
  assert property (@(posedge i_clk) !checking_r ||
                   (arm_r == u_clock.g_domain[0].u_domain.arm_r &&
                    level_prev_r == u_droop.emerg_prev_r[0]));
  a_model_phase :
  assert property (@(posedge i_clk) !checking_r || !waiting_r ||
                   (!arm_r && phase_model_r == u_clock.g_domain[0].u_domain.phase_r));
  a_model_ramp :
  assert property (@(posedge i_clk) !checking_r ||
                   {1'b0, u_clock.g_domain[0].u_domain.ramp_count_r} <= since_rise_r);
  a_model_run :
  assert property (@(posedge i_clk) !checking_r || edge_enable || skip_q ||
                   (run_skip ? (!arm_r && run >= skip_run_r && skip_run_r <= GAP_W'(64) &&
                                PHASE_RUN_W'(u_clock.g_domain[0].u_domain.phase_r) >=
                                (PHASE_RUN_W'(run - skip_run_r) << STEP_SHIFT)) :
                               (PHASE_RUN_W'(u_clock.g_domain[0].u_domain.phase_r) >=
                                (PHASE_RUN_W'(run) << STEP_SHIFT))));
  a_model_skip_run :
  assert property (@(posedge i_clk) !checking_r || !skip_q || edge_enable ||
                   (!arm_r && run <= GAP_W'(64) && u_clock.g_domain[0].u_domain.phase_r == '0));

endmodule
