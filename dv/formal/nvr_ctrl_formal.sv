// Commit atomicity harness for nvr_ctrl, every input is left to the solver
module nvr_ctrl_formal
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 2
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic                                          i_psel,
    input logic                                          i_penable,
    input logic                                          i_pwrite,
    input logic         [APB_ADDR_W-1:0]                 i_paddr,
    input logic         [APB_DATA_W-1:0]                 i_pwdata,
    input logic         [           3:0]                 i_pstrb,
    input logic         [           2:0]                 i_pprot,
    input logic         [ NUM_RAILS-1:0]                 i_boundary,
    input logic         [ NUM_RAILS-1:0]                 i_period_settled,
    input logic         [ NUM_RAILS-1:0]                 i_vsample_valid,
    input logic         [ NUM_RAILS-1:0][   VCODE_W-1:0] i_vsample,
    input logic         [ NUM_RAILS-1:0]                 i_rail_current_valid,
    input logic signed  [ NUM_RAILS-1:0][RAIL_CUR_W-1:0] i_rail_current,
    input logic         [NUM_PHASES-1:0]                 i_phase_avg_valid,
    input logic signed  [NUM_PHASES-1:0][     CUR_W-1:0] i_phase_avg,
    input logic         [ NUM_RAILS-1:0][           1:0] i_bank_in_use,
    input logic         [ NUM_RAILS-1:0]                 i_swap_done,
    input logic         [ NUM_RAILS-1:0][ OVERRUN_W-1:0] i_overrun_count,
    input logic signed  [NUM_PHASES-1:0][    TRIM_W-1:0] i_share_trim,
    input phase_state_e [NUM_PHASES-1:0]                 i_phase_state,
    input logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] i_active_count,
    input logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] i_assigned_count,
    input logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] i_healthy_count,
    input logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] i_drive_count,
    input logic         [NUM_PHASES-1:0]                 i_isolated,
    input logic         [NUM_PHASES-1:0][           3:0] i_iso_cause,
    input logic         [NUM_PHASES-1:0][OC_COUNT_W-1:0] i_oc_count,
    input prot_state_e  [ NUM_RAILS-1:0]                 i_prot_state,
    input logic         [ NUM_RAILS-1:0]                 i_restart,
    input logic         [ NUM_RAILS-1:0][           3:0] i_last_fault,
    input logic         [ NUM_RAILS-1:0][   RETRY_W-1:0] i_retry_count,
    input logic         [ NUM_RAILS-1:0][   VCODE_W-1:0] i_window_ov,
    input logic         [ NUM_RAILS-1:0][   VCODE_W-1:0] i_window_uv,
    input logic         [ NUM_RAILS-1:0]                 i_rail_fault_event,
    input logic                                          i_iso_event,
    input logic         [APB_DATA_W-1:0]                 i_log_head,
    input logic                                          i_log_empty,
    input logic         [   LOG_PTR_W:0]                 i_log_count,
    input logic                                          i_log_overflow
);

  logic                                       pready;
  logic                                       pslverr;
  logic         [APB_DATA_W-1:0]              prdata;
  logic                                       irq;
  rail_cfg_t    [ NUM_RAILS-1:0]              rail_cfg;
  rail_direct_t [ NUM_RAILS-1:0]              rail_direct;
  phase_cfg_t   [NUM_PHASES-1:0]              phase_cfg;
  global_cfg_t                                global_cfg;
  logic         [NUM_PHASES-1:0]              phase_assign;
  logic         [NUM_PHASES-1:0]              phase_rail;
  coef_bank_t   [ NUM_RAILS-1:0][        1:0] coef;
  logic         [ NUM_RAILS-1:0]              commit;
  rail_state_e  [ NUM_RAILS-1:0]              rail_state;
  logic         [ NUM_RAILS-1:0][VCODE_W-1:0] target;
  logic         [ NUM_RAILS-1:0]              slew_done;
  logic         [ NUM_RAILS-1:0]              soft_rising;
  logic         [ NUM_RAILS-1:0]              descending;
  logic         [NUM_PHASES-1:0]              iso_clear;
  logic         [ NUM_RAILS-1:0]              fault_clear;
  logic                                       log_pop;
  logic                                       log_overflow_clear;

  nvr_ctrl #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .i_pstrb             (i_pstrb),
      .i_pprot             (i_pprot),
      .o_pready            (pready),
      .o_pslverr           (pslverr),
      .o_prdata            (prdata),
      .o_irq               (irq),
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
      .i_boundary          (i_boundary),
      .i_period_settled    (i_period_settled),
      .i_vsample_valid     (i_vsample_valid),
      .i_vsample           (i_vsample),
      .i_rail_current_valid(i_rail_current_valid),
      .i_rail_current      (i_rail_current),
      .i_phase_avg_valid   (i_phase_avg_valid),
      .i_phase_avg         (i_phase_avg),
      .i_bank_in_use       (i_bank_in_use),
      .i_swap_done         (i_swap_done),
      .i_overrun_count     (i_overrun_count),
      .i_share_trim        (i_share_trim),
      .i_phase_state       (i_phase_state),
      .i_active_count      (i_active_count),
      .i_assigned_count    (i_assigned_count),
      .i_healthy_count     (i_healthy_count),
      .i_drive_count       (i_drive_count),
      .i_isolated          (i_isolated),
      .i_iso_cause         (i_iso_cause),
      .i_oc_count          (i_oc_count),
      .i_prot_state        (i_prot_state),
      .i_restart           (i_restart),
      .i_last_fault        (i_last_fault),
      .i_retry_count       (i_retry_count),
      .i_window_ov         (i_window_ov),
      .i_window_uv         (i_window_uv),
      .i_rail_fault_event  (i_rail_fault_event),
      .i_iso_event         (i_iso_event),
      .i_log_head          (i_log_head),
      .i_log_empty         (i_log_empty),
      .i_log_count         (i_log_count),
      .i_log_overflow      (i_log_overflow)
  );

  // The solver starts in reset
  logic started_r = 1'b0;
  logic live_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    live_r <= i_rst_n;
  end

  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Values of the previous cycle
  rail_cfg_t active_q;
  rail_cfg_t shadow_q;
  logic      pending_q;

  always_ff @(posedge i_clk) begin
    active_q  <= rail_cfg[0];
    shadow_q  <= dut.g_rail[0].u_rail.shadow_r;
    pending_q <= dut.g_rail[0].u_rail.pending_r;
  end

  // Active copy moves only in the first cycle o_commit is high
  p_commit_atomic :
  assert property (@(posedge i_clk) !live_r || (rail_cfg[0] == active_q) || commit[0]);

  p_period_atomic :
  assert property (@(posedge i_clk)
      !live_r || (rail_cfg[0].period == active_q.period) || commit[0]);

  p_vtarget_atomic :
  assert property (@(posedge i_clk)
      !live_r || (rail_cfg[0].vtarget == active_q.vtarget) || commit[0]);

  p_duty_atomic :
  assert property (@(posedge i_clk) !live_r || commit[0]
      || ((rail_cfg[0].duty_min == active_q.duty_min)
          && (rail_cfg[0].duty_max == active_q.duty_max)));

  p_bank_atomic :
  assert property (@(posedge i_clk)
      !live_r || (rail_cfg[0].bank_select == active_q.bank_select) || commit[0]);

  p_feedforward_atomic :
  assert property (@(posedge i_clk)
      !live_r || (rail_cfg[0].vin_gain == active_q.vin_gain) || commit[0]);

  // Commit copies the whole shadow
  p_commit_copies_shadow :
  assert property (@(posedge i_clk) !live_r || !commit[0] || (rail_cfg[0] == shadow_q));

  // No shadow write is accepted while the commit is pending
  p_shadow_held_while_pending :
  assert property (@(posedge i_clk)
      !live_r || !pending_q || (dut.g_rail[0].u_rail.shadow_r == shadow_q));

  // Slew step against a plain reference of the previous cycle
  localparam int FRAC_W = TARGET_FRAC;

  logic [TARGET_W-1:0] slew;
  logic [TARGET_W-1:0] goal;
  logic [TARGET_W-1:0] rate;
  logic [TARGET_W-1:0] slew_ref_q;
  logic [TARGET_W-1:0] slew_ref;
  logic [TARGET_W-1:0] slew_base;

  // Soft start waits at zero until the compensator takes its first sample, which is loaded
  logic                soft_q = 1'b0;
  logic                wait_q = 1'b0;
  logic                in_soft_start;
  logic                taken;
  logic                wait_ref;

  assign in_soft_start = rail_state[0] == RAIL_SOFT_START;
  assign taken = in_soft_start && i_vsample_valid[0] && (i_prot_state[0] == PROT_NORMAL);
  assign wait_ref = in_soft_start && (!soft_q || wait_q);
  assign slew_base = (wait_ref && taken) ? {i_vsample[0], FRAC_W'(0)} : slew;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      soft_q <= in_soft_start;
      wait_q <= wait_ref && !taken;
    end
  end

  assign slew = dut.g_rail[0].u_rail.slew_r;
  assign goal = {rail_cfg[0].vtarget, FRAC_W'(0)};
  assign rate = TARGET_W'(rail_cfg[0].slew_rate);

  always_comb begin
    if (!dut.g_rail[0].u_rail.running || !dut.g_rail[0].u_rail.running_nxt
        || (wait_ref && !taken)) begin
      slew_ref = '0;
    end else if ((rate == '0) || (slew_base == goal)) begin
      slew_ref = goal;
    end else if (slew_base < goal) begin
      slew_ref = (goal - slew_base <= rate) ? goal : slew_base + rate;
    end else begin
      slew_ref = (slew_base - goal <= rate) ? goal : slew_base - rate;
    end
  end

  always_ff @(posedge i_clk) begin
    slew_ref_q <= slew_ref;
  end

  p_slew_step :
  assert property (@(posedge i_clk) !live_r || (slew == slew_ref_q));

  // The wait of the reference is the wait of the rail, which also closes the induction
  p_wait_matches :
  assert property (@(posedge i_clk) !live_r || (wait_ref == dut.g_rail[0].u_rail.waiting_r));

  // The first sample of a soft start sees the target loaded from itself, so its error is -D
  p_first_sample_target :
  assert property (@(posedge i_clk)
      !live_r || !(wait_ref && taken) || (target[0] == i_vsample[0]));

  // Slew done compares the target of its own cycle, the loaded sample in the hand-over cycle
  p_slew_done_exact :
  assert property (@(posedge i_clk) !live_r || (slew_done[0] == (slew_base == goal)));

  // Descending level from the ports. The first sample of a soft start sets it when it lies above
  // the active VTARGET, a later accepted sample at or below VTARGET clears it, and so does every
  // cycle without accepted samples. The register shows the level of the cycle before, and it is
  // low while the rail is off or in fault.
  logic accepting;
  logic descending_q;
  logic descending_ref;

  assign accepting = ((rail_state[0] == RAIL_SOFT_START) || (rail_state[0] == RAIL_RUN))
      && (i_prot_state[0] == PROT_NORMAL);
  assign descending_ref = descending_q
      && ((rail_state[0] == RAIL_SOFT_START) || (rail_state[0] == RAIL_RUN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !accepting) begin
      descending_q <= 1'b0;
    end else if (wait_ref && taken) begin
      descending_q <= (i_vsample[0] > rail_cfg[0].vtarget);
    end else if (i_vsample_valid[0] && (i_vsample[0] <= rail_cfg[0].vtarget)) begin
      descending_q <= 1'b0;
    end
  end

  p_descending :
  assert property (@(posedge i_clk) !live_r || (descending[0] == descending_ref));

  logic descending_prev;

  always_ff @(posedge i_clk) begin
    descending_prev <= descending[0];
  end

  // Reachability of the cases above
  c_commit_running :
  cover property (@(posedge i_clk)
      live_r && commit[0] && (rail_state[0] == RAIL_RUN) && (rail_cfg[0] != active_q));

  c_commit_period :
  cover property (@(posedge i_clk) live_r && commit[0] && (rail_state[0] != RAIL_OFF)
      && (rail_cfg[0].period != active_q.period));

  c_slew_lands_on_new_goal :
  cover property (@(posedge i_clk) live_r && commit[0] && (rail_cfg[0].slew_rate != '0)
      && slew_done[0] && (slew[FRAC_W-1:0] == '0) && (rail_cfg[0].vtarget != active_q.vtarget)
      && (slew != {active_q.vtarget, FRAC_W'(0)}));

  c_soft_start_load :
  cover property (@(posedge i_clk) live_r && wait_ref && taken && (i_vsample[0] != '0));

  c_handover_done :
  cover property (@(posedge i_clk) live_r && wait_ref && taken && slew_done[0] && (i_vsample[0] != '0));

  c_descending_into_run :
  cover property (@(posedge i_clk) live_r && descending[0] && (rail_state[0] == RAIL_RUN));

  c_descent_ends_by_sample :
  cover property (@(posedge i_clk)
      live_r && descending_prev && !descending[0] && (rail_state[0] == RAIL_RUN));

  c_refused_while_pending :
  cover property (@(posedge i_clk) live_r && pending_q && pready && pslverr);

  // A one-rail build keeps every phase on rail 0
  if (NUM_RAILS == 1) begin : g_one_rail
    p_map_one_rail :
    assert property (@(posedge i_clk) !live_r || (phase_rail == '0));
  end

endmodule
