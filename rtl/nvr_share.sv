// Current balance, one proportional-integral trim per phase.
// An unclipped period average of an active phase waits in its own register until the phase's
// slot of the 16-cycle round, so the shared weighting, mean and gain multipliers visit phases on
// a fixed schedule whatever the rails do. The weighted current is stored first and the rail mean
// is read after the adder tree has seen it, so a phase's own current is part of its mean.
module nvr_share
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the sharing fields of the rail and phase settings are used here
    input  rail_cfg_t    [ NUM_RAILS-1:0]              i_rail_cfg,
    input  phase_cfg_t   [NUM_PHASES-1:0]              i_phase_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NUM_PHASES-1:0]              i_phase_rail,
    input  phase_state_e [NUM_PHASES-1:0]              i_phase_state,
    input  logic         [ NUM_RAILS-1:0][COUNT_W-1:0] i_active_count,
    input  logic         [NUM_PHASES-1:0]              i_phase_avg_valid,
    input  logic         [NUM_PHASES-1:0]              i_phase_clipped,
    input  logic signed  [NUM_PHASES-1:0][  CUR_W-1:0] i_phase_avg,
    output logic signed  [NUM_PHASES-1:0][ TRIM_W-1:0] o_share_trim
);

  localparam int ROUND_W = 4;
  localparam int PHASE_W = (NUM_PHASES > 1) ? $clog2(NUM_PHASES) : 1;
  localparam int WEIGHT_HALF_W = WEIGHT_W / 2;
  localparam int WEIGHT_PART_W = CUR_W + WEIGHT_HALF_W + 1;
  localparam int WEIGHTED_W = CUR_W + WEIGHT_W - WEIGHT_FRAC;
  localparam int SUM_W = WEIGHTED_W + PHASE_IDX_W;
  localparam int RECIP_LOW_W = 9;
  localparam int MEAN_PART_W = SUM_W + RECIP_LOW_W + 1;
  localparam int MEAN_PRODUCT_W = SUM_W + RECIP_W + 1;
  localparam int MEAN_W = WEIGHTED_W + 1;
  localparam int ERROR_W = WEIGHTED_W + 2;
  localparam int GAIN_PRODUCT_W = ERROR_W + SHARE_GAIN_W + 1;
  localparam int GAIN_SHIFT = 8;
  localparam int INTEG_W = TRIM_W + GAIN_SHIFT;
  localparam int INTEG_SUM_W = GAIN_PRODUCT_W + 1;
  localparam int PROP_W = GAIN_PRODUCT_W - GAIN_SHIFT;
  localparam int TRIM_SUM_W = PROP_W + 1;
  localparam int SUM_LEVELS = (NUM_PHASES > 1) ? $clog2(NUM_PHASES) : 1;
  localparam int WAIT_STAGES = SUM_LEVELS + 1;
  localparam logic [TRIM_W-1:0] BOUND_MAX = TRIM_W'((1 << (TRIM_W - 1)) - 1);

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

  // Eligible phases and bounds
  logic [NUM_PHASES-1:0]             eligible;
  logic [ NUM_RAILS-1:0][TRIM_W-1:0] bound;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      bound[r] = (i_rail_cfg[r].share_bound > BOUND_MAX) ? BOUND_MAX : i_rail_cfg[r].share_bound;
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      eligible[p] = (i_phase_state[p] == PHASE_ACTIVE) && i_rail_cfg[rail_map[p]].share_enable;
    end
  end

  // Slot round, as a count for the selects and one-hot for the per-phase flags
  localparam int ROUND = 1 << ROUND_W;

  logic [ROUND_W-1:0] round_r;
  logic [  ROUND-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r <= '0;
      slot_r  <= ROUND'(1);
    end else begin
      round_r <= round_r + 1'b1;
      slot_r  <= {slot_r[ROUND-2:0], slot_r[ROUND-1]};
    end
  end

  // Issue from the owning slot
  logic        [NUM_PHASES-1:0]            pending_r;
  logic signed [NUM_PHASES-1:0][CUR_W-1:0] sample_r;
  logic                                    issue;
  logic        [   PHASE_W-1:0]            issue_phase;

  logic                                    round_owned;

  assign round_owned = int'(round_r) < NUM_PHASES;
  assign issue_phase = round_owned ? round_r[PHASE_W-1:0] : '0;
  assign issue = |(pending_r & eligible & slot_r[NUM_PHASES-1:0]);

  // Weighting
  logic                                          weigh_valid_r;
  logic        [                    PHASE_W-1:0] weigh_phase_r;
  logic signed [                      CUR_W-1:0] weigh_sample_r;
  logic        [                   WEIGHT_W-1:0] weigh_factor_r;
  logic                                          weigh_enable_r;
  logic                                          part_valid_r;
  logic        [                    PHASE_W-1:0] part_phase_r;
  logic signed [                      CUR_W-1:0] part_sample_r;
  logic                                          part_enable_r;
  logic signed [              WEIGHT_PART_W-1:0] part_low_r;
  logic signed [              WEIGHT_PART_W-1:0] part_high_r;
  logic signed [WEIGHT_PART_W+WEIGHT_HALF_W-1:0] weighted_full;
  logic signed [                 WEIGHTED_W-1:0] weighted_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weigh_valid_r  <= 1'b0;
      weigh_phase_r  <= '0;
      weigh_sample_r <= '0;
      weigh_factor_r <= '0;
      weigh_enable_r <= 1'b0;
    end else begin
      weigh_valid_r  <= issue;
      weigh_phase_r  <= issue_phase;
      weigh_sample_r <= $signed(sample_r[issue_phase]);
      weigh_factor_r <= i_phase_cfg[issue_phase].weight;
      weigh_enable_r <= i_rail_cfg[rail_map[issue_phase]].weight_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r  <= 1'b0;
      part_phase_r  <= '0;
      part_sample_r <= '0;
      part_enable_r <= 1'b0;
      part_low_r    <= '0;
      part_high_r   <= '0;
    end else begin
      part_valid_r  <= weigh_valid_r && eligible[weigh_phase_r];
      part_phase_r  <= weigh_phase_r;
      part_sample_r <= weigh_sample_r;
      part_enable_r <= weigh_enable_r;
      part_low_r    <= weigh_sample_r * $signed({1'b0, weigh_factor_r[WEIGHT_HALF_W-1:0]});
      part_high_r   <= weigh_sample_r * $signed({1'b0, weigh_factor_r[WEIGHT_W-1:WEIGHT_HALF_W]});
    end
  end

  assign weighted_full = (WEIGHT_PART_W + WEIGHT_HALF_W)'(part_high_r) <<< WEIGHT_HALF_W;

  always_comb begin
    logic signed [WEIGHT_PART_W+WEIGHT_HALF_W-1:0] product;
    product = weighted_full + (WEIGHT_PART_W + WEIGHT_HALF_W)'(part_low_r);
    if (part_enable_r) begin
      weighted_new = WEIGHTED_W'(product >>> WEIGHT_FRAC);
    end else begin
      weighted_new = WEIGHTED_W'(part_sample_r);
    end
  end

  // Latest weighted currents
  logic signed [NUM_PHASES-1:0][WEIGHTED_W-1:0] weighted_r;
  logic        [NUM_PHASES-1:0]                 delivered_r;
  logic                                         store;

  assign store = part_valid_r && eligible[part_phase_r];

  // Rail sums
  logic signed [NUM_RAILS-1:0][  SUM_W-1:0] rail_sum;
  logic        [NUM_RAILS-1:0][RECIP_W-1:0] rail_recip;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    logic [NUM_PHASES-1:0] mask;

    always_comb begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        mask[p] = delivered_r[p] && (i_phase_state[p] == PHASE_ACTIVE) && (rail_map[p] == r[0]);
      end
    end

    nvr_share_sum #(
        .NUM_PHASES(NUM_PHASES),
        .VALUE_W   (WEIGHTED_W),
        .SUM_W     (SUM_W)
    ) u_sum (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_mask (mask),
        .i_value(weighted_r),
        .o_sum  (rail_sum[r]),
        .o_recip(rail_recip[r])
    );
  end

  // Wait for the tree, one stage for the stored value and one per adder level
  logic        [WAIT_STAGES-1:0]                 wait_valid_r;
  logic        [WAIT_STAGES-1:0][   PHASE_W-1:0] wait_phase_r;
  logic signed [WAIT_STAGES-1:0][WEIGHTED_W-1:0] wait_weighted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r    <= '0;
      wait_phase_r    <= '0;
      wait_weighted_r <= '0;
    end else begin
      wait_valid_r[0]    <= store;
      wait_phase_r[0]    <= part_phase_r;
      wait_weighted_r[0] <= weighted_new;
      for (int k = 1; k < WAIT_STAGES; k++) begin
        wait_valid_r[k]    <= wait_valid_r[k-1] && eligible[wait_phase_r[k-1]];
        wait_phase_r[k]    <= wait_phase_r[k-1];
        wait_weighted_r[k] <= wait_weighted_r[k-1];
      end
    end
  end

  // Rail select
  logic                         select_valid_r;
  logic        [   PHASE_W-1:0] select_phase_r;
  logic                         select_rail_r;
  logic signed [WEIGHTED_W-1:0] select_weighted_r;
  logic signed [     SUM_W-1:0] select_sum_r;
  logic        [   RECIP_W-1:0] select_recip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r    <= 1'b0;
      select_phase_r    <= '0;
      select_rail_r     <= 1'b0;
      select_weighted_r <= '0;
      select_sum_r      <= '0;
      select_recip_r    <= '0;
    end else begin
      logic rail;
      rail = rail_map[wait_phase_r[WAIT_STAGES-1]];
      select_valid_r    <= wait_valid_r[WAIT_STAGES-1] && eligible[wait_phase_r[WAIT_STAGES-1]];
      select_phase_r    <= wait_phase_r[WAIT_STAGES-1];
      select_rail_r     <= rail;
      select_weighted_r <= wait_weighted_r[WAIT_STAGES-1];
      select_sum_r      <= rail_sum[rail];
      select_recip_r    <= rail_recip[rail];
    end
  end

  // Mean, sum times recip(count)
  logic                             mean_part_valid_r;
  logic        [       PHASE_W-1:0] mean_part_phase_r;
  logic                             mean_part_rail_r;
  logic signed [    WEIGHTED_W-1:0] mean_part_weighted_r;
  logic signed [   MEAN_PART_W-1:0] mean_low_r;
  logic signed [   MEAN_PART_W-1:0] mean_high_r;
  logic signed [MEAN_PRODUCT_W-1:0] mean_product;
  logic                             err_valid_r;
  logic        [       PHASE_W-1:0] err_phase_r;
  logic                             err_rail_r;
  logic signed [    WEIGHTED_W-1:0] err_weighted_r;
  logic signed [        MEAN_W-1:0] mean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_part_valid_r    <= 1'b0;
      mean_part_phase_r    <= '0;
      mean_part_rail_r     <= 1'b0;
      mean_part_weighted_r <= '0;
      mean_low_r           <= '0;
      mean_high_r          <= '0;
    end else begin
      mean_part_valid_r <= select_valid_r && eligible[select_phase_r];
      mean_part_phase_r <= select_phase_r;
      mean_part_rail_r <= select_rail_r;
      mean_part_weighted_r <= select_weighted_r;
      mean_low_r <= select_sum_r * $signed({1'b0, select_recip_r[RECIP_LOW_W-1:0]});
      mean_high_r <= select_sum_r * $signed({1'b0, select_recip_r[RECIP_W-1:RECIP_LOW_W]});
    end
  end

  assign mean_product = (MEAN_PRODUCT_W'(mean_high_r) <<< RECIP_LOW_W) +
                        MEAN_PRODUCT_W'(mean_low_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r    <= 1'b0;
      err_phase_r    <= '0;
      err_rail_r     <= 1'b0;
      err_weighted_r <= '0;
      mean_r         <= '0;
    end else begin
      err_valid_r    <= mean_part_valid_r && eligible[mean_part_phase_r];
      err_phase_r    <= mean_part_phase_r;
      err_rail_r     <= mean_part_rail_r;
      err_weighted_r <= mean_part_weighted_r;
      mean_r         <= MEAN_W'(mean_product >>> RECIP_FRAC);
    end
  end

  // Error and the gain pair
  logic                             gain_valid_r;
  logic        [       PHASE_W-1:0] gain_phase_r;
  logic                             gain_rail_r;
  logic signed [       ERROR_W-1:0] error_r;
  logic                             product_valid_r;
  logic        [       PHASE_W-1:0] product_phase_r;
  logic signed [GAIN_PRODUCT_W-1:0] prop_product_r;
  logic signed [GAIN_PRODUCT_W-1:0] integ_product_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_valid_r <= 1'b0;
      gain_phase_r <= '0;
      gain_rail_r  <= 1'b0;
      error_r      <= '0;
    end else begin
      gain_valid_r <= err_valid_r && eligible[err_phase_r];
      gain_phase_r <= err_phase_r;
      gain_rail_r  <= err_rail_r;
      error_r      <= ERROR_W'(mean_r) - ERROR_W'(err_weighted_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= 1'b0;
      product_phase_r <= '0;
      prop_product_r  <= '0;
      integ_product_r <= '0;
    end else begin
      product_valid_r <= gain_valid_r && eligible[gain_phase_r];
      product_phase_r <= gain_phase_r;
      prop_product_r  <= error_r * $signed({1'b0, i_rail_cfg[gain_rail_r].share_kp});
      integ_product_r <= error_r * $signed({1'b0, i_rail_cfg[gain_rail_r].share_ki});
    end
  end

  // Integrator and trim. The whole pipeline is at most 15 cycles, shorter than the round, so a
  // phase never has two updates in flight and the integrator read needs no bypass.
  logic signed [ NUM_PHASES-1:0][INTEG_W-1:0] integ_r;
  logic signed [ NUM_PHASES-1:0][ TRIM_W-1:0] trim_r;
  logic                                       sum_valid_r;
  logic        [    PHASE_W-1:0]              sum_phase_r;
  logic signed [INTEG_SUM_W-1:0]              integ_sum_r;
  logic signed [     PROP_W-1:0]              prop_r;
  logic                                       integ_write;
  logic signed [    INTEG_W-1:0]              integ_new;
  logic                                       trim_valid_r;
  logic        [    PHASE_W-1:0]              trim_phase_r;
  logic signed [    INTEG_W-1:0]              trim_integ_r;
  logic signed [     PROP_W-1:0]              trim_prop_r;
  logic                                       trim_write;
  logic signed [     TRIM_W-1:0]              trim_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
      sum_phase_r <= '0;
      integ_sum_r <= '0;
      prop_r      <= '0;
    end else begin
      sum_valid_r <= product_valid_r && eligible[product_phase_r];
      sum_phase_r <= product_phase_r;
      integ_sum_r <= INTEG_SUM_W'($signed(
          integ_r[product_phase_r]
      )) + INTEG_SUM_W'(integ_product_r);
      prop_r <= PROP_W'(prop_product_r >>> GAIN_SHIFT);
    end
  end

  assign integ_write = sum_valid_r && eligible[sum_phase_r];

  always_comb begin
    logic signed [INTEG_SUM_W-1:0] limit;
    limit = INTEG_SUM_W'(bound[rail_map[sum_phase_r]]) <<< GAIN_SHIFT;
    if (integ_sum_r > limit) begin
      integ_new = INTEG_W'(limit);
    end else if (integ_sum_r < -limit) begin
      integ_new = INTEG_W'(-limit);
    end else begin
      integ_new = INTEG_W'(integ_sum_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_valid_r <= 1'b0;
      trim_phase_r <= '0;
      trim_integ_r <= '0;
      trim_prop_r  <= '0;
    end else begin
      trim_valid_r <= integ_write;
      trim_phase_r <= sum_phase_r;
      trim_integ_r <= integ_new;
      trim_prop_r  <= prop_r;
    end
  end

  assign trim_write = trim_valid_r && eligible[trim_phase_r];

  always_comb begin
    logic signed [TRIM_SUM_W-1:0] total;
    logic signed [TRIM_SUM_W-1:0] limit;
    total = TRIM_SUM_W'(trim_prop_r) + TRIM_SUM_W'(trim_integ_r >>> GAIN_SHIFT);
    limit = TRIM_SUM_W'(bound[rail_map[trim_phase_r]]);
    if (total > limit) begin
      trim_new = TRIM_W'(limit);
    end else if (total < -limit) begin
      trim_new = TRIM_W'(-limit);
    end else begin
      trim_new = TRIM_W'(total);
    end
  end

  // Per-phase state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= '0;
      sample_r    <= '0;
      weighted_r  <= '0;
      delivered_r <= '0;
      integ_r     <= '0;
      trim_r      <= '0;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        logic signed [INTEG_W-1:0] integ_limit;
        logic signed [ TRIM_W-1:0] trim_limit;
        trim_limit  = $signed(bound[rail_map[p]]);
        integ_limit = INTEG_W'(trim_limit) <<< GAIN_SHIFT;

        if (!eligible[p]) begin
          pending_r[p]   <= 1'b0;
          delivered_r[p] <= 1'b0;
          integ_r[p]     <= '0;
          trim_r[p]      <= '0;
        end else begin
          // Arrival
          if (i_phase_avg_valid[p] && !i_phase_clipped[p]) begin
            pending_r[p] <= 1'b1;
            sample_r[p]  <= $signed(i_phase_avg[p]);
          end else if (slot_r[p]) begin
            pending_r[p] <= 1'b0;
          end

          // Weighted current
          if (store && (int'(part_phase_r) == p)) begin
            weighted_r[p]  <= weighted_new;
            delivered_r[p] <= 1'b1;
          end

          // Integrator, held inside a bound that may have moved
          if (integ_write && (int'(sum_phase_r) == p)) begin
            integ_r[p] <= integ_new;
          end else if ($signed(integ_r[p]) > integ_limit) begin
            integ_r[p] <= integ_limit;
          end else if ($signed(integ_r[p]) < -integ_limit) begin
            integ_r[p] <= -integ_limit;
          end

          // Trim
          if (trim_write && (int'(trim_phase_r) == p)) begin
            trim_r[p] <= trim_new;
          end else if ($signed(trim_r[p]) > trim_limit) begin
            trim_r[p] <= trim_limit;
          end else if ($signed(trim_r[p]) < -trim_limit) begin
            trim_r[p] <= -trim_limit;
          end
        end
      end
    end
  end

  assign o_share_trim = trim_r;

`ifndef SYNTHESIS
  logic [ NUM_RAILS-1:0][TRIM_W-1:0] bound_q;
  logic [NUM_PHASES-1:0]             eligible_q;
  logic                              started_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_q    <= '0;
      eligible_q <= '0;
      started_q  <= 1'b0;
    end else begin
      bound_q    <= bound;
      eligible_q <= eligible;
      started_q  <= 1'b1;
    end
  end

  // A round visits every phase within 16 cycles, so one update is in flight per phase
  round_covers_phases :
  assert property (@(posedge i_clk) NUM_PHASES <= ROUND);

  // The one-hot slot follows the count
  slot_matches_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r == (ROUND'(1) << round_r));

  // Weighted current and mean fit their registers
  weighted_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (part_valid_r && part_enable_r) |->
      (((weighted_full + (WEIGHT_PART_W + WEIGHT_HALF_W)'(part_low_r)) >>> WEIGHT_FRAC) ==
        (WEIGHT_PART_W + WEIGHT_HALF_W)'(weighted_new)));

  mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mean_part_valid_r |-> ((mean_product >>> RECIP_FRAC) ==
      MEAN_PRODUCT_W'(MEAN_W'(mean_product >>> RECIP_FRAC))));

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase_check
    logic rail;
    assign rail = rail_map[p];

    // Trims stay inside the bound
    trim_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) started_q |-> (($signed(
        {trim_r[p][TRIM_W-1], trim_r[p]}
    ) <= $signed(
        {1'b0, bound_q[rail]}
    )) && ($signed(
        {trim_r[p][TRIM_W-1], trim_r[p]}
    ) >= -$signed(
        {1'b0, bound_q[rail]}
    ))));

    // A phase that is not sharing has a zero trim and integrator
    idle_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (started_q && !eligible_q[p]) |-> ((trim_r[p] == '0) && (integ_r[p] == '0)));

    // Only a sharing phase waits for its slot
    pending_eligible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (started_q && pending_r[p]) |-> eligible_q[p]);
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_check
    // Phases in the mean never outnumber the active count
    mean_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ones(
        g_rail[r].mask
    ) <= i_active_count[r]);
  end
`endif

endmodule
