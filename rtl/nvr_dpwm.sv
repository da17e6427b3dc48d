// Rail timebases and per-phase modulators.
// Each rail has a master counter that wraps at its period P and marks the boundary. Every phase
// picks its rail's settings, counter and on-time through the phase-to-rail map and runs its own
// modulator, which aligns itself to the slot offset from nvr_phase.
module nvr_dpwm
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and rail state
    input rail_cfg_t   [ NUM_RAILS-1:0] i_rail_cfg,
    input logic        [ NUM_RAILS-1:0] i_commit,
    input rail_state_e [ NUM_RAILS-1:0] i_rail_state,
    input prot_state_e [ NUM_RAILS-1:0] i_prot_state,
    input logic        [ NUM_RAILS-1:0] i_soft_rising,
    input logic        [ NUM_RAILS-1:0] i_descending,
    input logic        [NUM_PHASES-1:0] i_phase_rail,

    // Commands
    input logic         [ NUM_RAILS-1:0][ONTIME_W-1:0] i_ontime,
    input logic signed  [NUM_PHASES-1:0][  TRIM_W-1:0] i_share_trim,
    input phase_state_e [NUM_PHASES-1:0]               i_phase_state,
    input logic         [NUM_PHASES-1:0][PERIOD_W-1:0] i_phase_offset,
    input logic         [NUM_PHASES-1:0]               i_isolated,
    input logic         [NUM_PHASES-1:0]               i_oc_cut,

    // Timebase
    output logic [NUM_RAILS-1:0]               o_boundary,
    output logic [NUM_RAILS-1:0][PERIOD_W-1:0] o_master_count,
    output logic [NUM_RAILS-1:0]               o_period_settled,

    // Phase events
    output logic [NUM_PHASES-1:0] o_phase_start,
    output logic [NUM_PHASES-1:0] o_phase_skipped,
    output logic [NUM_PHASES-1:0] o_phase_rise,
    output logic [NUM_PHASES-1:0] o_phase_fall,
    output logic [NUM_PHASES-1:0] o_phase_high,
    output logic [NUM_PHASES-1:0] o_phase_blank,
    output logic [NUM_PHASES-1:0] o_phase_running,
    output logic [NUM_PHASES-1:0] o_shed_done,

    // Power stages
    output logic [NUM_PHASES-1:0] o_pwm_high,
    output logic [NUM_PHASES-1:0] o_pwm_low,
    output logic [NUM_PHASES-1:0] o_stage_en
);

  logic        [ NUM_RAILS-1:0]               counting;
  logic        [ NUM_RAILS-1:0]               counting_nxt;
  logic        [ NUM_RAILS-1:0][PERIOD_W-1:0] master_count;
  logic        [ NUM_RAILS-1:0][PERIOD_W-1:0] master_count_nxt;
  logic        [NUM_PHASES-1:0]               phase_settled;
  logic        [ NUM_RAILS-1:0][PERIOD_W-1:0] fresh_limit;
  logic signed [ NUM_RAILS-1:0][PERIOD_W+1:0] fresh_rise_start;
  logic signed [ NUM_RAILS-1:0][PERIOD_W+1:0] fresh_fall_start;
  logic        [ NUM_RAILS-1:0]               settled_r;
  logic        [ NUM_RAILS-1:0]               settled_nxt;

  // Rail timebases
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    nvr_dpwm_timebase u_timebase (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_rail_state  (i_rail_state[rail]),
        .i_period      (i_rail_cfg[rail].period),
        .o_counting    (counting[rail]),
        .o_counting_nxt(counting_nxt[rail]),
        .o_count       (master_count[rail]),
        .o_count_nxt   (master_count_nxt[rail]),
        .o_boundary    (o_boundary[rail])
    );

    // Geometry of a period of exactly P, for a period moved onto a new P
    logic        [PERIOD_W-1:0] limit;
    logic signed [PERIOD_W+1:0] rise_start;
    logic signed [PERIOD_W+1:0] fall_start;

    nvr_dpwm_geometry u_geometry (
        .i_length    (i_rail_cfg[rail].period),
        .i_min_off   (i_rail_cfg[rail].min_off),
        .i_dead_time (i_rail_cfg[rail].dead_time),
        .o_limit     (limit),
        .o_rise_start(rise_start),
        .o_fall_start(fall_start)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fresh_limit[rail]      <= '0;
        fresh_rise_start[rail] <= '0;
        fresh_fall_start[rail] <= '0;
      end else begin
        fresh_limit[rail]      <= limit;
        fresh_rise_start[rail] <= rise_start;
        fresh_fall_start[rail] <= fall_start;
      end
    end
  end

  assign o_master_count = master_count;

  // Phase modulators
  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_phase
    logic rail_sel;

    if (NUM_RAILS > 1) begin : g_map
      assign rail_sel = i_phase_rail[phase];
    end else begin : g_single
      assign rail_sel = 1'b0;
    end

    nvr_dpwm_phase #(
        .PHASE_INDEX(phase)
    ) u_phase (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_period          (i_rail_cfg[rail_sel].period),
        .i_min_on          (i_rail_cfg[rail_sel].min_on),
        .i_min_off         (i_rail_cfg[rail_sel].min_off),
        .i_dead_time       (i_rail_cfg[rail_sel].dead_time),
        .i_skip_threshold  (i_rail_cfg[rail_sel].skip_threshold),
        .i_diode_emulation (i_rail_cfg[rail_sel].diode_emulation),
        .i_rail_state      (i_rail_state[rail_sel]),
        .i_prot_state      (i_prot_state[rail_sel]),
        .i_soft_rising     (i_soft_rising[rail_sel]),
        .i_descending      (i_descending[rail_sel]),
        .i_counting_nxt    (counting_nxt[rail_sel]),
        .i_master_count    (master_count[rail_sel]),
        .i_master_count_nxt(master_count_nxt[rail_sel]),
        .i_ontime          (i_ontime[rail_sel]),
        .i_fresh_limit     (fresh_limit[rail_sel]),
        .i_fresh_rise_start(fresh_rise_start[rail_sel]),
        .i_fresh_fall_start(fresh_fall_start[rail_sel]),
        .i_share_trim      (i_share_trim[phase]),
        .i_phase_state     (i_phase_state[phase]),
        .i_phase_offset    (i_phase_offset[phase]),
        .i_isolated        (i_isolated[phase]),
        .i_oc_cut          (i_oc_cut[phase]),
        .o_start           (o_phase_start[phase]),
        .o_skipped         (o_phase_skipped[phase]),
        .o_rise            (o_phase_rise[phase]),
        .o_fall            (o_phase_fall[phase]),
        .o_blank           (o_phase_blank[phase]),
        .o_running         (o_phase_running[phase]),
        .o_settled         (phase_settled[phase]),
        .o_shed_done       (o_shed_done[phase]),
        .o_pwm_high        (o_pwm_high[phase]),
        .o_pwm_low         (o_pwm_low[phase]),
        .o_stage_en        (o_stage_en[phase])
    );
  end

  assign o_phase_high = o_pwm_high;

  // Period settled per rail
  always_comb begin
    settled_nxt = '1;
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if ((NUM_RAILS == 1 || int'(i_phase_rail[phase]) == rail) && !phase_settled[phase]) begin
          settled_nxt[rail] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '1;
    end else begin
      settled_r <= settled_nxt;
    end
  end

  assign o_period_settled = settled_r;

`ifndef SYNTHESIS
  logic [NUM_RAILS-1:0][PERIOD_W-1:0] period_prev_r;
  logic [NUM_RAILS-1:0]               settled_prev_r;

  always_ff @(posedge i_clk) begin
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      period_prev_r[rail] <= i_rail_cfg[rail].period;
    end
    settled_prev_r <= settled_r;
  end

  // A commit changes P only once the rail has settled on the present one
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail_check
    a_period_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit[rail] && counting[rail] && (i_rail_cfg[rail].period != period_prev_r[rail])
        |-> settled_prev_r[rail]);
  end

  // Shoot-through and isolation at the unit ports
  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_phase_check
    a_no_overlap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(o_pwm_high[phase] && o_pwm_low[phase]));
    a_isolated_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_isolated[phase] |=> !o_pwm_high[phase] && !o_pwm_low[phase]);
    a_isolated_enable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_phase_state[phase] == PHASE_ISOLATED) |=> !o_stage_en[phase]);
  end
`endif

endmodule
