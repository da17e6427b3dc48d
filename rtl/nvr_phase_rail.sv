// Add, shed and restore decisions of one rail.
// Each cycle we merge isolations, the debounced sized add or shed, a fast add from the error
// strobe and the restore rule into one set of phase moves and the count that results. Every add
// fills the rail up to a goal count (the minimum, the count the load calls for, or the maximum),
// taking unused phases first and then shedding ones, and a shed needs more than the minimum left.
// A fast add drops the boundary decisions in flight and holds off load sheds for a few boundaries.
module nvr_phase_rail
  import nvr_pkg::*;
#(
    parameter int NUM_PHASES = 12
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the phase-management fields of the rail settings are used here
    input  rail_cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rail_state_e                  i_rail_state,
    input  prot_state_e                  i_prot_state,
    input  logic                         i_current_valid,
    input  logic signed [RAIL_CUR_W-1:0] i_current,
    input  logic                         i_error_valid,
    input  logic signed [     ERR_W-1:0] i_error,
    input  logic        [   COUNT_W-1:0] i_active_count,
    input  logic        [NUM_PHASES-1:0] i_member,
    input  logic        [NUM_PHASES-1:0] i_isolated,
    input  logic        [NUM_PHASES-1:0] i_waking,
    input  logic        [NUM_PHASES-1:0] i_active,
    input  logic        [NUM_PHASES-1:0] i_shedding,
    input  logic        [NUM_PHASES-1:0] i_phase_running,
    input  logic        [NUM_PHASES-1:0] i_shed_done,
    output logic        [NUM_PHASES-1:0] o_activate,
    output logic        [NUM_PHASES-1:0] o_wake,
    output logic        [NUM_PHASES-1:0] o_shed,
    output logic                         o_clear,
    output logic        [   COUNT_W-1:0] o_active_count_nxt,
    output logic                         o_no_phase_nxt
);

  localparam int RANK_W = COUNT_W + 1;
  localparam int LIMIT_W = LEVEL_W + COUNT_W;

  localparam int WIDE = 2 * NUM_PHASES;
  localparam int SIZE_STEPS = (NUM_PHASES > 1) ? NUM_PHASES - 1 : 1;
  localparam int LEAVES = 1 << $clog2(WIDE);

  // Balanced adder tree, so a count is a few short adds deep
  function automatic logic [RANK_W-1:0] count_wide(input logic [WIDE-1:0] mask);
    logic [LEAVES-1:0][RANK_W-1:0] node;
    node = '0;
    for (int i = 0; i < WIDE; i++) begin
      node[i] = RANK_W'(mask[i]);
    end
    for (int span = 1; span < LEAVES; span = span * 2) begin
      for (int i = 0; i < LEAVES; i = i + 2 * span) begin
        node[i] = node[i] + node[i+span];
      end
    end
    count_wide = node[0];
  endfunction

  function automatic logic [RANK_W-1:0] count_ones(input logic [NUM_PHASES-1:0] mask);
    count_ones = count_wide(WIDE'(mask));
  endfunction

  function automatic logic [LIMIT_W-1:0] scale_level(input logic [COUNT_W-1:0] count,
                                                     input logic [LEVEL_W-1:0] level);
    scale_level = '0;
    for (int b = 0; b < COUNT_W; b++) begin
      if (count[b]) begin
        scale_level = scale_level + (LIMIT_W'(level) << b);
      end
    end
  endfunction

  // Effective limits
  logic [COUNT_W-1:0] max_count;
  logic [COUNT_W-1:0] min_count;
  logic [DEBOUNCE_W-1:0] debounce_count;

  // A zero maximum or minimum acts as one, so a running rail always asks for a phase
  assign max_count = (i_cfg.phase_max == '0) ? COUNT_W'(1) : i_cfg.phase_max;
  assign min_count = (i_cfg.phase_min == '0) ? COUNT_W'(1) :
                     (i_cfg.phase_min > max_count) ? max_count : i_cfg.phase_min;
  assign debounce_count = (i_cfg.debounce == '0) ? DEBOUNCE_W'(1) : i_cfg.debounce;

  // Rail condition
  rail_state_e seen_state_r;
  logic        rail_on;
  logic        rail_drop;
  logic        entry;
  logic        regulate;
  logic        auto_run;
  logic        run_normal;

  assign rail_on = (i_rail_state == RAIL_SOFT_START) || (i_rail_state == RAIL_RUN);
  assign rail_drop = (i_rail_state == RAIL_OFF) || (i_prot_state == PROT_HICCUP) ||
                     (i_prot_state == PROT_LATCHED);
  assign entry = (i_rail_state == RAIL_SOFT_START) && (seen_state_r != RAIL_SOFT_START) &&
                 !rail_drop;
  assign regulate = rail_on && (i_prot_state == PROT_NORMAL) && !entry;
  assign run_normal = (i_rail_state == RAIL_RUN) && (i_prot_state == PROT_NORMAL);
  assign auto_run = run_normal && i_cfg.auto_phase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_state_r <= RAIL_OFF;
    end else begin
      seen_state_r <= i_rail_state;
    end
  end

  // Fast add request, one cycle after the error strobe
  logic fast_r;
  logic fast_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_r <= 1'b0;
    end else begin
      fast_r <= auto_run && i_error_valid && (i_cfg.fast_level != '0) &&
          (i_error > $signed(ERR_W'(i_cfg.fast_level)));
    end
  end

  assign fast_go = fast_r && auto_run;

  // Current against the levels, latch and then compare. A fast add drops the boundaries that
  // are still in these two stages.
  logic signed [RAIL_CUR_W-1:0]              current_r;
  logic                                      current_valid_r;
  logic        [   LIMIT_W-1:0]              add_limit_r;
  logic        [   LIMIT_W-1:0]              shed_limit_r;
  logic        [SIZE_STEPS-1:0][LIMIT_W-1:0] size_limit_r;
  logic                                      verdict_r;
  logic                                      above_r;
  logic                                      below_r;
  logic        [SIZE_STEPS-1:0]              over_r;
  logic        [   COUNT_W-1:0]              count_less_one;

  assign count_less_one = (i_active_count == '0) ? '0 : i_active_count - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r       <= '0;
      current_valid_r <= 1'b0;
      add_limit_r     <= '0;
      shed_limit_r    <= '0;
      size_limit_r    <= '0;
      verdict_r       <= 1'b0;
      above_r         <= 1'b0;
      below_r         <= 1'b0;
      over_r          <= '0;
    end else begin
      current_r <= i_current;
      current_valid_r <= i_current_valid && !fast_go;
      add_limit_r <= scale_level(i_active_count, i_cfg.add_level);
      shed_limit_r <= scale_level(count_less_one, i_cfg.shed_level);
      for (int n = 0; n < SIZE_STEPS; n++) begin
        size_limit_r[n] <= scale_level(COUNT_W'(n + 1), i_cfg.add_level);
      end
      verdict_r <= current_valid_r && !fast_go;
      above_r   <= $signed({current_r[RAIL_CUR_W-1], current_r}) > $signed({1'b0, add_limit_r});
      below_r   <= $signed({current_r[RAIL_CUR_W-1], current_r}) < $signed({1'b0, shed_limit_r});
      for (int n = 0; n < SIZE_STEPS; n++) begin
        over_r[n] <= $signed({current_r[RAIL_CUR_W-1], current_r}) >
            $signed({1'b0, size_limit_r[n]});
      end
    end
  end

  // Count the load calls for, one more than the multiples of ADD_LEVEL it exceeds. A build with
  // fewer phases needs fewer compares, because the count is capped by the candidates anyway.
  logic [RANK_W-1:0] size_count;
  logic [RANK_W-1:0] size_goal;

  assign size_count = count_ones(NUM_PHASES'(over_r)) + 1'b1;
  assign size_goal  = (size_count < RANK_W'(max_count)) ? size_count : RANK_W'(max_count);

  // Phase groups
  logic [NUM_PHASES-1:0] healthy;
  logic [NUM_PHASES-1:0] keep;
  logic [NUM_PHASES-1:0] unused;
  logic [NUM_PHASES-1:0] reclaim;
  logic [NUM_PHASES-1:0] candidate;
  logic [NUM_PHASES-1:0] shed_candidate;
  logic [NUM_PHASES-1:0] shed_target;
  logic [NUM_PHASES-1:0] healthy_waking;
  logic [NUM_PHASES-1:0] healthy_active;
  logic [    RANK_W-1:0] healthy_count;
  logic [    RANK_W-1:0] keep_count;

  assign healthy = i_member & ~i_isolated;
  assign keep = healthy & (i_waking | i_active);
  assign unused = healthy & ~(i_waking | i_active | i_shedding);
  assign reclaim = healthy & i_shedding;
  assign candidate = unused | reclaim;
  assign healthy_waking = healthy & i_waking;
  assign healthy_active = healthy & i_active;
  assign shed_candidate = (healthy_waking != '0) ? healthy_waking : healthy_active;
  assign healthy_count = count_ones(healthy);
  assign keep_count = count_ones(keep);

  // Highest-indexed waking phase, which has never driven, or else the highest active one
  always_comb begin
    shed_target = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (shed_candidate[p]) begin
        shed_target = '0;
        shed_target[p] = 1'b1;
      end
    end
  end

  // A candidate's fill rank is the count of healthy phases that are present or are candidates
  // ahead of it, compared directly with the goal so that no subtract sits between the isolation
  // and the new state. Unused phases rank ahead of every shedding one, so a shedding phase has
  // every phase but the shedding ones above it ahead. The phases ahead depend on the states
  // alone, so every rank is one count of a masked set.
  logic [NUM_PHASES-1:0][RANK_W-1:0] healthy_rank;
  logic [NUM_PHASES-1:0][RANK_W-1:0] fill_rank;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      logic [NUM_PHASES-1:0] below;
      logic [NUM_PHASES-1:0] ahead;
      below = (NUM_PHASES'(1) << p) - NUM_PHASES'(1);
      if (i_shedding[p]) begin
        ahead = ~i_shedding | below;
      end else begin
        ahead = i_waking | i_active | (~i_shedding & below);
      end
      healthy_rank[p] = count_ones(healthy & below);
      fill_rank[p] = count_ones(healthy & ahead);
    end
  end

  // Debounce
  logic [DEBOUNCE_W-1:0] add_hits_r;
  logic [DEBOUNCE_W-1:0] shed_hits_r;
  logic [DEBOUNCE_W-1:0] add_hits_nxt;
  logic [DEBOUNCE_W-1:0] shed_hits_nxt;
  logic [DEBOUNCE_W-1:0] add_hits_step;
  logic [DEBOUNCE_W-1:0] shed_hits_step;
  logic                  below_only;
  logic                  add_want;
  logic                  shed_want;
  logic                  limit_shed;

  // A current past both levels counts as above, also at the maximum where no add can follow and
  // a shed would only be undone by the sized add at the lower count.
  assign below_only = below_r && !above_r;

  assign add_hits_step = !above_r ? '0 : (&add_hits_r) ? add_hits_r : add_hits_r + 1'b1;
  assign shed_hits_step = !below_only ? '0 : (&shed_hits_r) ? shed_hits_r : shed_hits_r + 1'b1;

  // Shed hold-off, in boundaries still to pass
  logic [FAST_HOLD_W-1:0] holdoff_r;
  logic [FAST_HOLD_W-1:0] holdoff_nxt;
  logic                   holding;

  assign holding = holdoff_r != '0;

  always_comb begin
    holdoff_nxt = holdoff_r;
    if (!auto_run) begin
      holdoff_nxt = '0;
    end else if (fast_go) begin
      holdoff_nxt = (i_cfg.fast_hold == '0) ? FAST_HOLD_W'(1) : i_cfg.fast_hold;
    end else if (verdict_r && holding) begin
      holdoff_nxt = holdoff_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holdoff_r <= '0;
    end else begin
      holdoff_r <= holdoff_nxt;
    end
  end

  // The sized add is not held back at the maximum here, because its goal never exceeds the
  // maximum and an add fills only below its goal. That keeps the present count off the goal.
  assign add_want = auto_run && verdict_r && above_r && (add_hits_step >= debounce_count);
  assign shed_want = auto_run && verdict_r && below_only && (shed_hits_step >= debounce_count) &&
                     (keep_count > RANK_W'(min_count)) && !holding && !fast_go;
  assign limit_shed = run_normal && verdict_r && (keep_count > RANK_W'(max_count));

  // Merge, every add fills up to one goal
  logic [RANK_W-1:0] goal;
  logic              adding;
  logic              filling;
  logic              do_shed;
  logic              moved;

  always_comb begin
    if (fast_go) begin
      goal = RANK_W'(max_count);
    end else if (add_want && (size_goal > RANK_W'(min_count))) begin
      goal = size_goal;
    end else begin
      goal = RANK_W'(min_count);
    end
  end

  // The restore rule needs no count of its own. Without an add the goal is the minimum, so the
  // compares with the goal find a regulating rail short of phases.
  assign adding  = regulate || add_want || fast_go;
  assign filling = adding && (keep_count < goal) && (candidate != '0);
  assign do_shed = regulate && (shed_want || limit_shed) && (shed_target != '0);
  assign moved   = filling || do_shed || fast_go;

  always_comb begin
    add_hits_nxt  = add_hits_r;
    shed_hits_nxt = shed_hits_r;
    if (!auto_run || moved) begin
      add_hits_nxt  = '0;
      shed_hits_nxt = '0;
    end else if (verdict_r) begin
      add_hits_nxt  = add_hits_step;
      shed_hits_nxt = holding ? '0 : shed_hits_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_hits_r  <= '0;
      shed_hits_r <= '0;
    end else begin
      add_hits_r  <= add_hits_nxt;
      shed_hits_r <= shed_hits_nxt;
    end
  end

  // Phase moves
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      logic chosen;
      logic still_running;
      // A rank below the goal puts the present count below it as well
      chosen = adding && candidate[p] && (fill_rank[p] < goal);
      still_running = reclaim[p] && i_phase_running[p] && !i_shed_done[p];
      o_activate[p] = (entry && healthy[p] && (healthy_rank[p] < RANK_W'(max_count))) ||
                      (chosen && still_running);
      o_wake[p] = chosen && !still_running;
      o_shed[p] = do_shed && shed_target[p];
    end
  end

  assign o_clear = rail_drop || entry;

  // Count after the update, an add fills up to its goal or to every healthy phase
  logic [RANK_W-1:0] count_nxt;

  always_comb begin
    if (rail_drop) begin
      count_nxt = '0;
    end else if (entry) begin
      count_nxt = (healthy_count < RANK_W'(max_count)) ? healthy_count : RANK_W'(max_count);
    end else if (filling) begin
      count_nxt = (healthy_count < goal) ? healthy_count : goal;
    end else if (do_shed) begin
      count_nxt = keep_count - 1'b1;
    end else begin
      count_nxt = keep_count;
    end
  end

  assign o_active_count_nxt = COUNT_W'(count_nxt);
  assign o_no_phase_nxt = rail_on && (count_nxt == '0);

`ifndef SYNTHESIS
  logic [RANK_W-1:0] moved_in;
  assign moved_in = count_ones(o_activate | o_wake);

  // Moves are exclusive
  moves_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_activate & o_wake) == '0) && ((o_activate & o_shed) == '0) && ((o_wake & o_shed) == '0));

  // Moves only touch healthy phases of this rail
  moves_on_healthy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_activate | o_wake | o_shed) & ~healthy) == '0);

  // The new count is what the moves make of the present set
  count_follows_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rail_drop && !entry |-> (count_nxt == keep_count + moved_in - RANK_W'(do_shed)));

  // Shed and add never meet
  shed_or_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(do_shed && filling));

  // A shed leaves at least the minimum
  shed_keeps_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    do_shed |-> (keep_count > RANK_W'(min_count)));

  // Adds never pass the maximum
  add_within_maximum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    filling |-> (count_nxt <= RANK_W'(max_count)));

  // A shed never takes the last active phase
  shed_keeps_driver :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_shed & i_active) != '0) |-> (count_ones(
      healthy_active
  ) > RANK_W'(1)));

  // A boundary above the add level neither sheds for load nor counts toward a shed
  above_blocks_shed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (verdict_r && above_r) |-> !shed_want && (shed_hits_nxt == '0));

  // The hold-off blocks load sheds
  holdoff_blocks_shed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (holding || fast_go) |-> !shed_want);

  // A sized add reaches the count the load calls for, or every candidate
  sized_add_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (filling && add_want && !fast_go && (size_goal > RANK_W'(min_count))) |->
      (count_nxt == ((healthy_count < size_goal) ? healthy_count : size_goal)));

  // A fast add fills to the maximum, or takes every candidate
  fast_add_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (filling && fast_go) |->
      (count_nxt == ((healthy_count < RANK_W'(max_count)) ? healthy_count : RANK_W'(max_count))));
`endif

endmodule
