// Proof harness for dead-phase isolation of one phase and the crowbar timeout of one rail
module nvr_prot_dead_fv
  import nvr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Phase inputs
    input logic         [       ICODE_W-1:0] i_oc_limit,
    input logic         [       ICODE_W-1:0] i_dead_ripple,
    input logic         [      TIMING_W-1:0] i_dead_min_on,
    input logic         [IADC_TIMEOUT_W-1:0] i_iadc_timeout,
    input phase_state_e                      i_phase_state,
    input logic                              i_phase_high,
    input logic                              i_phase_blank,
    input logic                              i_phase_start,
    input logic                              i_stage_fault,
    input logic                              i_iadc_valid,
    input logic         [       ICODE_W-1:0] i_iadc_data,
    input logic                              i_iadc_silent,
    input logic                              i_capture_valid,
    input logic         [       ICODE_W-1:0] i_capture_valley,
    input logic         [       ICODE_W-1:0] i_capture_peak,
    input logic         [      TIMING_W-1:0] i_capture_width,
    input logic                              i_lone_dead,
    input logic                              i_iso_clear,

    // Rail inputs
    input logic        [   VCODE_W-1:0] i_ov_code,
    input logic        [   VCODE_W-1:0] i_ov_release,
    input logic        [   VCODE_W-1:0] i_uv_code,
    input logic        [UV_COUNT_W-1:0] i_uv_count,
    input logic                         i_enable,
    input logic                         i_latch_mode,
    input logic        [  HICCUP_W-1:0] i_hiccup_time,
    input logic        [   RETRY_W-1:0] i_retry_limit,
    input logic                         i_commit,
    input rail_state_e                  i_rail_state,
    input logic                         i_slew_done,
    input logic                         i_fault_clear,
    input logic        [   COUNT_W-1:0] i_healthy_count,
    input logic                         i_vsample_valid,
    input logic        [   VCODE_W-1:0] i_vsample,
    input logic                         i_vadc_timeout,
    input logic                         i_no_phase
);

  localparam int PHASE_SOURCES = 3;
  localparam int RAIL_SOURCES = 5;
  localparam int SRC_DEAD = 1;
  localparam int SRC_VADC_TIMEOUT = 2;

  logic                            isolated;
  fault_code_e                     iso_cause;
  prot_state_e                     prot_state;
  fault_code_e                     last_fault;
  logic                            fault_event;
  logic        [ RAIL_SOURCES-1:0] rail_event;
  logic        [PHASE_SOURCES-1:0] phase_event;

  // Outputs the proof does not look at
  // verilator lint_off UNUSEDSIGNAL
  logic                            oc_cut;
  logic        [   OC_COUNT_W-1:0] oc_count;
  logic                            iso_new;
  logic                            restart;
  logic        [      RETRY_W-1:0] retry_count;
  logic        [      VCODE_W-1:0] window_ov;
  logic        [      VCODE_W-1:0] window_uv;
  // verilator lint_on UNUSEDSIGNAL

  nvr_prot_phase #(
      .PHASE_SOURCES(PHASE_SOURCES)
  ) u_phase (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_oc_limit      (i_oc_limit),
      .i_dead_ripple   (i_dead_ripple),
      .i_dead_min_on   (i_dead_min_on),
      .i_iadc_timeout  (i_iadc_timeout),
      .i_phase_state   (i_phase_state),
      .i_phase_high    (i_phase_high),
      .i_phase_blank   (i_phase_blank),
      .i_phase_start   (i_phase_start),
      .i_stage_fault   (i_stage_fault),
      .i_iadc_valid    (i_iadc_valid),
      .i_iadc_data     (i_iadc_data),
      .i_iadc_silent   (i_iadc_silent),
      .i_capture_valid (i_capture_valid),
      .i_capture_valley(i_capture_valley),
      .i_capture_peak  (i_capture_peak),
      .i_capture_width (i_capture_width),
      .i_lone_dead     (i_lone_dead),
      .i_iso_clear     (i_iso_clear),
      .o_isolated      (isolated),
      .o_iso_cause     (iso_cause),
      .o_oc_cut        (oc_cut),
      .o_oc_count      (oc_count),
      .o_iso_new       (iso_new),
      .o_log_event     (phase_event)
  );

  nvr_prot_rail #(
      .RAIL_SOURCES(RAIL_SOURCES)
  ) u_rail (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ov_code      (i_ov_code),
      .i_ov_release   (i_ov_release),
      .i_uv_code      (i_uv_code),
      .i_uv_count     (i_uv_count),
      .i_enable       (i_enable),
      .i_latch_mode   (i_latch_mode),
      .i_hiccup_time  (i_hiccup_time),
      .i_retry_limit  (i_retry_limit),
      .i_commit       (i_commit),
      .i_rail_state   (i_rail_state),
      .i_slew_done    (i_slew_done),
      .i_fault_clear  (i_fault_clear),
      .i_healthy_count(i_healthy_count),
      .i_vsample_valid(i_vsample_valid),
      .i_vsample      (i_vsample),
      .i_vadc_timeout (i_vadc_timeout),
      .i_no_phase     (i_no_phase),
      .o_prot_state   (prot_state),
      .o_restart      (restart),
      .o_last_fault   (last_fault),
      .o_retry_count  (retry_count),
      .o_window_ov    (window_ov),
      .o_window_uv    (window_uv),
      .o_fault_event  (fault_event),
      .o_log_event    (rail_event)
  );

  // Reference for the clipped rule, which the sense unit times
  logic clipped_dead;

  assign clipped_dead = i_lone_dead && (i_dead_ripple != '0);

  // Reference for the ripple rule
  logic signed [ICODE_W+1:0] ripple;
  logic signed [ICODE_W+1:0] threshold;
  logic                      ripple_dead;

  assign ripple = $signed({2'b00, i_capture_peak}) - $signed({2'b00, i_capture_valley});
  assign threshold = $signed({2'b00, i_dead_ripple});
  assign ripple_dead = i_capture_valid && (i_dead_ripple != '0) && (i_capture_width != '0) &&
      (i_capture_width >= i_dead_min_on) && (i_capture_valley != '0) &&
      (i_capture_valley != ICODE_W'(ICODE_MAX)) && (i_capture_peak != '0) &&
      (i_capture_peak != ICODE_W'(ICODE_MAX)) && (ripple < threshold);

  // Previous cycle
  // The solver starts from this initial value, nothing else relies on one
  // verilator lint_off PROCASSINIT
  logic        past_valid = 1'b0;
  // verilator lint_on PROCASSINIT
  logic        reset_done;
  logic        isolated_past;
  logic        clipped_past;
  logic        ripple_dead_past;
  logic        crowbar_timeout_past;
  prot_state_e response_past;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    reset_done <= i_rst_n;
    isolated_past <= isolated;
    clipped_past <= clipped_dead;
    ripple_dead_past <= ripple_dead;
    crowbar_timeout_past <= (prot_state == PROT_CROWBAR) && i_vadc_timeout &&
        (i_rail_state != RAIL_OFF);
    response_past <= i_latch_mode ? PROT_LATCHED : PROT_HICCUP;
  end

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  always_comb begin
    if (past_valid && reset_done && i_rst_n) begin
      // A dead-phase isolation needs a dead period or a timed run of lone clipped samples
      if (!isolated_past && isolated && (iso_cause == FAULT_DEAD)) begin
        assert (ripple_dead_past || clipped_past);
      end

      // A timed run always isolates, unless the rule is off
      if (clipped_past) begin
        assert (isolated);
      end

      // The dead-phase record comes only with a dead period or a timed run
      if (phase_event[SRC_DEAD]) begin
        assert (ripple_dead || clipped_dead);
      end

      // A voltage ADC timeout ends the crowbar with its own code, record and event
      if (crowbar_timeout_past) begin
        assert (prot_state == response_past);
        assert (last_fault == FAULT_VADC_TIMEOUT);
        assert (fault_event);
      end
      if ((prot_state == PROT_CROWBAR) && i_vadc_timeout && (i_rail_state != RAIL_OFF)) begin
        assert (rail_event[SRC_VADC_TIMEOUT]);
      end
    end
  end

endmodule
