// Test-plan cover points, bound into the top-level testbench
module nvr_tb_cover
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input logic i_clk,
    input logic i_rst_n
);

  // Quiet time before an add that only a fast add explains
  localparam int QUIET_BOUNDARY = 12;
  localparam int QUIET_OTHER = 8;
  localparam int HANDOVER_TO_STATE = 3;
  localparam int AGE_W = 8;

  // Observed nets
  rail_state_e  [ NUM_RAILS-1:0] rail_state;
  prot_state_e  [ NUM_RAILS-1:0] prot_state;
  phase_state_e [NUM_PHASES-1:0] phase_state;
  logic         [NUM_PHASES-1:0] phase_rail;
  logic         [NUM_PHASES-1:0] isolated;
  logic         [ NUM_RAILS-1:0] commit;

  assign rail_state = nvr_tb.dut.rail_state;
  assign prot_state = nvr_tb.dut.prot_state;
  assign phase_state = nvr_tb.dut.phase_state;
  assign phase_rail = (NUM_RAILS > 1) ? nvr_tb.dut.phase_rail : '0;
  assign isolated = nvr_tb.dut.isolated;
  assign commit = nvr_tb.dut.commit;

  // Control nets mid_period the per-rail generate blocks
  logic [NUM_RAILS-1:0] pending;
  logic [NUM_RAILS-1:0] refuse_pending;
  logic [NUM_RAILS-1:0] refuse_period;
  logic [NUM_RAILS-1:0] refuse_enable;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_ctrl
    assign pending[r] = nvr_tb.dut.u_ctrl.g_rail[r].u_rail.pending_r;
    assign refuse_pending[r] = nvr_tb.dut.u_ctrl.g_rail[r].u_rail.refuse_pending;
    assign refuse_period[r] = nvr_tb.dut.u_ctrl.g_rail[r].u_rail.refuse_period;
    assign refuse_enable[r] = nvr_tb.dut.u_ctrl.g_rail[r].u_rail.refuse_enable;
  end

  // States of the cycle before
  rail_state_e  [ NUM_RAILS-1:0] rail_state_r;
  prot_state_e  [ NUM_RAILS-1:0] prot_state_r;
  phase_state_e [NUM_PHASES-1:0] phase_state_r;
  logic         [NUM_PHASES-1:0] isolated_r;
  logic                          reset_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rail_state_r  <= {NUM_RAILS{RAIL_OFF}};
      prot_state_r  <= {NUM_RAILS{PROT_NORMAL}};
      phase_state_r <= {NUM_PHASES{PHASE_OFF}};
      isolated_r    <= '0;
      reset_done_r  <= 1'b0;
    end else begin
      rail_state_r  <= rail_state;
      prot_state_r  <= prot_state;
      phase_state_r <= phase_state;
      isolated_r    <= isolated;
      reset_done_r  <= 1'b1;
    end
  end

  // Phase moves of one update, per rail
  logic [NUM_RAILS-1:0] moved_add;
  logic [NUM_RAILS-1:0] moved_shed;
  logic [NUM_RAILS-1:0] moved_isolate;

  always_comb begin
    moved_add = '0;
    moved_shed = '0;
    moved_isolate = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      int   rail;
      logic was_idle;
      rail = int'(phase_rail[p]);
      was_idle = (phase_state_r[p] == PHASE_OFF) || (phase_state_r[p] == PHASE_SHED);
      if (was_idle && ((phase_state[p] == PHASE_WAKE) || (phase_state[p] == PHASE_ACTIVE))) begin
        moved_add[rail] = 1'b1;
      end
      if ((phase_state_r[p] == PHASE_ACTIVE) && (phase_state[p] == PHASE_SHED)) begin
        moved_shed[rail] = 1'b1;
      end
      if ((phase_state_r[p] != PHASE_ISOLATED) && (phase_state[p] == PHASE_ISOLATED)) begin
        moved_isolate[rail] = 1'b1;
      end
    end
  end

  // Fast add. An add in run that no boundary, isolation, commit or state change explains, and
  // whose update came two cycles after a sample hand-over, can only be a fast add.
  logic [NUM_RAILS-1:0][            AGE_W-1:0] since_boundary;
  logic [NUM_RAILS-1:0][            AGE_W-1:0] since_other;
  logic [NUM_RAILS-1:0][HANDOVER_TO_STATE-1:0] handover_r;
  logic [NUM_RAILS-1:0]                        fast_add;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_boundary <= '0;
      since_other <= '0;
      handover_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        logic other;
        other = commit[r] || (isolated != isolated_r) || (rail_state[r] != rail_state_r[r]) ||
                (prot_state[r] != prot_state_r[r]);
        if (nvr_tb.dut.rail_current_valid[r]) begin
          since_boundary[r] <= '0;
        end else if (since_boundary[r] != '1) begin
          since_boundary[r] <= since_boundary[r] + 1'b1;
        end
        if (other) begin
          since_other[r] <= '0;
        end else if (since_other[r] != '1) begin
          since_other[r] <= since_other[r] + 1'b1;
        end
        handover_r[r] <= {handover_r[r][HANDOVER_TO_STATE-2:0], nvr_tb.dut.vsample_valid[r]};
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      fast_add[r] = moved_add[r] && handover_r[r][HANDOVER_TO_STATE-1] &&
                    (rail_state[r] == RAIL_RUN) && (since_boundary[r] > AGE_W'(QUIET_BOUNDARY)) &&
                    (since_other[r] > AGE_W'(QUIET_OTHER));
    end
  end

  // Period change while a phase of the rail is mid_period its period
  logic [NUM_RAILS-1:0][PERIOD_W-1:0] period_r;
  logic [NUM_RAILS-1:0]               period_change_mid;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      period_r[r] <= nvr_tb.dut.rail_cfg[r].period;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      logic mid_period;
      mid_period = 1'b0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        if ((int'(phase_rail[p]) == r) && nvr_tb.dut.phase_running[p] &&
            !nvr_tb.dut.phase_start[p]) begin
          mid_period = 1'b1;
        end
      end
      period_change_mid[r] = reset_done_r && mid_period && (rail_state[r] == RAIL_RUN) &&
                             (nvr_tb.dut.rail_cfg[r].period != period_r[r]);
    end
  end

  // Bank swap. SWAP_DONE still low three cycles after the active bank changed means an update of
  // the old bank was in flight when the pending commit moved.
  localparam int SWAP_LATE = 3;

  logic [NUM_RAILS-1:0]            bank_r;
  logic [NUM_RAILS-1:0][AGE_W-1:0] since_swap;
  logic [NUM_RAILS-1:0]            swap_done_r;
  logic [NUM_RAILS-1:0]            pending_r;
  logic [NUM_RAILS-1:0]            swap_moves_busy;
  logic [NUM_RAILS-1:0]            commit_during_swap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= '0;
      since_swap <= '1;
      swap_done_r <= '1;
      pending_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        bank_r[r] <= nvr_tb.dut.rail_cfg[r].bank_select;
        if (nvr_tb.dut.rail_cfg[r].bank_select != bank_r[r]) begin
          since_swap[r] <= '0;
        end else if (since_swap[r] != '1) begin
          since_swap[r] <= since_swap[r] + 1'b1;
        end
      end
      swap_done_r <= nvr_tb.dut.u_ctrl.swap_done;
      pending_r   <= pending;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      swap_moves_busy[r] = (since_swap[r] == AGE_W'(SWAP_LATE)) && !nvr_tb.dut.u_ctrl.swap_done[r];
      commit_during_swap[r] = pending[r] && !pending_r[r] && !swap_done_r[r];
    end
  end

  // Overrun counts
  logic [NUM_RAILS-1:0][OVERRUN_W-1:0] overrun_r;
  logic [NUM_RAILS-1:0]                overrun;

  always_ff @(posedge i_clk) begin
    overrun_r <= nvr_tb.dut.overrun_count;
  end

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      overrun[r] = reset_done_r && (nvr_tb.dut.overrun_count[r] != '0) &&
                   (nvr_tb.dut.overrun_count[r] != overrun_r[r]);
    end
  end

  // Pulse skipping in run, by mode
  logic skip_diode;
  logic skip_sink;

  always_comb begin
    skip_diode = 1'b0;
    skip_sink  = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (nvr_tb.dut.phase_skipped[p] && (rail_state[phase_rail[p]] == RAIL_RUN)) begin
        if (nvr_tb.dut.rail_cfg[phase_rail[p]].diode_emulation) begin
          skip_diode = 1'b1;
        end else begin
          skip_sink = 1'b1;
        end
      end
    end
  end

  // Fault log pushes
  logic                  log_push;
  logic [LOG_CODE_W-1:0] log_code;

  assign log_push = nvr_tb.dut.u_prot.log_push;
  assign log_code = nvr_tb.dut.u_prot.log_push_record[LOG_CODE_LSB+:LOG_CODE_W];

  // Voltage ADC timeout while the crowbar holds the rail
  logic [NUM_RAILS-1:0] vadc_timeout_crowbar;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      vadc_timeout_crowbar[r] = nvr_tb.dut.vadc_timeout[r] && (prot_state[r] == PROT_CROWBAR);
    end
  end

  // Dither step of phase 0 at its period start
  logic [DITHER_W-1:0] dither_index;
  logic                dither_add;
  logic                dither_fraction;
  logic                dither_start;

  assign dither_index = nvr_tb.dut.u_dpwm.g_phase[0].u_phase.index_sel;
  assign dither_add = nvr_tb.dut.u_dpwm.g_phase[0].u_phase.dither_add;
  assign dither_fraction = nvr_tb.dut.u_dpwm.g_phase[0].u_phase.ontime_r[DITHER_W-1:0] != '0;
  assign dither_start = nvr_tb.dut.phase_start[0] && (rail_state[phase_rail[0]] == RAIL_RUN);

  // Refusals, by the cause seen in the first access cycle
  logic apb_first;
  logic apb_refused;
  logic cause_unmapped;
  logic cause_read_only;
  logic cause_pending;
  logic cause_period;
  logic cause_enable;
  logic cause_coef_active;
  logic cause_coef_in_use;
  logic cause_coef_swap;
  logic cause_map;

  assign apb_first = nvr_tb.dut.u_ctrl.u_apb.first;
  assign apb_refused = nvr_tb.pready && nvr_tb.pslverr;
  assign cause_unmapped = apb_first && !nvr_tb.dut.u_ctrl.u_apb.mapped;
  assign cause_read_only = apb_first && nvr_tb.pwrite && nvr_tb.dut.u_ctrl.u_apb.mapped &&
                           nvr_tb.dut.u_ctrl.u_apb.read_only;
  assign cause_map = nvr_tb.dut.u_ctrl.u_global.o_refuse;

  always_comb begin
    cause_pending = 1'b0;
    cause_period = 1'b0;
    cause_enable = 1'b0;
    cause_coef_active = 1'b0;
    cause_coef_in_use = 1'b0;
    cause_coef_swap = 1'b0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      logic check_rail;
      logic check_coef;
      logic bank;
      check_rail = nvr_tb.dut.u_ctrl.check_rail[r];
      check_coef = nvr_tb.dut.u_ctrl.check_coef[r];
      bank = nvr_tb.paddr[6];
      cause_pending |= check_rail && refuse_pending[r];
      cause_period |= check_rail && refuse_period[r];
      cause_enable |= check_rail && refuse_enable[r];
      cause_coef_active |= check_coef && (bank == nvr_tb.dut.rail_cfg[r].bank_select);
      cause_coef_in_use |= check_coef && nvr_tb.dut.bank_in_use[r][bank];
      cause_coef_swap |= check_coef &&
          (nvr_tb.dut.u_ctrl.swap_pending[r] || !nvr_tb.dut.u_ctrl.swap_done[r]);
    end
  end

  // State entries of one rail
  `define NVR_COVER_RAIL(R) \
  c_rail``R``_enter_off : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      rail_state[R] == RAIL_OFF && rail_state_r[R] != RAIL_OFF); \
  c_rail``R``_enter_soft_start : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      rail_state[R] == RAIL_SOFT_START && rail_state_r[R] != RAIL_SOFT_START); \
  c_rail``R``_enter_run : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      rail_state[R] == RAIL_RUN && rail_state_r[R] != RAIL_RUN); \
  c_rail``R``_enter_fault : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      rail_state[R] == RAIL_FAULT && rail_state_r[R] != RAIL_FAULT); \
  c_rail``R``_enter_normal : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      prot_state[R] == PROT_NORMAL && prot_state_r[R] != PROT_NORMAL); \
  c_rail``R``_enter_crowbar : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      prot_state[R] == PROT_CROWBAR && prot_state_r[R] != PROT_CROWBAR); \
  c_rail``R``_enter_hiccup : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      prot_state[R] == PROT_HICCUP && prot_state_r[R] != PROT_HICCUP); \
  c_rail``R``_enter_latched : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      prot_state[R] == PROT_LATCHED && prot_state_r[R] != PROT_LATCHED);

  // Dither step at a period start, with a fraction to spread
  `define NVR_COVER_DITHER(K) \
  c_dither_step_``K : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      dither_start && dither_fraction && dither_index == DITHER_W'(K));

  // Refusal of a completed transfer
  `define NVR_COVER_REFUSAL(NAME) \
  c_refuse_``NAME : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      cause_``NAME ##1 apb_refused);

  `NVR_COVER_RAIL(0)
  if (NUM_RAILS > 1) begin : g_second_rail
    `NVR_COVER_RAIL(1)

    c_both_rails_fault :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        nvr_tb.dut.rail_fault_event[0] && nvr_tb.dut.rail_fault_event[1]);
  end

  // Phase updates, on either rail
  c_add :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |moved_add);
  c_shed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |moved_shed);
  c_isolate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |moved_isolate);
  c_fast_add :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |fast_add);
  c_add_and_isolate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(moved_add & moved_isolate));
  c_shed_and_isolate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(moved_shed & moved_isolate));

  // Commits, banks and periods
  c_swap_old_bank_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |swap_moves_busy);
  c_commit_during_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |commit_during_swap);
  c_period_change_mid_period :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |period_change_mid);
  c_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |overrun);
  c_vadc_timeout_in_crowbar :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |vadc_timeout_crowbar);

  // Fault sources logged
  c_log_stage :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_push && log_code == FAULT_STAGE);
  c_log_dead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_push && log_code == FAULT_DEAD);
  c_log_iadc_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      log_push && log_code == FAULT_IADC_TIMEOUT);
  c_log_ov :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_push && log_code == FAULT_OV);
  c_log_uv :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_push && log_code == FAULT_UV);
  c_log_vadc_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      log_push && log_code == FAULT_VADC_TIMEOUT);
  c_log_no_phase :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_push && log_code == FAULT_NO_PHASE);
  c_log_retry_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      log_push && log_code == FAULT_RETRY_LIMIT);

  // Pulse skipping
  c_skip_diode_emulation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) skip_diode);
  c_skip_low_side :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) skip_sink);

  // Dither
  `NVR_COVER_DITHER(0)
  `NVR_COVER_DITHER(1)
  `NVR_COVER_DITHER(2)
  `NVR_COVER_DITHER(3)
  `NVR_COVER_DITHER(4)
  `NVR_COVER_DITHER(5)
  `NVR_COVER_DITHER(6)
  `NVR_COVER_DITHER(7)
  `NVR_COVER_DITHER(8)
  `NVR_COVER_DITHER(9)
  `NVR_COVER_DITHER(10)
  `NVR_COVER_DITHER(11)
  `NVR_COVER_DITHER(12)
  `NVR_COVER_DITHER(13)
  `NVR_COVER_DITHER(14)
  `NVR_COVER_DITHER(15)
  c_dither_extended :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dither_start && dither_add);
  c_dither_plain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      dither_start && dither_fraction && !dither_add);

  // Refused accesses
  `NVR_COVER_REFUSAL(unmapped)
  `NVR_COVER_REFUSAL(read_only)
  `NVR_COVER_REFUSAL(pending)
  `NVR_COVER_REFUSAL(period)
  `NVR_COVER_REFUSAL(enable)
  `NVR_COVER_REFUSAL(coef_active)
  `NVR_COVER_REFUSAL(coef_in_use)
  `NVR_COVER_REFUSAL(coef_swap)
  `NVR_COVER_REFUSAL(map)

  `undef NVR_COVER_RAIL
  `undef NVR_COVER_DITHER
  `undef NVR_COVER_REFUSAL

endmodule

bind nvr_tb nvr_tb_cover #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_cover (
    .i_clk  (clk),
    .i_rst_n(rst_n)
);
