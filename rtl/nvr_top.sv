// Neckar-VR multiphase voltage-regulator controller, top level
module nvr_top
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic [APB_DATA_W-1:0] o_prdata,

    // Voltage ADCs
    output logic [NUM_RAILS-1:0]              o_vadc_start,
    input  logic [NUM_RAILS-1:0]              i_vadc_valid,
    input  logic [NUM_RAILS-1:0][VCODE_W-1:0] i_vadc_data,

    // Current ADCs
    input logic [NUM_PHASES-1:0]              i_iadc_valid,
    input logic [NUM_PHASES-1:0][ICODE_W-1:0] i_iadc_data,

    // Power stages
    output logic [NUM_PHASES-1:0] o_pwm_high,
    output logic [NUM_PHASES-1:0] o_pwm_low,
    output logic [NUM_PHASES-1:0] o_stage_en,
    input  logic [NUM_PHASES-1:0] i_stage_fault,

    // Interrupt and duty trace
    output logic                             o_irq,
    output logic [NUM_RAILS-1:0]             o_duty_valid,
    output logic [NUM_RAILS-1:0][DUTY_W-1:0] o_duty
);

  // Settings
  rail_cfg_t    [ NUM_RAILS-1:0]                 rail_cfg;
  rail_direct_t [ NUM_RAILS-1:0]                 rail_direct;
  phase_cfg_t   [NUM_PHASES-1:0]                 phase_cfg;
  global_cfg_t                                   global_cfg;
  logic         [NUM_PHASES-1:0]                 phase_assign;
  logic         [NUM_PHASES-1:0]                 phase_rail;
  coef_bank_t   [ NUM_RAILS-1:0][           1:0] coef;
  logic         [ NUM_RAILS-1:0]                 commit;
  rail_state_e  [ NUM_RAILS-1:0]                 rail_state;
  logic         [ NUM_RAILS-1:0][   VCODE_W-1:0] target;
  logic         [ NUM_RAILS-1:0]                 slew_done;
  logic         [ NUM_RAILS-1:0]                 soft_rising;
  logic         [ NUM_RAILS-1:0]                 descending;
  logic         [NUM_PHASES-1:0]                 iso_clear;
  logic         [ NUM_RAILS-1:0]                 fault_clear;
  logic                                          log_pop;
  logic                                          log_overflow_clear;

  // Timebases and modulators
  logic         [ NUM_RAILS-1:0]                 boundary;
  logic         [ NUM_RAILS-1:0][  PERIOD_W-1:0] master_count;
  logic         [ NUM_RAILS-1:0]                 period_settled;
  logic         [NUM_PHASES-1:0]                 phase_start;
  logic         [NUM_PHASES-1:0]                 phase_skipped;
  logic         [NUM_PHASES-1:0]                 phase_rise;
  logic         [NUM_PHASES-1:0]                 phase_fall;
  logic         [NUM_PHASES-1:0]                 phase_high;
  logic         [NUM_PHASES-1:0]                 phase_blank;
  logic         [NUM_PHASES-1:0]                 phase_running;
  logic         [NUM_PHASES-1:0]                 shed_done;

  // Sense
  logic         [ NUM_RAILS-1:0]                 vsample_valid;
  logic         [ NUM_RAILS-1:0][   VCODE_W-1:0] vsample;
  logic         [ NUM_RAILS-1:0]                 vadc_timeout;
  logic         [NUM_PHASES-1:0]                 phase_avg_valid;
  logic         [NUM_PHASES-1:0]                 phase_clipped;
  logic signed  [NUM_PHASES-1:0][     CUR_W-1:0] phase_avg;
  logic         [NUM_PHASES-1:0]                 capture_valid;
  logic         [NUM_PHASES-1:0][   ICODE_W-1:0] capture_valley;
  logic         [NUM_PHASES-1:0][   ICODE_W-1:0] capture_peak;
  logic         [NUM_PHASES-1:0][  TIMING_W-1:0] capture_width;
  logic         [NUM_PHASES-1:0]                 iadc_timeout;
  logic         [NUM_PHASES-1:0]                 lone_dead;
  logic         [ NUM_RAILS-1:0]                 rail_current_valid;
  logic signed  [ NUM_RAILS-1:0][RAIL_CUR_W-1:0] rail_current;
  logic         [ NUM_RAILS-1:0]                 rail_valley;

  // Compensator
  logic         [ NUM_RAILS-1:0][  ONTIME_W-1:0] ontime;
  logic         [ NUM_RAILS-1:0][           1:0] bank_in_use;
  logic         [ NUM_RAILS-1:0]                 swap_done;
  logic         [ NUM_RAILS-1:0][ OVERRUN_W-1:0] overrun_count;
  logic         [ NUM_RAILS-1:0]                 error_valid;
  logic signed  [ NUM_RAILS-1:0][     ERR_W-1:0] error;

  // Sharing
  logic signed  [NUM_PHASES-1:0][    TRIM_W-1:0] share_trim;

  // Phase management
  phase_state_e [NUM_PHASES-1:0]                 phase_state;
  logic         [NUM_PHASES-1:0][  PERIOD_W-1:0] phase_offset;
  logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] active_count;
  logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] assigned_count;
  logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] healthy_count;
  logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] drive_count;
  logic         [ NUM_RAILS-1:0][  PERIOD_W-1:0] sample_step;
  logic         [ NUM_RAILS-1:0]                 no_phase;

  // Protection
  logic         [NUM_PHASES-1:0]                 stage_fault_sync;
  logic         [NUM_PHASES-1:0]                 isolated;
  logic         [NUM_PHASES-1:0][           3:0] iso_cause;
  logic         [NUM_PHASES-1:0]                 oc_cut;
  logic         [NUM_PHASES-1:0][OC_COUNT_W-1:0] oc_count;
  prot_state_e  [ NUM_RAILS-1:0]                 prot_state;
  logic         [ NUM_RAILS-1:0]                 restart;
  logic         [ NUM_RAILS-1:0][           3:0] last_fault;
  logic         [ NUM_RAILS-1:0][   RETRY_W-1:0] retry_count;
  logic         [ NUM_RAILS-1:0][   VCODE_W-1:0] window_ov;
  logic         [ NUM_RAILS-1:0][   VCODE_W-1:0] window_uv;
  logic         [ NUM_RAILS-1:0]                 rail_fault_event;
  logic                                          iso_event;
  logic         [APB_DATA_W-1:0]                 log_head;
  logic                                          log_empty;
  logic         [   LOG_PTR_W:0]                 log_count;
  logic                                          log_overflow;

  // Registers, sequencer, slewing, telemetry
  nvr_ctrl #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .i_pstrb             (i_pstrb),
      .i_pprot             (i_pprot),
      .o_pready            (o_pready),
      .o_pslverr           (o_pslverr),
      .o_prdata            (o_prdata),
      .o_irq               (o_irq),
      .o_rail_cfg          (rail_cfg),
      .o_rail_direct       (rail_direct),
      .o_phase_cfg         (phase_cfg),
      .o_global_cfg        (global_cfg),
      .o_phase_assign      (phase_assign),
      .o_phase_rail        (phase_rail),
      .o_coef              (coef),
      .o_commit            (commit),
      .o_rail_state        (rail_state),
      .o_target            (target),
      .o_slew_done         (slew_done),
      .o_soft_rising       (soft_rising),
      .o_descending        (descending),
      .o_iso_clear         (iso_clear),
      .o_fault_clear       (fault_clear),
      .o_log_pop           (log_pop),
      .o_log_overflow_clear(log_overflow_clear),
      .i_boundary          (boundary),
      .i_period_settled    (period_settled),
      .i_vsample_valid     (vsample_valid),
      .i_vsample           (vsample),
      .i_rail_current_valid(rail_current_valid),
      .i_rail_current      (rail_current),
      .i_phase_avg_valid   (phase_avg_valid),
      .i_phase_avg         (phase_avg),
      .i_bank_in_use       (bank_in_use),
      .i_swap_done         (swap_done),
      .i_overrun_count     (overrun_count),
      .i_share_trim        (share_trim),
      .i_phase_state       (phase_state),
      .i_active_count      (active_count),
      .i_assigned_count    (assigned_count),
      .i_healthy_count     (healthy_count),
      .i_drive_count       (drive_count),
      .i_isolated          (isolated),
      .i_iso_cause         (iso_cause),
      .i_oc_count          (oc_count),
      .i_prot_state        (prot_state),
      .i_restart           (restart),
      .i_last_fault        (last_fault),
      .i_retry_count       (retry_count),
      .i_window_ov         (window_ov),
      .i_window_uv         (window_uv),
      .i_rail_fault_event  (rail_fault_event),
      .i_iso_event         (iso_event),
      .i_log_head          (log_head),
      .i_log_empty         (log_empty),
      .i_log_count         (log_count),
      .i_log_overflow      (log_overflow)
  );

  // Sample capture and trim
  nvr_sense #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_sense (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rail_cfg          (rail_cfg),
      .i_rail_direct       (rail_direct),
      .i_phase_cfg         (phase_cfg),
      .i_global_cfg        (global_cfg),
      .i_phase_rail        (phase_rail),
      .i_rail_state        (rail_state),
      .i_prot_state        (prot_state),
      .i_boundary          (boundary),
      .i_master_count      (master_count),
      .i_sample_step       (sample_step),
      .i_assigned_count    (assigned_count),
      .i_phase_state       (phase_state),
      .i_phase_start       (phase_start),
      .i_phase_skipped     (phase_skipped),
      .i_phase_rise        (phase_rise),
      .i_phase_fall        (phase_fall),
      .o_vadc_start        (o_vadc_start),
      .i_vadc_valid        (i_vadc_valid),
      .i_vadc_data         (i_vadc_data),
      .i_iadc_valid        (i_iadc_valid),
      .i_iadc_data         (i_iadc_data),
      .o_vsample_valid     (vsample_valid),
      .o_vsample           (vsample),
      .o_vadc_timeout      (vadc_timeout),
      .o_phase_avg_valid   (phase_avg_valid),
      .o_phase_clipped     (phase_clipped),
      .o_phase_avg         (phase_avg),
      .o_capture_valid     (capture_valid),
      .o_capture_valley    (capture_valley),
      .o_capture_peak      (capture_peak),
      .o_capture_width     (capture_width),
      .o_iadc_timeout      (iadc_timeout),
      .o_lone_dead         (lone_dead),
      .o_rail_current_valid(rail_current_valid),
      .o_rail_current      (rail_current),
      .o_rail_valley       (rail_valley)
  );

  // Compensator and shared MAC
  nvr_comp #(
      .NUM_RAILS(NUM_RAILS)
  ) u_comp (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rail_cfg          (rail_cfg),
      .i_coef              (coef),
      .i_commit            (commit),
      .i_rail_state        (rail_state),
      .i_prot_state        (prot_state),
      .i_target            (target),
      .i_boundary          (boundary),
      .i_vsample_valid     (vsample_valid),
      .i_vsample           (vsample),
      .i_rail_current_valid(rail_current_valid),
      .i_rail_current      (rail_current),
      .i_rail_valley       (rail_valley),
      .i_drive_count       (drive_count),
      .o_error_valid       (error_valid),
      .o_error             (error),
      .o_duty_valid        (o_duty_valid),
      .o_duty              (o_duty),
      .o_ontime            (ontime),
      .o_bank_in_use       (bank_in_use),
      .o_swap_done         (swap_done),
      .o_overrun_count     (overrun_count)
  );

  // Current balance
  nvr_share #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_share (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rail_cfg       (rail_cfg),
      .i_phase_cfg      (phase_cfg),
      .i_phase_rail     (phase_rail),
      .i_phase_state    (phase_state),
      .i_active_count   (active_count),
      .i_phase_avg_valid(phase_avg_valid),
      .i_phase_clipped  (phase_clipped),
      .i_phase_avg      (phase_avg),
      .o_share_trim     (share_trim)
  );

  // Active sets and interleave
  nvr_phase #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_phase (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rail_cfg          (rail_cfg),
      .i_phase_assign      (phase_assign),
      .i_phase_rail        (phase_rail),
      .i_commit            (commit),
      .i_rail_state        (rail_state),
      .i_prot_state        (prot_state),
      .i_boundary          (boundary),
      .i_rail_current_valid(rail_current_valid),
      .i_rail_current      (rail_current),
      .i_error_valid       (error_valid),
      .i_error             (error),
      .i_isolated          (isolated),
      .i_phase_running     (phase_running),
      .i_shed_done         (shed_done),
      .o_phase_state       (phase_state),
      .o_phase_offset      (phase_offset),
      .o_active_count      (active_count),
      .o_assigned_count    (assigned_count),
      .o_healthy_count     (healthy_count),
      .o_drive_count       (drive_count),
      .o_sample_step       (sample_step),
      .o_no_phase          (no_phase)
  );

  // Timebases and modulators
  nvr_dpwm #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_dpwm (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rail_cfg      (rail_cfg),
      .i_commit        (commit),
      .i_rail_state    (rail_state),
      .i_prot_state    (prot_state),
      .i_soft_rising   (soft_rising),
      .i_descending    (descending),
      .i_phase_rail    (phase_rail),
      .i_ontime        (ontime),
      .i_share_trim    (share_trim),
      .i_phase_state   (phase_state),
      .i_phase_offset  (phase_offset),
      .i_isolated      (isolated),
      .i_oc_cut        (oc_cut),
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
      .o_pwm_high      (o_pwm_high),
      .o_pwm_low       (o_pwm_low),
      .o_stage_en      (o_stage_en)
  );

  // Stage fault flags are asynchronous pins
  nvr_sync #(
      .WIDTH(NUM_PHASES)
  ) u_stage_fault_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_stage_fault),
      .o_sync (stage_fault_sync)
  );

  // Fault detection, isolation and log
  nvr_prot #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_prot (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rail_cfg          (rail_cfg),
      .i_rail_direct       (rail_direct),
      .i_phase_cfg         (phase_cfg),
      .i_global_cfg        (global_cfg),
      .i_phase_rail        (phase_rail),
      .i_commit            (commit),
      .i_rail_state        (rail_state),
      .i_slew_done         (slew_done),
      .i_iso_clear         (iso_clear),
      .i_fault_clear       (fault_clear),
      .i_log_pop           (log_pop),
      .i_log_overflow_clear(log_overflow_clear),
      .i_stage_fault       (stage_fault_sync),
      .i_iadc_valid        (i_iadc_valid),
      .i_iadc_data         (i_iadc_data),
      .i_vsample_valid     (vsample_valid),
      .i_vsample           (vsample),
      .i_vadc_timeout      (vadc_timeout),
      .i_capture_valid     (capture_valid),
      .i_capture_valley    (capture_valley),
      .i_capture_peak      (capture_peak),
      .i_capture_width     (capture_width),
      .i_iadc_timeout      (iadc_timeout),
      .i_lone_dead         (lone_dead),
      .i_phase_state       (phase_state),
      .i_phase_high        (phase_high),
      .i_phase_blank       (phase_blank),
      .i_phase_start       (phase_start),
      .i_no_phase          (no_phase),
      .i_healthy_count     (healthy_count),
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

`ifndef SYNTHESIS
  // Stage outputs at the ports
  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_port_check
    a_no_overlap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(o_pwm_high[phase] && o_pwm_low[phase]));
    a_isolated_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n && isolated[phase]
    ) |-> !o_pwm_high[phase] && !o_pwm_low[phase]);
    a_isolated_enable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $past(
        i_rst_n && isolated[phase], 2
    ) |-> !o_stage_en[phase]);
  end
`endif

endmodule
