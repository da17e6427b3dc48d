// Neckar-VR current sense: per-phase captures, shared trim multiplier and rail sums
//
// Each phase's captures end a period by leaving valley plus peak, less twice the zero offset, in
// its own request slot. One trim multiplier serves all phases on a fixed 16-cycle round, phase p
// owning round cycle p whether or not it has a request, so no phase or rail ever waits for
// another. The result is written back as the phase's latest average three cycles after its slot,
// and each rail sums the averages of its active and shedding phases at its own boundary. Each
// average carries a valley flag, set when its period pulsed and the valley current stayed above
// zero by a quarter of the ripple, and the rail sum is marked when every summed phase has the flag.
// For the dead-phase rule every active phase also keeps which side of a clip its latest period was
// on, and each strobe is marked lone when it clips while all active peers of its rail read the
// other side.
module nvr_sense_current
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and state
    input logic         [    NUM_PHASES-1:0][ ICODE_W-1:0] i_zero,
    input logic         [    NUM_PHASES-1:0][ IGAIN_W-1:0] i_gain,
    input logic         [    IADC_LAT_W-1:0]               i_latency,
    input logic         [IADC_TIMEOUT_W-1:0]               i_timeout,
    input logic         [     NUM_RAILS-1:0][PERIOD_W-1:0] i_period,
    input logic                                            i_dead_on,
    input logic         [    NUM_PHASES-1:0]               i_phase_rail,
    input phase_state_e [    NUM_PHASES-1:0]               i_phase_state,
    input logic         [     NUM_RAILS-1:0]               i_boundary,

    // Modulator events
    input logic [NUM_PHASES-1:0] i_phase_start,
    input logic [NUM_PHASES-1:0] i_phase_skipped,
    input logic [NUM_PHASES-1:0] i_phase_rise,
    input logic [NUM_PHASES-1:0] i_phase_fall,

    // Current ADCs
    input logic [NUM_PHASES-1:0]              i_iadc_valid,
    input logic [NUM_PHASES-1:0][ICODE_W-1:0] i_iadc_data,

    // Period averages and captures
    output logic        [NUM_PHASES-1:0]               o_phase_avg_valid,
    output logic        [NUM_PHASES-1:0]               o_phase_clipped,
    output logic signed [NUM_PHASES-1:0][   CUR_W-1:0] o_phase_avg,
    output logic        [NUM_PHASES-1:0]               o_capture_valid,
    output logic        [NUM_PHASES-1:0][ ICODE_W-1:0] o_capture_valley,
    output logic        [NUM_PHASES-1:0][ ICODE_W-1:0] o_capture_peak,
    output logic        [NUM_PHASES-1:0][TIMING_W-1:0] o_capture_width,
    output logic        [NUM_PHASES-1:0]               o_iadc_timeout,
    output logic        [NUM_PHASES-1:0]               o_lone_dead,

    // Rail current
    output logic        [NUM_RAILS-1:0]                 o_rail_current_valid,
    output logic signed [NUM_RAILS-1:0][RAIL_CUR_W-1:0] o_rail_current,
    output logic        [NUM_RAILS-1:0]                 o_rail_valley
);

  localparam int ROUND_LEN = 1 << PHASE_IDX_W;
  localparam int DIFF_W = ICODE_W + 2;
  localparam int MARGIN_W = ICODE_W + 3;
  localparam int GAIN_HALF_W = IGAIN_W / 2;
  localparam int PART_W = DIFF_W + GAIN_HALF_W + 1;
  localparam int PROD_W = DIFF_W + IGAIN_W + 1;
  // Valley plus peak is twice the average, hence one more shift than the gain fraction
  localparam int AVG_SHIFT = IGAIN_FRAC + 1;
  localparam logic signed [PART_W-1:0] ROUND_HALF = PART_W'(1) <<< (AVG_SHIFT - 1);
  localparam logic [ICODE_W-1:0] CODE_MAX = ICODE_W'(ICODE_MAX);
  // A period average counts for the dead-phase rule from the 21st cycle after its period ended,
  // one cycle after the latest write-back of the shared multiplier.
  localparam int LAG_W = 5;
  localparam logic [LAG_W-1:0] LAG_CYCLES = LAG_W'(19);

  // Captures
  logic        [ NUM_PHASES-1:0]              capture_clipped;
  logic        [ NUM_PHASES-1:0]              capture_valley_high;
  logic        [ NUM_PHASES-1:0]              driven;
  logic        [ NUM_PHASES-1:0]              driven_r;

  // Sides of the latest period and lone clipped samples
  logic        [ NUM_PHASES-1:0]              active;
  logic        [ NUM_PHASES-1:0][  LAG_W-1:0] lag_r;
  logic        [ NUM_PHASES-1:0]              settled;
  logic        [ NUM_PHASES-1:0]              unclipped;
  logic        [ NUM_PHASES-1:0]              unclipped_r;
  logic        [ NUM_PHASES-1:0]              positive_r;
  logic        [ NUM_PHASES-1:0]              lone_low;
  logic        [ NUM_PHASES-1:0]              lone_high;

  // Request slots
  logic        [ NUM_PHASES-1:0]              request_r;
  logic        [ NUM_PHASES-1:0][ DIFF_W-1:0] request_diff_r;
  logic        [ NUM_PHASES-1:0]              request_clipped_r;
  logic        [ NUM_PHASES-1:0]              request_valley_r;
  logic        [ NUM_PHASES-1:0][IGAIN_W-1:0] request_gain_r;
  logic        [ NUM_PHASES-1:0]              issue;

  // Round view of the slots, idle round cycles read zero
  logic        [  ROUND_LEN-1:0]              slot_request;
  logic        [  ROUND_LEN-1:0][ DIFF_W-1:0] slot_diff;
  logic        [  ROUND_LEN-1:0]              slot_clipped;
  logic        [  ROUND_LEN-1:0]              slot_valley;
  logic        [  ROUND_LEN-1:0][IGAIN_W-1:0] slot_gain;
  logic        [PHASE_IDX_W-1:0]              round_r;

  // Trim multiplier
  logic                                       operand_valid_r;
  logic        [PHASE_IDX_W-1:0]              operand_phase_r;
  logic                                       operand_clipped_r;
  logic                                       operand_valley_r;
  logic signed [     DIFF_W-1:0]              operand_diff_r;
  logic        [    IGAIN_W-1:0]              operand_gain_r;
  logic                                       part_valid_r;
  logic        [PHASE_IDX_W-1:0]              part_phase_r;
  logic                                       part_clipped_r;
  logic                                       part_valley_r;
  logic signed [     PART_W-1:0]              part_low_r;
  logic signed [     PART_W-1:0]              part_high_r;
  logic signed [     PART_W-1:0]              part_low_nxt;
  logic signed [     PART_W-1:0]              part_high_nxt;
  logic signed [     PROD_W-1:0]              product;
  logic        [      CUR_W-1:0]              average;

  // Averages
  logic        [ NUM_PHASES-1:0]              writeback;
  logic        [ NUM_PHASES-1:0]              avg_valid_r;
  logic        [ NUM_PHASES-1:0]              avg_clipped_r;
  logic        [ NUM_PHASES-1:0][  CUR_W-1:0] avg_r;
  logic        [ NUM_PHASES-1:0]              valley_flag_r;

  // Per-phase captures
  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_capture
    logic [NUM_PHASES-1:0] peers;
    logic [  PERIOD_W-1:0] period;

    // Active peers on the same rail
    for (genvar peer = 0; peer < NUM_PHASES; peer++) begin : g_peer
      if (peer == phase) begin : g_self
        assign peers[peer] = 1'b0;
      end else begin : g_other
        assign peers[peer] = active[peer] &&
            ((NUM_RAILS == 1) || (i_phase_rail[peer] == i_phase_rail[phase]));
      end
    end

    assign period = (NUM_RAILS == 1) ? i_period[0] : i_period[i_phase_rail[phase]];
    assign active[phase] = (i_phase_state[phase] == PHASE_ACTIVE);
    assign lone_low[phase] = active[phase] && (i_iadc_data[phase] == '0) && (peers != '0) &&
        ((peers & ~(unclipped & positive_r)) == '0);
    assign lone_high[phase] = active[phase] && (i_iadc_data[phase] == CODE_MAX) &&
        (peers != '0) && ((peers & ~unclipped) == '0);

    nvr_sense_capture u_capture (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_latency        (i_latency),
        .i_timeout        (i_timeout),
        .i_period         (period),
        .i_dead_on        (i_dead_on),
        .i_phase_state    (i_phase_state[phase]),
        .i_phase_start    (i_phase_start[phase]),
        .i_phase_skipped  (i_phase_skipped[phase]),
        .i_phase_rise     (i_phase_rise[phase]),
        .i_phase_fall     (i_phase_fall[phase]),
        .i_iadc_valid     (i_iadc_valid[phase]),
        .i_iadc_data      (i_iadc_data[phase]),
        .i_lone_low       (lone_low[phase]),
        .i_lone_high      (lone_high[phase]),
        .o_capture_valid  (o_capture_valid[phase]),
        .o_capture_valley (o_capture_valley[phase]),
        .o_capture_peak   (o_capture_peak[phase]),
        .o_capture_width  (o_capture_width[phase]),
        .o_capture_clipped(capture_clipped[phase]),
        .o_lone_dead      (o_lone_dead[phase]),
        .o_iadc_timeout   (o_iadc_timeout[phase])
    );

    // A skipped period reports a zero width. With 4 (valley - ZERO) > peak - valley written as
    // 5 valley > 4 ZERO + peak, both sides stay unsigned.
    assign capture_valley_high[phase] = (o_capture_width[phase] != '0) &&
        ((MARGIN_W'({o_capture_valley[phase], 2'b00}) + MARGIN_W'(o_capture_valley[phase])) >
         (MARGIN_W'({i_zero[phase], 2'b00}) + MARGIN_W'(o_capture_peak[phase])));

    assign driven[phase] = (i_phase_state[phase] == PHASE_WAKE) ||
        (i_phase_state[phase] == PHASE_ACTIVE) || (i_phase_state[phase] == PHASE_SHED);
    assign issue[phase] = (round_r == PHASE_IDX_W'(phase));
    assign writeback[phase] = part_valid_r && (part_phase_r == PHASE_IDX_W'(phase));
  end

  // Request slots, trim settings taken as the period ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r         <= '0;
      request_diff_r    <= '0;
      request_clipped_r <= '0;
      request_valley_r  <= '0;
      request_gain_r    <= '0;
    end else begin
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        if (o_capture_valid[phase]) begin
          request_r[phase] <= 1'b1;
          request_diff_r[phase] <= DIFF_W'(o_capture_valley[phase]) +
              DIFF_W'(o_capture_peak[phase]) - {1'b0, i_zero[phase], 1'b0};
          request_clipped_r[phase] <= capture_clipped[phase];
          request_valley_r[phase] <= capture_valley_high[phase];
          request_gain_r[phase] <= i_gain[phase];
        end else if (issue[phase]) begin
          request_r[phase] <= 1'b0;
        end
      end
    end
  end

  for (genvar slot = 0; slot < ROUND_LEN; slot++) begin : g_slot
    if (slot < NUM_PHASES) begin : g_owned
      assign slot_request[slot] = request_r[slot];
      assign slot_diff[slot]    = request_diff_r[slot];
      assign slot_clipped[slot] = request_clipped_r[slot];
      assign slot_valley[slot]  = request_valley_r[slot];
      assign slot_gain[slot]    = request_gain_r[slot];
    end else begin : g_idle
      assign slot_request[slot] = 1'b0;
      assign slot_diff[slot]    = '0;
      assign slot_clipped[slot] = 1'b0;
      assign slot_valley[slot]  = 1'b0;
      assign slot_gain[slot]    = '0;
    end
  end

  // Gain partial products, then sum and round
  assign part_low_nxt = PART_W'(operand_diff_r) * $signed(
      {1'b0, operand_gain_r[GAIN_HALF_W-1:0]}
  ) + ROUND_HALF;
  assign part_high_nxt = PART_W'(operand_diff_r) * $signed(
      {1'b0, operand_gain_r[IGAIN_W-1:GAIN_HALF_W]}
  );
  assign product = (PROD_W'(part_high_r) <<< GAIN_HALF_W) + PROD_W'(part_low_r);

  // No saturation needed, the widest result is 2046 * 65535 / 8192
  assign average = CUR_W'(product >>> AVG_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r           <= '0;
      operand_valid_r   <= 1'b0;
      operand_phase_r   <= '0;
      operand_clipped_r <= 1'b0;
      operand_valley_r  <= 1'b0;
      operand_diff_r    <= '0;
      operand_gain_r    <= '0;
      part_valid_r      <= 1'b0;
      part_phase_r      <= '0;
      part_clipped_r    <= 1'b0;
      part_valley_r     <= 1'b0;
      part_low_r        <= '0;
      part_high_r       <= '0;
    end else begin
      round_r           <= round_r + PHASE_IDX_W'(1);
      operand_valid_r   <= slot_request[round_r];
      operand_phase_r   <= round_r;
      operand_clipped_r <= slot_clipped[round_r];
      operand_valley_r  <= slot_valley[round_r];
      operand_diff_r    <= $signed(slot_diff[round_r]);
      operand_gain_r    <= slot_gain[round_r];
      part_valid_r      <= operand_valid_r;
      part_phase_r      <= operand_phase_r;
      part_clipped_r    <= operand_clipped_r;
      part_valley_r     <= operand_valley_r;
      part_low_r        <= part_low_nxt;
      part_high_r       <= part_high_nxt;
    end
  end

  // Averages and valley flags, cleared when a phase starts driving. A clipped period keeps both.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      driven_r      <= '0;
      avg_valid_r   <= '0;
      avg_clipped_r <= '0;
      avg_r         <= '0;
      valley_flag_r <= '0;
    end else begin
      driven_r      <= driven;
      avg_valid_r   <= writeback;
      avg_clipped_r <= writeback & {NUM_PHASES{part_clipped_r}};
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        if (writeback[phase]) begin
          if (!part_clipped_r) begin
            avg_r[phase]         <= average;
            valley_flag_r[phase] <= part_valley_r;
          end
        end else if (driven[phase] && !driven_r[phase]) begin
          avg_r[phase]         <= '0;
          valley_flag_r[phase] <= 1'b0;
        end
      end
    end
  end

  assign o_phase_avg_valid = avg_valid_r;
  assign o_phase_clipped = avg_clipped_r;
  assign o_phase_avg = avg_r;

  // Side of the latest period of each active phase, the clip mark at once and the average once
  // it has been written
  always_comb begin
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      unclipped[phase] = o_capture_valid[phase] ? !capture_clipped[phase] : unclipped_r[phase];
      settled[phase]   = (lag_r[phase] == LAG_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_r       <= '0;
      unclipped_r <= '0;
      positive_r  <= '0;
    end else begin
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        if (!active[phase]) begin
          lag_r[phase]       <= '0;
          unclipped_r[phase] <= 1'b0;
          positive_r[phase]  <= 1'b0;
        end else begin
          unclipped_r[phase] <= unclipped[phase];
          if (o_capture_valid[phase]) begin
            lag_r[phase] <= LAG_CYCLES;
          end else if (lag_r[phase] != '0) begin
            lag_r[phase] <= lag_r[phase] - LAG_W'(1);
          end
          if (settled[phase]) begin
            positive_r[phase] <= ($signed(avg_r[phase]) > 0);
          end
        end
      end
    end
  end

  // Rail sums over active and shedding phases
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    logic [NUM_PHASES-1:0] driving;
    logic [NUM_PHASES-1:0] summed;
    logic [NUM_PHASES-1:0] valley_seen;
    logic                  valley_all;

    for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_include
      assign driving[phase] = (i_phase_rail[phase] == RAIL_IDX_W'(rail)) &&
          ((i_phase_state[phase] == PHASE_ACTIVE) || (i_phase_state[phase] == PHASE_SHED));
    end

    // Skip the first driven cycle, where the old average and flag are not cleared yet. A phase in
    // that cycle still counts against the valley flag, as a phase without one.
    assign summed      = driving & driven_r;
    assign valley_seen = valley_flag_r & driven_r;
    assign valley_all  = (driving != '0) && ((driving & ~valley_seen) == '0);

    nvr_sense_rail_sum #(
        .NUM_PHASES(NUM_PHASES)
    ) u_rail_sum (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_boundary          (i_boundary[rail]),
        .i_include           (summed),
        .i_phase_avg         (avg_r),
        .i_valley            (valley_all),
        .o_rail_current_valid(o_rail_current_valid[rail]),
        .o_rail_current      (o_rail_current[rail]),
        .o_rail_valley       (o_rail_valley[rail])
    );
  end

`ifndef SYNTHESIS
  // Edges since the last reset
  logic [2:0] since_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != '1) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // The multiplier slot belongs to the round owner
  a_slot_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      operand_valid_r |-> operand_phase_r == round_r - PHASE_IDX_W'(1));

  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_check
    // The side of a period is taken after its average has been written
    a_settle_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (since_reset_r >= 3'd1) && settled[phase] && !o_capture_valid[phase] && !$past(
        o_capture_valid[phase]
    ) |-> !request_r[phase]);

    // One average per period, a period never overwrites an unserved one
    a_one_average :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_capture_valid[phase] |-> !request_r[phase] || issue[phase]);
    a_average_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (since_reset_r >= 3'd3) && o_phase_avg_valid[phase] |-> $past(
        issue[phase] && request_r[phase], 3
    ));

    // The valley flag moves only with an average that is written, or at a restart to zero
    a_valley_flag_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (since_reset_r >= 3'd1) && (valley_flag_r[phase] != $past(
        valley_flag_r[phase]
    )) |-> $past(
        (writeback[phase] && !part_clipped_r) || (driven[phase] && !driven_r[phase])
    ));

    a_valley_flag_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        driven[phase] && !driven_r[phase] && !writeback[phase] |=> !valley_flag_r[phase]);

    // A period's flag in raw codes, never set by a skipped period
    a_valley_flag_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_capture_valid[phase] |=> request_valley_r[phase] == $past(
        (o_capture_width[phase] != '0) && (4 * (int'(o_capture_valley[phase]) - int'(i_zero[phase]))
        > int'(o_capture_peak[phase]) - int'(o_capture_valley[phase]))
    ));
  end

  // A rail's flag needs a summed phase, and every phase it sums has its flag
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail_check
    a_valley_rail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_boundary[rail] && g_rail[rail].valley_all
        |-> (g_rail[rail].summed == g_rail[rail].driving) && (g_rail[rail].summed != '0)
        && ((g_rail[rail].summed & ~valley_flag_r) == '0));
  end
`endif

endmodule
