// Register file, commit, rail sequencers, slewing, telemetry and interrupt.
// An APB4 front end decodes and checks each access in its first cycle and completes it in the
// second. The global block, one block per rail, one coefficient store per rail and one block per
// phase hold the registers, and their read words are ORed into the read data.
module nvr_ctrl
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
    output logic                  o_irq,

    // Settings and requests
    output rail_cfg_t    [ NUM_RAILS-1:0]              o_rail_cfg,
    output rail_direct_t [ NUM_RAILS-1:0]              o_rail_direct,
    output phase_cfg_t   [NUM_PHASES-1:0]              o_phase_cfg,
    output global_cfg_t                                o_global_cfg,
    output logic         [NUM_PHASES-1:0]              o_phase_assign,
    output logic         [NUM_PHASES-1:0]              o_phase_rail,
    output coef_bank_t   [ NUM_RAILS-1:0][        1:0] o_coef,
    output logic         [ NUM_RAILS-1:0]              o_commit,
    output rail_state_e  [ NUM_RAILS-1:0]              o_rail_state,
    output logic         [ NUM_RAILS-1:0][VCODE_W-1:0] o_target,
    output logic         [ NUM_RAILS-1:0]              o_slew_done,
    output logic         [ NUM_RAILS-1:0]              o_soft_rising,
    output logic         [ NUM_RAILS-1:0]              o_descending,
    output logic         [NUM_PHASES-1:0]              o_iso_clear,
    output logic         [ NUM_RAILS-1:0]              o_fault_clear,
    output logic                                       o_log_pop,
    output logic                                       o_log_overflow_clear,

    // Timebases and sense
    input logic        [ NUM_RAILS-1:0]                 i_boundary,
    input logic        [ NUM_RAILS-1:0]                 i_period_settled,
    input logic        [ NUM_RAILS-1:0]                 i_vsample_valid,
    input logic        [ NUM_RAILS-1:0][   VCODE_W-1:0] i_vsample,
    input logic        [ NUM_RAILS-1:0]                 i_rail_current_valid,
    input logic signed [ NUM_RAILS-1:0][RAIL_CUR_W-1:0] i_rail_current,
    input logic        [NUM_PHASES-1:0]                 i_phase_avg_valid,
    input logic signed [NUM_PHASES-1:0][     CUR_W-1:0] i_phase_avg,

    // Compensator
    input logic [NUM_RAILS-1:0][          1:0] i_bank_in_use,
    input logic [NUM_RAILS-1:0]                i_swap_done,
    input logic [NUM_RAILS-1:0][OVERRUN_W-1:0] i_overrun_count,

    // Sharing and phase management
    input logic signed  [NUM_PHASES-1:0][ TRIM_W-1:0] i_share_trim,
    input phase_state_e [NUM_PHASES-1:0]              i_phase_state,
    input logic         [ NUM_RAILS-1:0][COUNT_W-1:0] i_active_count,
    input logic         [ NUM_RAILS-1:0][COUNT_W-1:0] i_assigned_count,
    input logic         [ NUM_RAILS-1:0][COUNT_W-1:0] i_healthy_count,
    input logic         [ NUM_RAILS-1:0][COUNT_W-1:0] i_drive_count,

    // Protection
    input logic        [NUM_PHASES-1:0]                 i_isolated,
    input logic        [NUM_PHASES-1:0][           3:0] i_iso_cause,
    input logic        [NUM_PHASES-1:0][OC_COUNT_W-1:0] i_oc_count,
    input prot_state_e [ NUM_RAILS-1:0]                 i_prot_state,
    input logic        [ NUM_RAILS-1:0]                 i_restart,
    input logic        [ NUM_RAILS-1:0][           3:0] i_last_fault,
    input logic        [ NUM_RAILS-1:0][   RETRY_W-1:0] i_retry_count,
    input logic        [ NUM_RAILS-1:0][   VCODE_W-1:0] i_window_ov,
    input logic        [ NUM_RAILS-1:0][   VCODE_W-1:0] i_window_uv,
    input logic        [ NUM_RAILS-1:0]                 i_rail_fault_event,
    input logic                                         i_iso_event,
    input logic        [APB_DATA_W-1:0]                 i_log_head,
    input logic                                         i_log_empty,
    input logic        [   LOG_PTR_W:0]                 i_log_count,
    input logic                                         i_log_overflow
);

  // Front end
  logic                                  check_global;
  logic [ NUM_RAILS-1:0]                 check_rail;
  logic [ NUM_RAILS-1:0]                 check_coef;
  logic                                  select_global;
  logic [ NUM_RAILS-1:0]                 select_rail;
  logic [ NUM_RAILS-1:0]                 select_coef;
  logic [NUM_PHASES-1:0]                 select_phase;
  logic                                  peek_global;
  logic [ NUM_RAILS-1:0]                 peek_rail;
  logic [ NUM_RAILS-1:0]                 peek_coef;
  logic [NUM_PHASES-1:0]                 peek_phase;
  logic [           7:0]                 offset;
  logic [APB_DATA_W-1:0]                 wdata;
  logic [           3:0]                 strb;
  logic                                  write;
  logic                                  read;
  logic [APB_DATA_W-1:0]                 rdata;

  // Refusals and read words
  logic                                  refuse_global;
  logic [ NUM_RAILS-1:0]                 refuse_rail;
  logic [ NUM_RAILS-1:0]                 refuse_coef;
  logic [APB_DATA_W-1:0]                 rdata_global;
  logic [ NUM_RAILS-1:0][APB_DATA_W-1:0] rdata_rail;
  logic [ NUM_RAILS-1:0][APB_DATA_W-1:0] rdata_coef;
  logic [NUM_PHASES-1:0][APB_DATA_W-1:0] rdata_phase;

  // Between blocks
  logic [ NUM_RAILS-1:0]                 has_healthy;
  logic [ NUM_RAILS-1:0]                 rail_on;
  logic [ NUM_RAILS-1:0]                 swap_pending;
  logic [ NUM_RAILS-1:0]                 swap_done;
  logic [ NUM_RAILS-1:0]                 slew_done_rise;
  logic [ NUM_RAILS-1:0]                 swap_done_rise;
  logic [ NUM_RAILS-1:0]                 overrun_event;

  nvr_ctrl_apb #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_apb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_prdata       (o_prdata),
      .o_check_global (check_global),
      .o_check_rail   (check_rail),
      .o_check_coef   (check_coef),
      .i_refuse       (refuse_global || (|refuse_rail) || (|refuse_coef)),
      .o_peek_global  (peek_global),
      .o_peek_rail    (peek_rail),
      .o_peek_coef    (peek_coef),
      .o_peek_phase   (peek_phase),
      .o_select_global(select_global),
      .o_select_rail  (select_rail),
      .o_select_coef  (select_coef),
      .o_select_phase (select_phase),
      .o_offset       (offset),
      .o_wdata        (wdata),
      .o_strb         (strb),
      .o_write        (write),
      .o_read         (read),
      .i_rdata        (rdata)
  );

  // Global block
  nvr_ctrl_global #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_global (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_check             (check_global),
      .i_check_offset      (i_paddr[7:0]),
      .i_check_wdata       (i_pwdata[NUM_PHASES-1:0]),
      .i_check_strb        (i_pstrb[1:0]),
      .i_rail_on           (rail_on),
      .o_refuse            (refuse_global),
      .o_has_healthy       (has_healthy),
      .i_peek              (peek_global),
      .i_write             (write && select_global),
      .i_read              (read && select_global),
      .i_offset            (offset),
      .i_wdata             (wdata),
      .i_strb              (strb),
      .o_rdata             (rdata_global),
      .o_cfg               (o_global_cfg),
      .o_phase_assign      (o_phase_assign),
      .o_phase_rail        (o_phase_rail),
      .o_iso_clear         (o_iso_clear),
      .o_log_pop           (o_log_pop),
      .o_log_overflow_clear(o_log_overflow_clear),
      .o_irq               (o_irq),
      .i_rail_fault_event  (i_rail_fault_event),
      .i_iso_event         (i_iso_event),
      .i_commit            (o_commit),
      .i_slew_done_rise    (slew_done_rise),
      .i_swap_done_rise    (swap_done_rise),
      .i_overrun_event     (overrun_event),
      .i_isolated          (i_isolated),
      .i_log_head          (i_log_head),
      .i_log_empty         (i_log_empty),
      .i_log_count         (i_log_count),
      .i_log_overflow      (i_log_overflow)
  );

  // Rail blocks and coefficient banks
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    nvr_ctrl_rail u_rail (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_check             (check_rail[r]),
        .i_check_offset      (i_paddr[7:0]),
        .i_check_wdata       (i_pwdata[PERIOD_W-1:0]),
        .i_check_strb        (i_pstrb[1:0]),
        .i_has_healthy       (has_healthy[r]),
        .o_refuse            (refuse_rail[r]),
        .i_peek              (peek_rail[r]),
        .i_write             (write && select_rail[r]),
        .i_offset            (offset),
        .i_wdata             (wdata),
        .i_strb              (strb),
        .o_rdata             (rdata_rail[r]),
        .o_cfg               (o_rail_cfg[r]),
        .o_direct            (o_rail_direct[r]),
        .o_commit            (o_commit[r]),
        .o_state             (o_rail_state[r]),
        .o_target            (o_target[r]),
        .o_slew_done         (o_slew_done[r]),
        .o_soft_rising       (o_soft_rising[r]),
        .o_descending        (o_descending[r]),
        .o_fault_clear       (o_fault_clear[r]),
        .o_on                (rail_on[r]),
        .o_swap_pending      (swap_pending[r]),
        .o_swap_done         (swap_done[r]),
        .o_slew_done_rise    (slew_done_rise[r]),
        .o_swap_done_rise    (swap_done_rise[r]),
        .o_overrun_event     (overrun_event[r]),
        .i_boundary          (i_boundary[r]),
        .i_period_settled    (i_period_settled[r]),
        .i_vsample_valid     (i_vsample_valid[r]),
        .i_vsample           (i_vsample[r]),
        .i_rail_current_valid(i_rail_current_valid[r]),
        .i_rail_current      (i_rail_current[r]),
        .i_swap_done         (i_swap_done[r]),
        .i_overrun_count     (i_overrun_count[r]),
        .i_active_count      (i_active_count[r]),
        .i_assigned_count    (i_assigned_count[r]),
        .i_healthy_count     (i_healthy_count[r]),
        .i_drive_count       (i_drive_count[r]),
        .i_prot_state        (i_prot_state[r]),
        .i_restart           (i_restart[r]),
        .i_last_fault        (i_last_fault[r]),
        .i_retry_count       (i_retry_count[r]),
        .i_window_ov         (i_window_ov[r]),
        .i_window_uv         (i_window_uv[r])
    );

    nvr_ctrl_coef u_coef (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_check        (check_coef[r]),
        .i_check_bank   (i_paddr[6]),
        .i_active_select(o_rail_cfg[r].bank_select),
        .i_swap_pending (swap_pending[r]),
        .i_bank_in_use  (i_bank_in_use[r]),
        .i_swap_done    (swap_done[r]),
        .o_refuse       (refuse_coef[r]),
        .i_peek         (peek_coef[r]),
        .i_write        (write && select_coef[r]),
        .i_bank         (offset[6]),
        .i_index        (offset[5:2]),
        .i_wdata        (wdata),
        .i_strb         (strb),
        .o_rdata        (rdata_coef[r]),
        .o_coef         (o_coef[r])
    );
  end

  // Phase blocks
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    nvr_ctrl_phase u_phase (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_peek      (peek_phase[p]),
        .i_write     (write && select_phase[p]),
        .i_offset    (offset[4:0]),
        .i_wdata     (wdata),
        .i_strb      (strb),
        .o_rdata     (rdata_phase[p]),
        .o_cfg       (o_phase_cfg[p]),
        .i_avg_valid (i_phase_avg_valid[p]),
        .i_avg       (i_phase_avg[p]),
        .i_share_trim(i_share_trim[p]),
        .i_state     (i_phase_state[p]),
        .i_iso_cause (i_iso_cause[p]),
        .i_oc_count  (i_oc_count[p])
    );
  end

  // Read data, every block gives zero unless selected
  always_comb begin
    rdata = rdata_global;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rdata = rdata | rdata_rail[r] | rdata_coef[r];
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      rdata = rdata | rdata_phase[p];
    end
  end

  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

`ifndef SYNTHESIS
  // Refused writes change nothing
  a_refused_write_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && o_pready && o_pslverr
  ) |-> $stable(
      o_rail_direct
  ) && $stable(
      o_phase_cfg
  ) && $stable(
      o_global_cfg
  ) && $stable(
      o_coef
  ) && $stable(
      o_phase_assign
  ) && $stable(
      o_phase_rail
  ) && (o_iso_clear == '0) && (o_fault_clear == '0) && !o_log_pop && !o_log_overflow_clear);

  // Settings move only through an accepted write
  a_settings_need_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      write
  ) |-> $stable(
      o_rail_direct
  ) && $stable(
      o_phase_cfg
  ) && $stable(
      o_global_cfg
  ) && $stable(
      o_coef
  ) && $stable(
      o_phase_assign
  ) && $stable(
      o_phase_rail
  ));

`endif

endmodule
