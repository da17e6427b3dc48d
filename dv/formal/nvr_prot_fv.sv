// Proof harness for phase isolation in nvr_prot
module nvr_prot_fv
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input rail_cfg_t    [ NUM_RAILS-1:0]               i_rail_cfg,
    input rail_direct_t [ NUM_RAILS-1:0]               i_rail_direct,
    input phase_cfg_t   [NUM_PHASES-1:0]               i_phase_cfg,
    input global_cfg_t                                 i_global_cfg,
    input logic         [NUM_PHASES-1:0]               i_phase_rail,
    input logic         [ NUM_RAILS-1:0]               i_commit,
    input rail_state_e  [ NUM_RAILS-1:0]               i_rail_state,
    input logic         [ NUM_RAILS-1:0]               i_slew_done,
    input logic         [NUM_PHASES-1:0]               i_iso_clear,
    input logic         [ NUM_RAILS-1:0]               i_fault_clear,
    input logic                                        i_log_pop,
    input logic                                        i_log_overflow_clear,
    input logic         [NUM_PHASES-1:0]               i_stage_fault,
    input logic         [NUM_PHASES-1:0]               i_iadc_valid,
    input logic         [NUM_PHASES-1:0][ ICODE_W-1:0] i_iadc_data,
    input logic         [ NUM_RAILS-1:0]               i_vsample_valid,
    input logic         [ NUM_RAILS-1:0][ VCODE_W-1:0] i_vsample,
    input logic         [ NUM_RAILS-1:0]               i_vadc_timeout,
    input logic         [NUM_PHASES-1:0]               i_capture_valid,
    input logic         [NUM_PHASES-1:0][ ICODE_W-1:0] i_capture_valley,
    input logic         [NUM_PHASES-1:0][ ICODE_W-1:0] i_capture_peak,
    input logic         [NUM_PHASES-1:0][TIMING_W-1:0] i_capture_width,
    input logic         [NUM_PHASES-1:0]               i_iadc_timeout,
    input logic         [NUM_PHASES-1:0]               i_lone_dead,
    input phase_state_e [NUM_PHASES-1:0]               i_phase_state,
    input logic         [NUM_PHASES-1:0]               i_phase_high,
    input logic         [NUM_PHASES-1:0]               i_phase_blank,
    input logic         [NUM_PHASES-1:0]               i_phase_start,
    input logic         [ NUM_RAILS-1:0]               i_no_phase,
    input logic         [ NUM_RAILS-1:0][ COUNT_W-1:0] i_healthy_count
);

  logic        [NUM_PHASES-1:0]                 isolated;

  // The proof watches only the isolation outputs
  // verilator lint_off UNUSEDSIGNAL
  logic        [NUM_PHASES-1:0][           3:0] iso_cause;
  logic        [NUM_PHASES-1:0]                 oc_cut;
  logic        [NUM_PHASES-1:0][OC_COUNT_W-1:0] oc_count;
  prot_state_e [ NUM_RAILS-1:0]                 prot_state;
  logic        [ NUM_RAILS-1:0]                 restart;
  logic        [ NUM_RAILS-1:0][           3:0] last_fault;
  logic        [ NUM_RAILS-1:0][   RETRY_W-1:0] retry_count;
  logic        [ NUM_RAILS-1:0][   VCODE_W-1:0] window_ov;
  logic        [ NUM_RAILS-1:0][   VCODE_W-1:0] window_uv;
  logic        [ NUM_RAILS-1:0]                 rail_fault_event;
  logic                                         iso_event;
  logic        [APB_DATA_W-1:0]                 log_head;
  logic                                         log_empty;
  logic        [   LOG_PTR_W:0]                 log_count;
  logic                                         log_overflow;
  // verilator lint_on UNUSEDSIGNAL

  nvr_prot #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rail_cfg          (i_rail_cfg),
      .i_rail_direct       (i_rail_direct),
      .i_phase_cfg         (i_phase_cfg),
      .i_global_cfg        (i_global_cfg),
      .i_phase_rail        (i_phase_rail),
      .i_commit            (i_commit),
      .i_rail_state        (i_rail_state),
      .i_slew_done         (i_slew_done),
      .i_iso_clear         (i_iso_clear),
      .i_fault_clear       (i_fault_clear),
      .i_log_pop           (i_log_pop),
      .i_log_overflow_clear(i_log_overflow_clear),
      .i_stage_fault       (i_stage_fault),
      .i_iadc_valid        (i_iadc_valid),
      .i_iadc_data         (i_iadc_data),
      .i_vsample_valid     (i_vsample_valid),
      .i_vsample           (i_vsample),
      .i_vadc_timeout      (i_vadc_timeout),
      .i_capture_valid     (i_capture_valid),
      .i_capture_valley    (i_capture_valley),
      .i_capture_peak      (i_capture_peak),
      .i_capture_width     (i_capture_width),
      .i_iadc_timeout      (i_iadc_timeout),
      .i_lone_dead         (i_lone_dead),
      .i_phase_state       (i_phase_state),
      .i_phase_high        (i_phase_high),
      .i_phase_blank       (i_phase_blank),
      .i_phase_start       (i_phase_start),
      .i_no_phase          (i_no_phase),
      .i_healthy_count     (i_healthy_count),
      .o_isolated          (isolated),
      .o_iso_cause         (iso_cause),
      .o_oc_cut            (oc_cut),
      .o_oc_count          (oc_count),
      .o_prot_state        (prot_state),
      .o_restart           (restart),
      .o_last_fault        (last_fault),
      .o_retry_count       (retry_count),
      .o_window_ov         (window_ov),
      .o_window_uv         (window_uv),
      .o_rail_fault_event  (rail_fault_event),
      .o_iso_event         (iso_event),
      .o_log_head          (log_head),
      .o_log_empty         (log_empty),
      .o_log_count         (log_count),
      .o_log_overflow      (log_overflow)
  );

  // Previous cycle
  // The solver starts from this initial value, nothing else relies on one
  // verilator lint_off PROCASSINIT
  logic                  past_valid = 1'b0;
  // verilator lint_on PROCASSINIT
  logic                  reset_done;
  logic [NUM_PHASES-1:0] isolated_past;
  logic [NUM_PHASES-1:0] clear_past;
  logic [NUM_PHASES-1:0] stage_past;
  logic [NUM_PHASES-1:0] timeout_past;

  always_ff @(posedge i_clk) begin
    past_valid    <= 1'b1;
    reset_done    <= i_rst_n;
    isolated_past <= isolated;
    clear_past    <= i_iso_clear;
    stage_past    <= i_stage_fault;
    timeout_past  <= i_iadc_timeout;
  end

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // An isolated phase stays isolated until a legal clear, and a stage fault always isolates
  always_comb begin
    if (past_valid && reset_done) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (isolated_past[p] && !isolated[p]) begin
          assert (clear_past[p] && !stage_past[p] && !timeout_past[p]);
        end
        if (stage_past[p]) begin
          assert (isolated[p]);
        end
      end
    end
  end

endmodule
