// Power-limit averages, margins and peak ceiling
//
// Once the meter's window results are valid we pick each limit's source, move the two averages,
// take the margins and hand the smaller margin of the enabled limits to the cap. The new values
// wait in staging registers and move to the published copies at the publish edge, and a window
// that ends at a change of WINDOW leaves them all alone. The peak ceiling is set by a current
// sample above its rail's ICC_MAX or by an estimate above PEAK_ENERGY and counts down at window
// ends.
module nvr_dpc_limit
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_RAILS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Active settings
    input logic                                i_enable,
    input logic                                i_pl1_en,
    input logic                                i_pl2_en,
    input logic                                i_pl1_measured,
    input logic                                i_pl2_measured,
    input logic [   ENERGY_W-1:0]              i_pl1,
    input logic [   ENERGY_W-1:0]              i_pl2,
    input logic [      TAU_W-1:0]              i_k1,
    input logic [      TAU_W-1:0]              i_k2,
    input logic                                i_peak_current_en,
    input logic                                i_peak_energy_en,
    input logic [   ENERGY_W-1:0]              i_peak_energy,
    input logic [PEAK_HOLD_W-1:0]              i_peak_hold,
    input logic [  NUM_RAILS-1:0][TELEM_W-1:0] i_icc_max,

    // Window results from the meter
    input logic                i_window_end,
    input logic                i_window_change,
    input logic                i_result_valid,
    input logic [ENERGY_W-1:0] i_estimate,
    input logic [ENERGY_W-1:0] i_measured,
    input logic                i_stale,
    input logic                i_publish,

    // Accepted telemetry sample
    input logic                    i_sample_valid,
    input logic [RAIL_INDEX_W-1:0] i_sample_rail,
    input logic [     TELEM_W-1:0] i_sample_current,

    // Controlling margin to the cap
    output logic                       o_margin_valid,
    output logic signed [MARGIN_W-1:0] o_control_margin,

    // Published results
    output logic        [ENERGY_W-1:0] o_average1,
    output logic        [ENERGY_W-1:0] o_average2,
    output logic signed [MARGIN_W-1:0] o_margin1,
    output logic signed [MARGIN_W-1:0] o_margin2,
    output logic                       o_margin_saturated,

    // Peak ceiling
    output logic o_peak_active,
    output logic o_peak_status
);

  localparam int NUM_LIMITS = 2;
  localparam int DIFF_W = AVG_W + 1;
  localparam int SPREAD_W = MARGIN_W + 1;
  localparam int REMAINDER_W = 1 << TAU_W;
  localparam logic signed [MARGIN_W-1:0] MARGIN_MAX = {1'b0, {(MARGIN_W - 1) {1'b1}}};
  localparam logic signed [MARGIN_W-1:0] MARGIN_MIN = {1'b1, {(MARGIN_W - 1) {1'b0}}};

  // Pipeline stages, each loaded one cycle after the one before
  localparam int STAGE_SOURCE = 0;
  localparam int STAGE_DIFF_LOW = 1;
  localparam int STAGE_DIFF = 2;
  localparam int STAGE_STEP = 3;
  localparam int STAGE_AVERAGE_LOW = 4;
  localparam int STAGE_AVERAGE = 5;
  localparam int STAGE_SPREAD = 6;
  localparam int STAGE_MARGIN = 7;
  localparam int STAGE_CONTROL = 8;
  localparam int STAGES = 9;

  // Halves of the split adds
  localparam int LOW_W = AVG_W / 2;
  localparam int DIFF_HIGH_W = DIFF_W - LOW_W;
  localparam int AVG_HIGH_W = AVG_W - LOW_W;

  // Settings of each limit, index 0 is PL1
  logic [NUM_LIMITS-1:0]               limit_en;
  logic [NUM_LIMITS-1:0]               limit_measured;
  logic [NUM_LIMITS-1:0][ENERGY_W-1:0] limit_energy;
  logic [NUM_LIMITS-1:0][   TAU_W-1:0] limit_shift;

  assign limit_en       = {i_pl2_en, i_pl1_en};
  assign limit_measured = {i_pl2_measured, i_pl1_measured};
  assign limit_energy   = {i_pl2, i_pl1};
  assign limit_shift    = {i_k2, i_k1};

  // Window bookkeeping
  logic pending_r;
  logic skip_r;
  logic restart_r;
  logic restart_next_r;

  // A disabled cycle arms a restart, so the first window after enabling loads the averages.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      pending_r      <= 1'b0;
      skip_r         <= 1'b0;
      restart_r      <= 1'b0;
      restart_next_r <= 1'b1;
    end else if (i_window_end) begin
      pending_r      <= 1'b1;
      skip_r         <= i_window_change;
      restart_r      <= restart_next_r;
      restart_next_r <= i_window_change;
    end else if (i_publish) begin
      pending_r <= 1'b0;
    end
  end

  // Stage valids
  logic              start;
  logic [STAGES-1:0] stage_r;
  logic              ready_r;
  logic              publish_results;

  assign start           = i_result_valid && pending_r && !skip_r;
  assign publish_results = i_publish && i_enable && ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      stage_r <= '0;
      ready_r <= 1'b0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], start};
      if (stage_r[STAGE_MARGIN]) begin
        ready_r <= 1'b1;
      end else if (i_publish) begin
        ready_r <= 1'b0;
      end
    end
  end

  // Averages
  logic        [      AVG_W-1:0] average_r       [NUM_LIMITS];
  logic        [      TAU_W-1:0] average_shift   [NUM_LIMITS];
  logic        [REMAINDER_W-1:0] remainder_mask  [NUM_LIMITS];
  logic        [   ENERGY_W-1:0] source_r        [NUM_LIMITS];
  logic signed [     DIFF_W-1:0] diff_r          [NUM_LIMITS];
  logic        [ NUM_LIMITS-1:0] diff_borrow_r;
  logic signed [     DIFF_W-1:0] step_r          [NUM_LIMITS];
  logic        [ NUM_LIMITS-1:0] round_up_r;
  logic        [      AVG_W-1:0] average_next_r  [NUM_LIMITS];
  logic        [ NUM_LIMITS-1:0] average_carry_r;
  logic                          energy_peak_r;

  // A restart shifts by 0, which adds the whole difference and lands exactly on S << 16.
  always_comb begin
    for (int i = 0; i < NUM_LIMITS; i++) begin
      average_shift[i]  = restart_r ? '0 : limit_shift[i];
      remainder_mask[i] = ~({REMAINDER_W{1'b1}} << average_shift[i]);
    end
  end

  // Operand halves. The source and the published average stay put for the whole computation, so
  // the high half of each add reads them again one cycle after the low half.
  logic [      LOW_W-1:0] source_low    [NUM_LIMITS];
  logic [DIFF_HIGH_W-1:0] source_high   [NUM_LIMITS];
  logic [DIFF_HIGH_W-1:0] average_invert[NUM_LIMITS];

  always_comb begin
    for (int i = 0; i < NUM_LIMITS; i++) begin
      source_low[i]     = {source_r[i][LOW_W-AVG_FRAC-1:0], AVG_FRAC'(0)};
      source_high[i]    = DIFF_HIGH_W'(source_r[i][ENERGY_W-1:LOW_W-AVG_FRAC]);
      average_invert[i] = ~DIFF_HIGH_W'(average_r[i][AVG_W-1:LOW_W]);
    end
  end

  // Margins
  logic signed [  SPREAD_W-1:0] spread_r         [NUM_LIMITS];
  logic        [NUM_LIMITS-1:0] overflow;
  logic signed [  MARGIN_W-1:0] margin_clamped   [NUM_LIMITS];
  logic signed [  MARGIN_W-1:0] margin_next_r    [NUM_LIMITS];
  logic                         saturated_r;
  logic                         use_second;
  logic signed [  MARGIN_W-1:0] control_margin_r;

  always_comb begin
    for (int i = 0; i < NUM_LIMITS; i++) begin
      overflow[i] = spread_r[i][SPREAD_W-1] != spread_r[i][MARGIN_W-1];
      if (overflow[i]) begin
        margin_clamped[i] = spread_r[i][SPREAD_W-1] ? MARGIN_MIN : MARGIN_MAX;
      end else begin
        margin_clamped[i] = spread_r[i][MARGIN_W-1:0];
      end
    end
  end

  assign use_second = limit_en[1] && (!limit_en[0] || (margin_next_r[1] < margin_next_r[0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_LIMITS; i++) begin
        source_r[i]       <= '0;
        diff_r[i]         <= '0;
        step_r[i]         <= '0;
        average_next_r[i] <= '0;
        spread_r[i]       <= '0;
        margin_next_r[i]  <= '0;
      end
      diff_borrow_r    <= '0;
      round_up_r       <= '0;
      average_carry_r  <= '0;
      energy_peak_r    <= 1'b0;
      saturated_r      <= 1'b0;
      control_margin_r <= '0;
    end else begin
      // Source
      if (start) begin
        for (int i = 0; i < NUM_LIMITS; i++) begin
          source_r[i] <= (limit_measured[i] && !i_stale) ? i_measured : i_estimate;
        end
        energy_peak_r <= i_peak_energy_en && (i_estimate > i_peak_energy);
      end

      // Difference to the average, low half with its borrow
      if (stage_r[STAGE_SOURCE]) begin
        for (int i = 0; i < NUM_LIMITS; i++) begin
          {diff_borrow_r[i], diff_r[i][LOW_W-1:0]} <= {1'b0, source_low[i]} -
              {1'b0, average_r[i][LOW_W-1:0]};
        end
      end

      // High half as source + ~average + !borrow. The carry enters below bit 0 of both operands,
      // so it becomes the carry in of one adder instead of a second adder in series.
      if (stage_r[STAGE_DIFF_LOW]) begin
        for (int i = 0; i < NUM_LIMITS; i++) begin
          diff_r[i][DIFF_W-1:LOW_W] <= DIFF_HIGH_W'(({source_high[i], !diff_borrow_r[i]} +
              {average_invert[i], !diff_borrow_r[i]}) >> 1);
        end
      end

      // Floored step and round-up
      if (stage_r[STAGE_DIFF]) begin
        for (int i = 0; i < NUM_LIMITS; i++) begin
          step_r[i] <= diff_r[i] >>> average_shift[i];
          round_up_r[i] <= !diff_r[i][DIFF_W-1] &&
              ((diff_r[i][REMAINDER_W-1:0] & remainder_mask[i]) != '0);
        end
      end

      // New average, low half with the round-up as its carry in
      if (stage_r[STAGE_STEP]) begin
        for (int i = 0; i < NUM_LIMITS; i++) begin
          {average_carry_r[i], average_next_r[i][LOW_W-1:0]} <= (LOW_W + 1)'((
              {1'b0, average_r[i][LOW_W-1:0], round_up_r[i]} +
              {1'b0, step_r[i][LOW_W-1:0], round_up_r[i]}) >> 1);
        end
      end

      // High half
      if (stage_r[STAGE_AVERAGE_LOW]) begin
        for (int i = 0; i < NUM_LIMITS; i++) begin
          average_next_r[i][AVG_W-1:LOW_W] <= AVG_HIGH_W'((
              {average_r[i][AVG_W-1:LOW_W], average_carry_r[i]} +
              {step_r[i][AVG_W-1:LOW_W], average_carry_r[i]}) >> 1);
        end
      end

      // Limit minus the integer part
      if (stage_r[STAGE_AVERAGE]) begin
        for (int i = 0; i < NUM_LIMITS; i++) begin
          spread_r[i] <= SPREAD_W'(limit_energy[i]) -
              SPREAD_W'(average_next_r[i][AVG_W-1:AVG_FRAC]);
        end
      end

      // Saturate
      if (stage_r[STAGE_SPREAD]) begin
        for (int i = 0; i < NUM_LIMITS; i++) begin
          margin_next_r[i] <= margin_clamped[i];
        end
        saturated_r <= |overflow;
      end

      // Controlling margin
      if (stage_r[STAGE_MARGIN]) begin
        control_margin_r <= use_second ? margin_next_r[1] : margin_next_r[0];
      end
    end
  end

  // Published copies
  logic signed [MARGIN_W-1:0] margin_r[NUM_LIMITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_LIMITS; i++) begin
        average_r[i] <= '0;
        margin_r[i]  <= '0;
      end
    end else if (publish_results) begin
      for (int i = 0; i < NUM_LIMITS; i++) begin
        average_r[i] <= average_next_r[i];
        margin_r[i]  <= margin_next_r[i];
      end
    end
  end

  assign o_margin_valid     = stage_r[STAGE_CONTROL];
  assign o_control_margin   = control_margin_r;
  assign o_average1         = average_r[0][AVG_W-1:AVG_FRAC];
  assign o_average2         = average_r[1][AVG_W-1:AVG_FRAC];
  assign o_margin1          = margin_r[0];
  assign o_margin2          = margin_r[1];
  assign o_margin_saturated = publish_results && saturated_r;

  // Peak triggers
  logic [NUM_RAILS-1:0] rail_over;
  logic                 current_trigger;
  logic                 energy_trigger;
  logic                 peak_trigger;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    assign rail_over[r] = (i_sample_rail == RAIL_INDEX_W'(r)) && (i_sample_current > i_icc_max[r]);
  end

  assign current_trigger = i_enable && i_peak_current_en && i_sample_valid && (|rail_over);
  assign energy_trigger  = publish_results && energy_peak_r;
  assign peak_trigger    = current_trigger || energy_trigger;

  // Peak hold, counted in window ends
  logic                   peak_r;
  logic [PEAK_HOLD_W-1:0] peak_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      peak_r       <= 1'b0;
      peak_count_r <= '0;
    end else if (peak_trigger) begin
      peak_r       <= 1'b1;
      peak_count_r <= i_peak_hold;
    end else if (i_window_end && peak_r) begin
      if (peak_count_r == '0) begin
        peak_r <= 1'b0;
      end else begin
        peak_count_r <= peak_count_r - 1'b1;
      end
    end
  end

  assign o_peak_active = peak_r;
  assign o_peak_status = peak_trigger;

`ifndef SYNTHESIS
  localparam int RESULT_BOUND = 64;
  localparam int MARGIN_BOUND = 96;

  // Cycles since the last window end, j in cycle w + j
  int unsigned since_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      since_end <= 0;
    end else if (i_window_end) begin
      since_end <= 1;
    end else if (since_end != 0) begin
      since_end <= since_end + 1;
    end
  end

  // Meter timing
  a_result_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && i_enable |-> pending_r && since_end >= 1 && since_end <= RESULT_BOUND);

  a_publish_at_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_publish |-> i_enable && pending_r && since_end == PUBLISH_DELAY);

  a_window_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_window_end && i_enable |-> !pending_r && !ready_r && stage_r == '0);

  // Window computation bound
  a_margin_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_margin_valid |-> since_end <= MARGIN_BOUND);

  a_ready_at_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_publish |-> (skip_r || ready_r) && stage_r == '0);

  a_skip_no_margin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_margin_valid |-> !skip_r);

  a_one_computation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> stage_r == '0 && !ready_r);

  // The average moves toward the source and never past it
  for (genvar i = 0; i < NUM_LIMITS; i++) begin : g_average_check
    // Split adds against the full width
    a_diff_split :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_r[STAGE_DIFF] |->
        diff_r[i] == DIFF_W'({source_r[i], AVG_FRAC'(0)}) - DIFF_W'(average_r[i]));
    a_average_split :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_r[STAGE_AVERAGE] |->
        average_next_r[i] == AVG_W'(DIFF_W'(average_r[i]) + step_r[i] + DIFF_W'(round_up_r[i])));

    a_average_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable)
        stage_r[STAGE_AVERAGE] |->
        (average_next_r[i] >= average_r[i] && average_next_r[i] <= {source_r[i], AVG_FRAC'(0)}) ||
        (average_next_r[i] <= average_r[i] && average_next_r[i] >= {source_r[i], AVG_FRAC'(0)}));
  end

  // Margin saturation
  a_margin_saturated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[STAGE_MARGIN] && saturated_r |->
      (margin_next_r[0] inside {MARGIN_MIN, MARGIN_MAX}) ||
      (margin_next_r[1] inside {MARGIN_MIN, MARGIN_MAX}));

  // Peak ceiling
  a_peak_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_peak_status |=> o_peak_active);

  a_peak_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> !o_peak_active);

  a_margin_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_margin_valid |=> !o_margin_valid);
`endif

endmodule
