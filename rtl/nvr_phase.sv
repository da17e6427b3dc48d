// Phase management, the single owner of every rail's active set.
// Each rail's decision block merges isolations, sized and fast adds, sheds and the restore rule
// into one update per cycle, and this module applies it to the per-phase states together with
// wake timers, shed completion and isolation. The counts and the no-phase flag are registered
// with the states they describe, and the slot block turns the states into offsets.
module nvr_phase
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  rail_cfg_t    [ NUM_RAILS-1:0]                 i_rail_cfg,
    input  logic         [NUM_PHASES-1:0]                 i_phase_assign,
    input  logic         [NUM_PHASES-1:0]                 i_phase_rail,
    /* verilator lint_off UNUSEDSIGNAL */
    // The step pipelines recompute every cycle and the rail current strobe marks each boundary,
    // so neither the commit nor the boundary strobe is needed here
    input  logic         [ NUM_RAILS-1:0]                 i_commit,
    input  logic         [ NUM_RAILS-1:0]                 i_boundary,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rail_state_e  [ NUM_RAILS-1:0]                 i_rail_state,
    input  prot_state_e  [ NUM_RAILS-1:0]                 i_prot_state,
    input  logic         [ NUM_RAILS-1:0]                 i_rail_current_valid,
    input  logic signed  [ NUM_RAILS-1:0][RAIL_CUR_W-1:0] i_rail_current,
    input  logic         [ NUM_RAILS-1:0]                 i_error_valid,
    input  logic signed  [ NUM_RAILS-1:0][     ERR_W-1:0] i_error,
    input  logic         [NUM_PHASES-1:0]                 i_isolated,
    input  logic         [NUM_PHASES-1:0]                 i_phase_running,
    input  logic         [NUM_PHASES-1:0]                 i_shed_done,
    output phase_state_e [NUM_PHASES-1:0]                 o_phase_state,
    output logic         [NUM_PHASES-1:0][  PERIOD_W-1:0] o_phase_offset,
    output logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] o_active_count,
    output logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] o_assigned_count,
    output logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] o_healthy_count,
    output logic         [ NUM_RAILS-1:0][   COUNT_W-1:0] o_drive_count,
    output logic         [ NUM_RAILS-1:0][  PERIOD_W-1:0] o_sample_step,
    output logic         [ NUM_RAILS-1:0]                 o_no_phase
);

  localparam int WAKE_COUNT_W = WAKE_W + WAKE_UNIT_SHIFT;

  // Balanced adder tree
  function automatic logic [COUNT_W-1:0] count_ones(input logic [NUM_PHASES-1:0] mask);
    logic [(1 << $clog2(NUM_PHASES + 1))-1:0][COUNT_W-1:0] node;
    node = '0;
    for (int i = 0; i < NUM_PHASES; i++) begin
      node[i] = COUNT_W'(mask[i]);
    end
    for (int span = 1; span < $size(node); span = span * 2) begin
      for (int i = 0; i < $size(node); i = i + 2 * span) begin
        node[i] = node[i] + node[i+span];
      end
    end
    count_ones = node[0];
  endfunction

  // Rail of each phase, always rail 0 in a one-rail build
  logic [NUM_PHASES-1:0] rail_map;

  assign rail_map = (NUM_RAILS > 1) ? i_phase_rail : '0;

  // Phase states
  phase_state_e [NUM_PHASES-1:0]                   state_r;
  phase_state_e [NUM_PHASES-1:0]                   state_nxt;
  logic         [NUM_PHASES-1:0][WAKE_COUNT_W-1:0] wake_timer_r;
  logic         [NUM_PHASES-1:0][WAKE_COUNT_W-1:0] wake_timer_nxt;

  logic         [NUM_PHASES-1:0]                   waking;
  logic         [NUM_PHASES-1:0]                   active;
  logic         [NUM_PHASES-1:0]                   shedding;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      waking[p]   = state_r[p] == PHASE_WAKE;
      active[p]   = state_r[p] == PHASE_ACTIVE;
      shedding[p] = state_r[p] == PHASE_SHED;
    end
  end

  // Rail membership
  logic [NUM_RAILS-1:0][NUM_PHASES-1:0] member;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        member[r][p] = i_phase_assign[p] && (rail_map[p] == r[0]);
      end
    end
  end

  // Rail decisions
  logic [NUM_RAILS-1:0][NUM_PHASES-1:0] activate;
  logic [NUM_RAILS-1:0][NUM_PHASES-1:0] wake;
  logic [NUM_RAILS-1:0][NUM_PHASES-1:0] shed;
  logic [NUM_RAILS-1:0]                 clear;
  logic [NUM_RAILS-1:0][   COUNT_W-1:0] active_count_nxt;
  logic [NUM_RAILS-1:0]                 no_phase_nxt;
  logic [NUM_RAILS-1:0][   COUNT_W-1:0] active_count_r;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    nvr_phase_rail #(
        .NUM_PHASES(NUM_PHASES)
    ) u_rail (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (i_rail_cfg[r]),
        .i_rail_state      (i_rail_state[r]),
        .i_prot_state      (i_prot_state[r]),
        .i_current_valid   (i_rail_current_valid[r]),
        .i_current         ($signed(i_rail_current[r])),
        .i_error_valid     (i_error_valid[r]),
        .i_error           ($signed(i_error[r])),
        .i_active_count    (active_count_r[r]),
        .i_member          (member[r]),
        .i_isolated        (i_isolated),
        .i_waking          (waking),
        .i_active          (active),
        .i_shedding        (shedding),
        .i_phase_running   (i_phase_running),
        .i_shed_done       (i_shed_done),
        .o_activate        (activate[r]),
        .o_wake            (wake[r]),
        .o_shed            (shed[r]),
        .o_clear           (clear[r]),
        .o_active_count_nxt(active_count_nxt[r]),
        .o_no_phase_nxt    (no_phase_nxt[r])
    );
  end

  // Next state per phase
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      logic rail;
      rail = rail_map[p];
      state_nxt[p] = state_r[p];

      // A move only ever names a healthy phase of its own rail, so the moves can come ahead of
      // isolation and the map. That keeps the late add decision next to the register.
      if (activate[rail][p]) begin
        state_nxt[p] = PHASE_ACTIVE;
      end else if (wake[rail][p]) begin
        state_nxt[p] = PHASE_WAKE;
      end else if (i_isolated[p]) begin
        state_nxt[p] = PHASE_ISOLATED;
      end else if (!i_phase_assign[p]) begin
        state_nxt[p] = PHASE_OFF;
      end else if (clear[rail]) begin
        state_nxt[p] = PHASE_OFF;
      end else if (shed[rail][p]) begin
        // A waking phase has no period to finish
        state_nxt[p] = waking[p] ? PHASE_OFF : PHASE_SHED;
      end else begin
        case (state_r[p])
          PHASE_WAKE: begin
            if (wake_timer_r[p] == '0) begin
              state_nxt[p] = PHASE_ACTIVE;
            end
          end
          PHASE_SHED: begin
            if (i_shed_done[p]) begin
              state_nxt[p] = PHASE_OFF;
            end
          end
          PHASE_ISOLATED: state_nxt[p] = PHASE_OFF;
          default: ;
        endcase
      end
    end
  end

  // The wake timer is loaded in every cycle a phase is not waking, so it stays off the path of
  // the add decision. A wake time committed in the cycle of the add applies from the next add.
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (state_r[p] != PHASE_WAKE) begin
        wake_timer_nxt[p] = WAKE_COUNT_W'(i_rail_cfg[rail_map[p]].wake_time) << WAKE_UNIT_SHIFT;
      end else if (wake_timer_r[p] != '0) begin
        wake_timer_nxt[p] = wake_timer_r[p] - 1'b1;
      end else begin
        wake_timer_nxt[p] = wake_timer_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= {NUM_PHASES{PHASE_OFF}};
      wake_timer_r <= '0;
    end else begin
      state_r      <= state_nxt;
      wake_timer_r <= wake_timer_nxt;
    end
  end

  // Rail counts
  logic [ NUM_RAILS-1:0][COUNT_W-1:0] assigned_count_r;
  logic [ NUM_RAILS-1:0][COUNT_W-1:0] healthy_count_r;
  logic [ NUM_RAILS-1:0]              no_phase_r;
  logic [ NUM_RAILS-1:0][COUNT_W-1:0] drive_count_r;

  // The driving count is taken from the registered states, so it trails them by one cycle and
  // stays off the path of the update.
  logic [NUM_PHASES-1:0]              driving;

  assign driving = active | shedding;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_count_r      <= '0;
      // Every phase resets assigned to rail 0
      assigned_count_r    <= '0;
      healthy_count_r     <= '0;
      assigned_count_r[0] <= COUNT_W'(NUM_PHASES);
      healthy_count_r[0]  <= COUNT_W'(NUM_PHASES);
      no_phase_r          <= '0;
      drive_count_r       <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        active_count_r[r]   <= active_count_nxt[r];
        assigned_count_r[r] <= count_ones(member[r]);
        healthy_count_r[r]  <= count_ones(member[r] & ~i_isolated);
        no_phase_r[r]       <= no_phase_nxt[r];
        drive_count_r[r]    <= count_ones(member[r] & driving);
      end
    end
  end

  // Offsets and sample steps
  logic [ NUM_RAILS-1:0][PERIOD_W-1:0] period;
  logic [NUM_PHASES-1:0]               present;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      period[r] = i_rail_cfg[r].period;
    end
    present = waking | active;
  end

  nvr_phase_slot #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_slot (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_period        (period),
      .i_active_count  (active_count_r),
      .i_assigned_count(assigned_count_r),
      .i_present       (present),
      .i_phase_rail    (i_phase_rail),
      .o_phase_offset  (o_phase_offset),
      .o_sample_step   (o_sample_step)
  );

  assign o_phase_state = state_r;
  assign o_active_count = active_count_r;
  assign o_assigned_count = assigned_count_r;
  assign o_healthy_count = healthy_count_r;
  assign o_no_phase = no_phase_r;
  assign o_drive_count = drive_count_r;

`ifndef SYNTHESIS
  // Rail view one cycle back, the cycle of the update
  logic [NUM_RAILS-1:0] rail_on_q;
  logic [NUM_RAILS-1:0] rail_normal_q;
  logic [NUM_RAILS-1:0][COUNT_W-1:0] max_count_q;
  logic [NUM_PHASES-1:0] isolated_q;
  logic [NUM_PHASES-1:0] driving_q;
  logic [NUM_RAILS-1:0][NUM_PHASES-1:0] member_q;
  logic [NUM_RAILS-1:0] shed_active_q;
  logic started_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rail_on_q     <= '0;
      rail_normal_q <= '0;
      max_count_q   <= '0;
      isolated_q    <= '0;
      driving_q     <= '0;
      member_q      <= '0;
      shed_active_q <= '0;
      started_q     <= 1'b0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_on_q[r] <= (i_rail_state[r] == RAIL_SOFT_START) || (i_rail_state[r] == RAIL_RUN);
        rail_normal_q[r] <= i_prot_state[r] == PROT_NORMAL;
        max_count_q[r] <= (i_rail_cfg[r].phase_max == '0) ? COUNT_W'(1) : i_rail_cfg[r].phase_max;
      end
      isolated_q <= i_isolated;
      driving_q  <= driving;
      member_q   <= member;
      for (int r = 0; r < NUM_RAILS; r++) begin
        shed_active_q[r] <= (shed[r] & active) != '0;
      end
      started_q <= 1'b1;
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_check
    logic [NUM_PHASES-1:0] present_member;
    logic [NUM_PHASES-1:0] usable_member;
    assign present_member = member[r] & (waking | active);
    assign usable_member  = member[r] & ~(shedding | isolated_q);

    // The count is the number of waking and active phases
    active_count_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_q |-> (active_count_r[r] == count_ones(
        present_member
    )));

    // No phase left is raised exactly when a running rail has none
    no_phase_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_q |-> (no_phase_r[r] == (rail_on_q[r] && (active_count_r[r] == '0))));

    // A running rail keeps a phase while any healthy one is not shedding
    rail_keeps_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (started_q && rail_on_q[r] && rail_normal_q[r] && (usable_member != '0)) |->
        (active_count_r[r] != '0));

    // The driving count is the active and shedding phases of the cycle before
    drive_count_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_q |-> (drive_count_r[r] == count_ones(
        driving_q & member_q[r]
    )));

    // A shed never takes the last driving phase
    shed_leaves_driver :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shed_active_q[r] |-> ((member[r] & active) != '0));

    // An update never raises the count above the maximum
    rise_within_maximum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (started_q && (active_count_r[r] > $past(
        active_count_r[r]
    ))) |-> (active_count_r[r] <= max_count_q[r]));
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase_check
    // An isolated phase is held isolated
    isolated_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_q |-> (isolated_q[p] == (state_r[p] == PHASE_ISOLATED)));

    // Unassigned phases stay off
    unassigned_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_phase_assign[p] |-> ((state_r[p] == PHASE_OFF) || (state_r[p] == PHASE_ISOLATED)));
  end
`endif

endmodule
