// Neckar-VR protection: phase and rail faults, isolation, crowbar, hiccup and fault log
//
// One phase block per phase handles overcurrent, dead-phase detection and isolation, and one
// rail block per rail runs the OV/UV window and the crowbar, hiccup and latch-off responses.
// The rail blocks see only their own rail's inputs. Both kinds of block raise log events into
// the shared fault log, which never feeds back into regulation.
module nvr_prot
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and software requests
    // verilator lint_off UNUSEDSIGNAL
    // Setting structs are shared by every unit, and only some of their fields act here.
    input rail_cfg_t    [ NUM_RAILS-1:0] i_rail_cfg,
    input rail_direct_t [ NUM_RAILS-1:0] i_rail_direct,
    input phase_cfg_t   [NUM_PHASES-1:0] i_phase_cfg,
    input global_cfg_t                   i_global_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [NUM_PHASES-1:0] i_phase_rail,
    input logic         [ NUM_RAILS-1:0] i_commit,
    input rail_state_e  [ NUM_RAILS-1:0] i_rail_state,
    input logic         [ NUM_RAILS-1:0] i_slew_done,
    input logic         [NUM_PHASES-1:0] i_iso_clear,
    input logic         [ NUM_RAILS-1:0] i_fault_clear,
    input logic                          i_log_pop,
    input logic                          i_log_overflow_clear,

    // Fault inputs
    input logic [NUM_PHASES-1:0]               i_stage_fault,
    input logic [NUM_PHASES-1:0]               i_iadc_valid,
    input logic [NUM_PHASES-1:0][ ICODE_W-1:0] i_iadc_data,
    input logic [ NUM_RAILS-1:0]               i_vsample_valid,
    input logic [ NUM_RAILS-1:0][ VCODE_W-1:0] i_vsample,
    input logic [ NUM_RAILS-1:0]               i_vadc_timeout,
    input logic [NUM_PHASES-1:0]               i_capture_valid,
    input logic [NUM_PHASES-1:0][ ICODE_W-1:0] i_capture_valley,
    input logic [NUM_PHASES-1:0][ ICODE_W-1:0] i_capture_peak,
    input logic [NUM_PHASES-1:0][TIMING_W-1:0] i_capture_width,
    input logic [NUM_PHASES-1:0]               i_iadc_timeout,
    input logic [NUM_PHASES-1:0]               i_lone_dead,

    // Phase and rail status
    input phase_state_e [NUM_PHASES-1:0]              i_phase_state,
    input logic         [NUM_PHASES-1:0]              i_phase_high,
    input logic         [NUM_PHASES-1:0]              i_phase_blank,
    input logic         [NUM_PHASES-1:0]              i_phase_start,
    input logic         [ NUM_RAILS-1:0]              i_no_phase,
    input logic         [ NUM_RAILS-1:0][COUNT_W-1:0] i_healthy_count,

    // Phase results
    output logic [NUM_PHASES-1:0]                 o_isolated,
    output logic [NUM_PHASES-1:0][           3:0] o_iso_cause,
    output logic [NUM_PHASES-1:0]                 o_oc_cut,
    output logic [NUM_PHASES-1:0][OC_COUNT_W-1:0] o_oc_count,

    // Rail results
    output prot_state_e [NUM_RAILS-1:0]              o_prot_state,
    output logic        [NUM_RAILS-1:0]              o_restart,
    output logic        [NUM_RAILS-1:0][        3:0] o_last_fault,
    output logic        [NUM_RAILS-1:0][RETRY_W-1:0] o_retry_count,
    output logic        [NUM_RAILS-1:0][VCODE_W-1:0] o_window_ov,
    output logic        [NUM_RAILS-1:0][VCODE_W-1:0] o_window_uv,

    // Events and log
    output logic [ NUM_RAILS-1:0] o_rail_fault_event,
    output logic                  o_iso_event,
    output logic [APB_DATA_W-1:0] o_log_head,
    output logic                  o_log_empty,
    output logic [   LOG_PTR_W:0] o_log_count,
    output logic                  o_log_overflow
);

  localparam int RAIL_SOURCES = 5;
  localparam int PHASE_SOURCES = 3;
  localparam int NUM_SOURCES = NUM_RAILS * RAIL_SOURCES + NUM_PHASES * PHASE_SOURCES;
  localparam int PHASE_BASE_INDEX = NUM_RAILS * RAIL_SOURCES;

  logic [ NUM_PHASES-1:0]                    iso_new;
  logic                                      iso_event_r;
  logic [ NUM_PHASES-1:0][PHASE_SOURCES-1:0] phase_event;
  logic [  NUM_RAILS-1:0][ RAIL_SOURCES-1:0] rail_event;
  logic [NUM_SOURCES-1:0]                    log_pending;
  logic                                      log_push;
  logic [NUM_SOURCES-1:0]                    log_push_source;
  logic [ APB_DATA_W-1:0]                    log_push_record;

  // Phase blocks
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    fault_code_e iso_cause;

    nvr_prot_phase #(
        .PHASE_SOURCES(PHASE_SOURCES)
    ) u_phase (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_oc_limit      (i_phase_cfg[p].oc_limit),
        .i_dead_ripple   (i_global_cfg.dead_ripple),
        .i_dead_min_on   (i_global_cfg.dead_min_on),
        .i_iadc_timeout  (i_global_cfg.iadc_timeout),
        .i_phase_state   (i_phase_state[p]),
        .i_phase_high    (i_phase_high[p]),
        .i_phase_blank   (i_phase_blank[p]),
        .i_phase_start   (i_phase_start[p]),
        .i_stage_fault   (i_stage_fault[p]),
        .i_iadc_valid    (i_iadc_valid[p]),
        .i_iadc_data     (i_iadc_data[p]),
        .i_iadc_silent   (i_iadc_timeout[p]),
        .i_capture_valid (i_capture_valid[p]),
        .i_capture_valley(i_capture_valley[p]),
        .i_capture_peak  (i_capture_peak[p]),
        .i_capture_width (i_capture_width[p]),
        .i_lone_dead     (i_lone_dead[p]),
        .i_iso_clear     (i_iso_clear[p]),
        .o_isolated      (o_isolated[p]),
        .o_iso_cause     (iso_cause),
        .o_oc_cut        (o_oc_cut[p]),
        .o_oc_count      (o_oc_count[p]),
        .o_iso_new       (iso_new[p]),
        .o_log_event     (phase_event[p])
    );

    assign o_iso_cause[p] = iso_cause;
  end

  // Rail blocks
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    fault_code_e last_fault;

    nvr_prot_rail #(
        .RAIL_SOURCES(RAIL_SOURCES)
    ) u_rail (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_ov_code      (i_rail_cfg[r].ov_code),
        .i_ov_release   (i_rail_cfg[r].ov_release),
        .i_uv_code      (i_rail_cfg[r].uv_code),
        .i_uv_count     (i_rail_cfg[r].uv_count),
        .i_enable       (i_rail_direct[r].enable),
        .i_latch_mode   (i_rail_direct[r].latch_mode),
        .i_hiccup_time  (i_rail_direct[r].hiccup_time),
        .i_retry_limit  (i_rail_direct[r].retry_limit),
        .i_commit       (i_commit[r]),
        .i_rail_state   (i_rail_state[r]),
        .i_slew_done    (i_slew_done[r]),
        .i_fault_clear  (i_fault_clear[r]),
        .i_healthy_count(i_healthy_count[r]),
        .i_vsample_valid(i_vsample_valid[r]),
        .i_vsample      (i_vsample[r]),
        .i_vadc_timeout (i_vadc_timeout[r]),
        .i_no_phase     (i_no_phase[r]),
        .o_prot_state   (o_prot_state[r]),
        .o_restart      (o_restart[r]),
        .o_last_fault   (last_fault),
        .o_retry_count  (o_retry_count[r]),
        .o_window_ov    (o_window_ov[r]),
        .o_window_uv    (o_window_uv[r]),
        .o_fault_event  (o_rail_fault_event[r]),
        .o_log_event    (rail_event[r])
    );

    assign o_last_fault[r] = last_fault;
  end

  // Isolation event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iso_event_r <= 1'b0;
    end else begin
      iso_event_r <= |iso_new;
    end
  end

  assign o_iso_event = iso_event_r;

  // Fault log
  nvr_prot_log #(
      .NUM_RAILS    (NUM_RAILS),
      .NUM_PHASES   (NUM_PHASES),
      .RAIL_SOURCES (RAIL_SOURCES),
      .PHASE_SOURCES(PHASE_SOURCES)
  ) u_log (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rail_event    (rail_event),
      .i_phase_event   (phase_event),
      .i_phase_rail    (i_phase_rail),
      .i_pop           (i_log_pop),
      .i_overflow_clear(i_log_overflow_clear),
      .o_head          (o_log_head),
      .o_empty         (o_log_empty),
      .o_count         (o_log_count),
      .o_overflow      (o_log_overflow),
      .o_pending       (log_pending),
      .o_push          (log_push),
      .o_push_source   (log_push_source),
      .o_push_record   (log_push_record)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  // Every event leaves its source pending
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rail_event[r] != '0 |=>
      ($past(rail_event[r]) & ~log_pending[r*RAIL_SOURCES+:RAIL_SOURCES]) == '0);
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_event[p] != '0 |=>
      ($past(phase_event[p]) &
       ~log_pending[PHASE_BASE_INDEX+p*PHASE_SOURCES+:PHASE_SOURCES]) == '0);

    // A phase fault is logged only for a phase not yet isolated
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_event[p] != '0 |-> !o_isolated[p]);
  end

  // A written record carries its valid bit and one source
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    log_push |-> log_push_record[LOG_VALID_BIT] && $onehot(log_push_source));
  // verilog_format: on
`endif

endmodule
