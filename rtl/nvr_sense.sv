// Neckar-VR sense unit: voltage requests and trim per rail, current captures and averages
//
// Each rail has its own voltage path with sample grid, trim pipeline and ADC timeout, and none of
// it looks at another rail. The current path captures valley and peak per phase and trims them
// through one multiplier on a fixed round that does not depend on which phases are running. The
// rail's crowbar state comes back from protection so that a silent ADC can still end it.
module nvr_sense
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and state, of which only the trim and timeout fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input rail_cfg_t    [ NUM_RAILS-1:0] i_rail_cfg,
    input rail_direct_t [ NUM_RAILS-1:0] i_rail_direct,
    input phase_cfg_t   [NUM_PHASES-1:0] i_phase_cfg,
    input global_cfg_t                   i_global_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [NUM_PHASES-1:0] i_phase_rail,
    input rail_state_e  [ NUM_RAILS-1:0] i_rail_state,
    input prot_state_e  [ NUM_RAILS-1:0] i_prot_state,

    // Timebases and phases
    input logic         [ NUM_RAILS-1:0]               i_boundary,
    input logic         [ NUM_RAILS-1:0][PERIOD_W-1:0] i_master_count,
    input logic         [ NUM_RAILS-1:0][PERIOD_W-1:0] i_sample_step,
    input logic         [ NUM_RAILS-1:0][ COUNT_W-1:0] i_assigned_count,
    input phase_state_e [NUM_PHASES-1:0]               i_phase_state,
    input logic         [NUM_PHASES-1:0]               i_phase_start,
    input logic         [NUM_PHASES-1:0]               i_phase_skipped,
    input logic         [NUM_PHASES-1:0]               i_phase_rise,
    input logic         [NUM_PHASES-1:0]               i_phase_fall,

    // Voltage ADCs
    output logic [NUM_RAILS-1:0]              o_vadc_start,
    input  logic [NUM_RAILS-1:0]              i_vadc_valid,
    input  logic [NUM_RAILS-1:0][VCODE_W-1:0] i_vadc_data,

    // Current ADCs
    input logic [NUM_PHASES-1:0]              i_iadc_valid,
    input logic [NUM_PHASES-1:0][ICODE_W-1:0] i_iadc_data,

    // Voltage results
    output logic [NUM_RAILS-1:0]              o_vsample_valid,
    output logic [NUM_RAILS-1:0][VCODE_W-1:0] o_vsample,
    output logic [NUM_RAILS-1:0]              o_vadc_timeout,

    // Current results
    output logic        [NUM_PHASES-1:0]                 o_phase_avg_valid,
    output logic        [NUM_PHASES-1:0]                 o_phase_clipped,
    output logic signed [NUM_PHASES-1:0][     CUR_W-1:0] o_phase_avg,
    output logic        [NUM_PHASES-1:0]                 o_capture_valid,
    output logic        [NUM_PHASES-1:0][   ICODE_W-1:0] o_capture_valley,
    output logic        [NUM_PHASES-1:0][   ICODE_W-1:0] o_capture_peak,
    output logic        [NUM_PHASES-1:0][  TIMING_W-1:0] o_capture_width,
    output logic        [NUM_PHASES-1:0]                 o_iadc_timeout,
    output logic        [NUM_PHASES-1:0]                 o_lone_dead,
    output logic        [ NUM_RAILS-1:0]                 o_rail_current_valid,
    output logic signed [ NUM_RAILS-1:0][RAIL_CUR_W-1:0] o_rail_current,
    output logic        [ NUM_RAILS-1:0]                 o_rail_valley
);

  logic [NUM_PHASES-1:0][ ICODE_W-1:0] zero;
  logic [NUM_PHASES-1:0][ IGAIN_W-1:0] gain;
  logic [ NUM_RAILS-1:0][PERIOD_W-1:0] period;
  logic [ NUM_RAILS-1:0]               crowbar;
  logic [ NUM_RAILS-1:0]               summed_valid;
  logic [ NUM_RAILS-1:0]               summed_valley;
  logic [ NUM_RAILS-1:0]               run_kept_r;

  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_trim
    assign zero[phase] = i_phase_cfg[phase].ioffset;
    assign gain[phase] = i_phase_cfg[phase].igain;
  end

  // The crowbar of a rail that is turning off is not tracked
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    assign period[rail] = i_rail_cfg[rail].period;
    assign crowbar[rail] = (i_prot_state[rail] == PROT_CROWBAR) && (i_rail_state[rail] != RAIL_OFF);
  end

  // Voltage path per rail
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_volt
    nvr_sense_volt u_volt (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_voffset       (i_rail_cfg[rail].voffset),
        .i_vgain         (i_rail_cfg[rail].vgain),
        .i_timeout       (i_rail_direct[rail].vadc_timeout),
        .i_rail_state    (i_rail_state[rail]),
        .i_crowbar       (crowbar[rail]),
        .i_master_count  (i_master_count[rail]),
        .i_sample_step   (i_sample_step[rail]),
        .i_assigned_count(i_assigned_count[rail]),
        .o_vadc_start    (o_vadc_start[rail]),
        .i_vadc_valid    (i_vadc_valid[rail]),
        .i_vadc_data     (i_vadc_data[rail]),
        .o_vsample_valid (o_vsample_valid[rail]),
        .o_vsample       (o_vsample[rail]),
        .o_vadc_timeout  (o_vadc_timeout[rail])
    );
  end

  // Current path
  nvr_sense_current #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_current (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_zero              (zero),
      .i_gain              (gain),
      .i_latency           (i_global_cfg.iadc_latency),
      .i_timeout           (i_global_cfg.iadc_timeout),
      .i_period            (period),
      .i_dead_on           (i_global_cfg.dead_ripple != '0),
      .i_phase_rail        (i_phase_rail),
      .i_phase_state       (i_phase_state),
      .i_boundary          (i_boundary),
      .i_phase_start       (i_phase_start),
      .i_phase_skipped     (i_phase_skipped),
      .i_phase_rise        (i_phase_rise),
      .i_phase_fall        (i_phase_fall),
      .i_iadc_valid        (i_iadc_valid),
      .i_iadc_data         (i_iadc_data),
      .o_phase_avg_valid   (o_phase_avg_valid),
      .o_phase_clipped     (o_phase_clipped),
      .o_phase_avg         (o_phase_avg),
      .o_capture_valid     (o_capture_valid),
      .o_capture_valley    (o_capture_valley),
      .o_capture_peak      (o_capture_peak),
      .o_capture_width     (o_capture_width),
      .o_iadc_timeout      (o_iadc_timeout),
      .o_lone_dead         (o_lone_dead),
      .o_rail_current_valid(summed_valid),
      .o_rail_current      (o_rail_current),
      .o_rail_valley       (summed_valley)
  );

  // A rail current still in the adder tree when its rail turns off is dropped, so that a restart
  // a few cycles later never sees the load of the run before. Boundaries are at least a period
  // apart, so one flag per rail covers the one sum in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_kept_r <= '0;
    end else begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (i_rail_state[rail] == RAIL_OFF) begin
          run_kept_r[rail] <= 1'b0;
        end else if (i_boundary[rail]) begin
          run_kept_r[rail] <= 1'b1;
        end
      end
    end
  end

  assign o_rail_current_valid = summed_valid & run_kept_r;
  assign o_rail_valley        = summed_valley & run_kept_r;

endmodule
