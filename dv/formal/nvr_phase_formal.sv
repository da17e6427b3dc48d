// Proof harness for nvr_phase, every input free except reset and a fixed phase map
module nvr_phase_formal
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 4
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input rail_cfg_t   [ NUM_RAILS-1:0]                 i_rail_cfg,
    input logic        [NUM_PHASES-1:0]                 i_phase_assign,
    input logic        [NUM_PHASES-1:0]                 i_phase_rail,
    input logic        [ NUM_RAILS-1:0]                 i_commit,
    input logic        [ NUM_RAILS-1:0]                 i_boundary,
    input rail_state_e [ NUM_RAILS-1:0]                 i_rail_state,
    input prot_state_e [ NUM_RAILS-1:0]                 i_prot_state,
    input logic        [ NUM_RAILS-1:0]                 i_rail_current_valid,
    input logic signed [ NUM_RAILS-1:0][RAIL_CUR_W-1:0] i_rail_current,
    input logic        [ NUM_RAILS-1:0]                 i_error_valid,
    input logic signed [ NUM_RAILS-1:0][     ERR_W-1:0] i_error,
    input logic        [NUM_PHASES-1:0]                 i_isolated,
    input logic        [NUM_PHASES-1:0]                 i_phase_running,
    input logic        [NUM_PHASES-1:0]                 i_shed_done
);

  phase_state_e [NUM_PHASES-1:0]               phase_state;
  logic         [NUM_PHASES-1:0][PERIOD_W-1:0] phase_offset;
  logic         [ NUM_RAILS-1:0][ COUNT_W-1:0] active_count;
  logic         [ NUM_RAILS-1:0][ COUNT_W-1:0] assigned_count;
  logic         [ NUM_RAILS-1:0][ COUNT_W-1:0] healthy_count;
  logic         [ NUM_RAILS-1:0][ COUNT_W-1:0] drive_count;
  logic         [ NUM_RAILS-1:0][PERIOD_W-1:0] sample_step;
  logic         [ NUM_RAILS-1:0]               no_phase;

  nvr_phase #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rail_cfg          (i_rail_cfg),
      .i_phase_assign      (i_phase_assign),
      .i_phase_rail        (i_phase_rail),
      .i_commit            (i_commit),
      .i_boundary          (i_boundary),
      .i_rail_state        (i_rail_state),
      .i_prot_state        (i_prot_state),
      .i_rail_current_valid(i_rail_current_valid),
      .i_rail_current      (i_rail_current),
      .i_error_valid       (i_error_valid),
      .i_error             (i_error),
      .i_isolated          (i_isolated),
      .i_phase_running     (i_phase_running),
      .i_shed_done         (i_shed_done),
      .o_phase_state       (phase_state),
      .o_phase_offset      (phase_offset),
      .o_active_count      (active_count),
      .o_assigned_count    (assigned_count),
      .o_healthy_count     (healthy_count),
      .o_drive_count       (drive_count),
      .o_sample_step       (sample_step),
      .o_no_phase          (no_phase)
  );

  function automatic logic [COUNT_W-1:0] count_ones(input logic [NUM_PHASES-1:0] mask);
    count_ones = '0;
    for (int i = 0; i < NUM_PHASES; i++) begin
      count_ones = count_ones + COUNT_W'(mask[i]);
    end
  endfunction

  // Reset first, then a map that holds until the next reset
  logic                  first_r = 1'b1;
  logic                  started_r = 1'b0;
  logic                  reset_done_r;
  logic [NUM_PHASES-1:0] assign_r;
  logic [NUM_PHASES-1:0] rail_r;

  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    started_r    <= started_r || !i_rst_n;
    reset_done_r <= i_rst_n;
    assign_r     <= i_phase_assign;
    rail_r       <= i_phase_rail;
  end

  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  assume property (@(posedge i_clk) first_r || !reset_done_r ||
                   ((i_phase_assign == assign_r) && (i_phase_rail == rail_r)));

  // Inputs of the update cycle
  logic [ NUM_RAILS-1:0]              rail_on_q;
  logic [ NUM_RAILS-1:0]              rail_normal_q;
  logic [ NUM_RAILS-1:0][COUNT_W-1:0] max_count_q;
  logic [ NUM_RAILS-1:0][COUNT_W-1:0] active_count_q;
  logic [NUM_PHASES-1:0]              isolated_q;
  logic                               checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    checking_r <= started_r && i_rst_n;
    isolated_q <= i_isolated;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_on_q[r] <= (i_rail_state[r] == RAIL_SOFT_START) || (i_rail_state[r] == RAIL_RUN);
      rail_normal_q[r] <= i_prot_state[r] == PROT_NORMAL;
      max_count_q[r] <= (i_rail_cfg[r].phase_max == '0) ? COUNT_W'(1) : i_rail_cfg[r].phase_max;
      active_count_q[r] <= active_count[r];
    end
  end

  // Phase groups per rail
  logic [NUM_RAILS-1:0][NUM_PHASES-1:0] member;
  logic [NUM_RAILS-1:0][NUM_PHASES-1:0] present;
  logic [NUM_RAILS-1:0][NUM_PHASES-1:0] usable;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        member[r][p] = i_phase_assign[p] && ((NUM_RAILS == 1) || (i_phase_rail[p] == r[0]));
        present[r][p] = member[r][p] &&
                        ((phase_state[p] == PHASE_WAKE) || (phase_state[p] == PHASE_ACTIVE));
        usable[r][p] = member[r][p] && !isolated_q[p] && (phase_state[p] != PHASE_SHED);
      end
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    // A running rail keeps a phase while any healthy one is not shedding
    rail_keeps_phase :
    assert property (@(posedge i_clk)
      !(checking_r && rail_on_q[r] && rail_normal_q[r] && (usable[r] != '0)) ||
      (active_count[r] != '0));

    // No phase left is raised exactly when a running rail has none
    no_phase_exact :
    assert property (@(posedge i_clk)
      !checking_r || (no_phase[r] == (rail_on_q[r] && (active_count[r] == '0))));

    // The count is the number of waking and active phases
    active_count_matches :
    assert property (@(posedge i_clk) !checking_r || (active_count[r] == count_ones(present[r])));

    // An update never raises the count above the maximum
    rise_within_maximum :
    assert property (@(posedge i_clk)
      !checking_r || (active_count[r] <= active_count_q[r]) || (active_count[r] <= max_count_q[r]));
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    // An isolated phase is held isolated, and only while isolated
    isolated_held :
    assert property (@(posedge i_clk)
      !checking_r || (isolated_q[p] == (phase_state[p] == PHASE_ISOLATED)));
  end

endmodule
