// Formal harness for nvr_dpwm at one rail.
// Every input is free and may change in any cycle, but the period and the timing limits are kept
// small so that the solver meets short periods. The checks count lengths from the outputs
// themselves and compare them with the settings of the cycle that decided the edge, so they do
// not lean on the modulator's own counters. CHECK picks one property, so each job stays small.
module nvr_dpwm_formal
  import nvr_pkg::*;
#(
    parameter int    NUM_RAILS  = 1,
    parameter int    NUM_PHASES = 2,
    parameter string CHECK      = "all",
    parameter int    PERIOD_MAX = 63,
    parameter int    TIMING_MAX = 15
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input rail_cfg_t    [ NUM_RAILS-1:0]               i_rail_cfg,
    input logic         [ NUM_RAILS-1:0]               i_commit,
    input rail_state_e  [ NUM_RAILS-1:0]               i_rail_state,
    input prot_state_e  [ NUM_RAILS-1:0]               i_prot_state,
    input logic         [ NUM_RAILS-1:0]               i_soft_rising,
    input logic         [ NUM_RAILS-1:0]               i_descending,
    input logic         [NUM_PHASES-1:0]               i_phase_rail,
    input logic         [ NUM_RAILS-1:0][ONTIME_W-1:0] i_ontime,
    input logic signed  [NUM_PHASES-1:0][  TRIM_W-1:0] i_share_trim,
    input phase_state_e [NUM_PHASES-1:0]               i_phase_state,
    input logic         [NUM_PHASES-1:0][PERIOD_W-1:0] i_phase_offset,
    input logic         [NUM_PHASES-1:0]               i_isolated,
    input logic         [NUM_PHASES-1:0]               i_oc_cut
);

  localparam int LENGTH_W = 6;
  localparam logic [LENGTH_W-1:0] LENGTH_MAX = '1;

  // Unit outputs that none of these proofs looks at
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ NUM_RAILS-1:0]               boundary;
  logic [ NUM_RAILS-1:0][PERIOD_W-1:0] master_count;
  logic [ NUM_RAILS-1:0]               period_settled;
  logic [NUM_PHASES-1:0]               phase_skipped;
  logic [NUM_PHASES-1:0]               phase_rise;
  logic [NUM_PHASES-1:0]               phase_fall;
  logic [NUM_PHASES-1:0]               phase_high;
  logic [NUM_PHASES-1:0]               phase_blank;
  logic [NUM_PHASES-1:0]               shed_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PHASES-1:0]               phase_start;
  logic [NUM_PHASES-1:0]               phase_running;
  logic [NUM_PHASES-1:0]               pwm_high;
  logic [NUM_PHASES-1:0]               pwm_low;
  logic [NUM_PHASES-1:0]               stage_en;

  nvr_dpwm #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rail_cfg      (i_rail_cfg),
      .i_commit        (i_commit),
      .i_rail_state    (i_rail_state),
      .i_prot_state    (i_prot_state),
      .i_soft_rising   (i_soft_rising),
      .i_descending    (i_descending),
      .i_phase_rail    (i_phase_rail),
      .i_ontime        (i_ontime),
      .i_share_trim    (i_share_trim),
      .i_phase_state   (i_phase_state),
      .i_phase_offset  (i_phase_offset),
      .i_isolated      (i_isolated),
      .i_oc_cut        (i_oc_cut),
      .o_boundary      (boundary),
      .o_master_count  (master_count),
      .o_period_settled(period_settled),
      .o_phase_start   (phase_start),
      .o_phase_skipped (phase_skipped),
      .o_phase_rise    (phase_rise),
      .o_phase_fall    (phase_fall),
      .o_phase_high    (phase_high),
      .o_phase_blank   (phase_blank),
      .o_phase_running (phase_running),
      .o_shed_done     (shed_done),
      .o_pwm_high      (pwm_high),
      .o_pwm_low       (pwm_low),
      .o_stage_en      (stage_en)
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

  // Small sizes
  always_comb begin
    assume (i_rail_cfg[0].period <= PERIOD_W'(PERIOD_MAX));
    assume (i_rail_cfg[0].min_on <= TIMING_W'(TIMING_MAX));
    assume (i_rail_cfg[0].min_off <= TIMING_W'(TIMING_MAX));
    assume (i_rail_cfg[0].dead_time <= DEAD_W'(TIMING_MAX));
  end

  // Settings of the deciding cycle. A reset cycle decides nothing, so the checks that look one
  // cycle back skip the cycle after a reset, and a crowbar in the reset cycle is not seen.
  logic [TIMING_W-1:0] min_on_r;
  logic [TIMING_W-1:0] min_off_r;
  logic [  DEAD_W-1:0] dead_r;
  logic                crowbar_r;
  logic                reset_done_r;
  logic                sink_level_r;

  always_ff @(posedge i_clk) begin
    min_on_r     <= i_rail_cfg[0].min_on;
    min_off_r    <= i_rail_cfg[0].min_off;
    dead_r       <= i_rail_cfg[0].dead_time;
    crowbar_r    <= i_rst_n && (i_prot_state[0] == PROT_CROWBAR);
    reset_done_r <= i_rst_n;
    sink_level_r <= i_descending[0] && !i_soft_rising[0];
  end

  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_phase
    logic                high_r;
    logic                low_r;
    logic                forced_r;
    logic                isolated_r;
    logic                isolated_state_r;
    logic                first_pulse_r;
    logic [LENGTH_W-1:0] high_length_r;
    logic [LENGTH_W-1:0] high_gap_r;
    logic [LENGTH_W-1:0] low_gap_r;
    logic                rise;
    logic                fall;
    logic                low_on;

    // Lengths seen at the outputs
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        high_length_r <= '0;
        high_gap_r    <= LENGTH_MAX;
        low_gap_r     <= LENGTH_MAX;
      end else begin
        high_length_r <= !pwm_high[phase] ? '0 :
                         (high_length_r == LENGTH_MAX) ? LENGTH_MAX : high_length_r + 1'b1;
        high_gap_r    <= pwm_high[phase] ? '0 :
                         (high_gap_r == LENGTH_MAX) ? LENGTH_MAX : high_gap_r + 1'b1;
        low_gap_r     <= pwm_low[phase] ? '0 :
                         (low_gap_r == LENGTH_MAX) ? LENGTH_MAX : low_gap_r + 1'b1;
      end
      high_r <= pwm_high[phase];
      first_pulse_r <= i_rst_n && stage_en[phase] && (first_pulse_r || pwm_high[phase]);
      low_r <= pwm_low[phase];
      isolated_r <= i_isolated[phase] || (i_phase_state[phase] == PHASE_ISOLATED);
      isolated_state_r <= i_phase_state[phase] == PHASE_ISOLATED;
      forced_r   <= !i_rst_n || i_oc_cut[phase] || i_isolated[phase] ||
                    !((i_phase_state[phase] == PHASE_ACTIVE) ||
                      (i_phase_state[phase] == PHASE_SHED)) ||
                    !((i_rail_state[0] == RAIL_SOFT_START) || (i_rail_state[0] == RAIL_RUN)) ||
                    (i_prot_state[0] != PROT_NORMAL);
    end

    assign rise   = pwm_high[phase] && !high_r;
    assign fall   = !pwm_high[phase] && high_r;
    assign low_on = pwm_low[phase] && !low_r;

    // Never high and low together
    if (CHECK == "all" || CHECK == "no_overlap") begin : g_no_overlap
      a_no_overlap :
      assert property (@(posedge i_clk) !checking_r || !(pwm_high[phase] && pwm_low[phase]));
    end

    // Dead time from low to high and from high to low
    if (CHECK == "all" || CHECK == "dead_rise") begin : g_dead_rise
      a_dead_rise :
      assert property (@(posedge i_clk) !checking_r || !reset_done_r || !rise ||
                       (low_gap_r >= LENGTH_W'(dead_r)));
    end
    if (CHECK == "all" || CHECK == "dead_fall") begin : g_dead_fall
      a_dead_fall :
      assert property (@(posedge i_clk) !checking_r || !reset_done_r || !low_on ||
                       (high_gap_r >= LENGTH_W'(dead_r)));
    end

    // Minimum on-time unless forced, minimum off-time always
    if (CHECK == "all" || CHECK == "min_on") begin : g_min_on
      a_min_on :
      assert property (@(posedge i_clk) !checking_r || forced_r || !fall ||
                       (high_length_r >= LENGTH_W'(min_on_r)));
    end
    if (CHECK == "all" || CHECK == "min_off") begin : g_min_off
      a_min_off :
      assert property (@(posedge i_clk) !checking_r || !reset_done_r || !rise ||
                       (high_gap_r >= LENGTH_W'(min_off_r)));
    end

    // An isolated phase has its PWM off from the next cycle, and its enable low from the cycle
    // after its state reads isolated
    if (CHECK == "all" || CHECK == "isolated_off") begin : g_isolated_off
      a_isolated_off :
      assert property (@(posedge i_clk) !checking_r || !reset_done_r || !isolated_r ||
                       (!pwm_high[phase] && !pwm_low[phase]));
      a_isolated_enable :
      assert property (@(posedge i_clk) !checking_r || !reset_done_r || !isolated_state_r ||
                       !stage_en[phase]);
    end

    // No low side after the enable rises until the first pulse, except in the crowbar and in the
    // first half of a sink period without a pulse. The mode comes from the inputs of the cycle
    // before the period's first count. The length of a period is known only at its end, so the
    // latest early low of a period is checked against half of it there, and a period cut short
    // by a stop is not checked for its half. The counters cover the full period width, because a
    // phase that starts in the first cycles after reset runs a period of the reset length.
    if (CHECK == "all" || CHECK == "first_pulse" || CHECK == "sink_pulse" || CHECK == "sink_half")
    begin : g_first_pulse
      logic              sink_r;
      logic              sink;
      logic              early_low;
      logic              early_seen_r;
      logic [PERIOD_W:0] count_r;
      logic [PERIOD_W:0] count;
      logic [PERIOD_W:0] early_last_r;

      assign sink = phase_start[phase] ? sink_level_r : sink_r;
      assign count = phase_start[phase] ? '0 : count_r;
      assign early_low = pwm_low[phase] && !crowbar_r && !first_pulse_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !phase_running[phase]) begin
          sink_r       <= 1'b0;
          early_seen_r <= 1'b0;
          count_r      <= '0;
          early_last_r <= '0;
        end else begin
          sink_r       <= sink;
          early_seen_r <= early_low || (early_seen_r && !phase_start[phase]);
          count_r      <= (&count) ? count : count + 1'b1;
          if (early_low) begin
            early_last_r <= count;
          end
        end
      end

      if (CHECK == "all" || CHECK == "first_pulse") begin : g_mode
        a_first_pulse :
        assert property (@(posedge i_clk) !checking_r || !early_low ||
                         (phase_running[phase] && sink));
      end
      if (CHECK == "all" || CHECK == "sink_pulse") begin : g_no_pulse
        a_sink_no_pulse :
        assert property (@(posedge i_clk) !checking_r || !early_seen_r || phase_start[phase] ||
                         !rise);
      end
      if (CHECK == "all" || CHECK == "sink_half") begin : g_half
        a_sink_half :
        assert property (@(posedge i_clk) !checking_r || !early_seen_r || !phase_start[phase] ||
                         (early_last_r < (count_r >> 1)));
      end
    end

    // Outputs never drive without the enable
    if (CHECK == "all" || CHECK == "enable") begin : g_enable
      a_enable :
      assert property (@(posedge i_clk) !checking_r || stage_en[phase] ||
                       (!pwm_high[phase] && !pwm_low[phase]));
    end
  end

endmodule
