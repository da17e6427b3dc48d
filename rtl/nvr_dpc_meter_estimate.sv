// Event counters and the window energy estimate
//
// We register each event bit together with its domain's edge enable, count it in the window of
// the cycle it was sampled in, and copy every count into a snapshot at the window end. After the
// end we walk the snapshot through one pipelined 16 x 16 multiplier, domain 0 events 0 to 7
// first, then each domain's leakage, and a sticky carry saturates the sum at 32 bits.
module nvr_dpc_meter_estimate
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter int NUM_EVENTS  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                            i_enable,
    input logic [NUM_DOMAINS*NUM_EVENTS-1:0][WEIGHT_W-1:0] i_weight,
    input logic [           NUM_DOMAINS-1:0][ENERGY_W-1:0] i_leakage,

    input logic [           NUM_DOMAINS-1:0] i_edge_enable,
    input logic [NUM_DOMAINS*NUM_EVENTS-1:0] i_event,

    input logic i_window_end,
    input logic i_start,

    output logic                o_valid,
    output logic [ENERGY_W-1:0] o_estimate,
    output logic                o_saturated
);

  localparam int NUM_WEIGHTS = NUM_DOMAINS * NUM_EVENTS;
  localparam int NUM_TERMS = NUM_WEIGHTS + NUM_DOMAINS;
  localparam int TERM_W = $clog2(NUM_TERMS);
  localparam int HALF_W = EVENT_COUNT_W / 2;
  localparam int PARTIAL_W = WEIGHT_W + HALF_W;
  localparam int LEAK_HALF_W = ENERGY_W / 2;

  // Event sampling
  logic [NUM_WEIGHTS-1:0] hit_nxt;
  logic [NUM_WEIGHTS-1:0] hit_r;
  logic                   enable_d_r;
  logic                   window_end_d_r;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        hit_nxt[d*NUM_EVENTS+e] = i_event[d*NUM_EVENTS+e] && i_edge_enable[d] && i_enable;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r          <= '0;
      enable_d_r     <= 1'b0;
      window_end_d_r <= 1'b0;
    end else begin
      hit_r          <= hit_nxt;
      enable_d_r     <= i_enable;
      window_end_d_r <= i_window_end;
    end
  end

  // Counters and snapshot
  // The hits are one cycle behind the port, so we split the windows with the delayed window
  // end. The hit of the last cycle goes into the snapshot and the counter restarts empty.
  logic [NUM_WEIGHTS-1:0][EVENT_COUNT_W-1:0] count_r;
  logic [NUM_WEIGHTS-1:0][EVENT_COUNT_W-1:0] count_sum;
  logic [NUM_WEIGHTS-1:0][EVENT_COUNT_W-1:0] snapshot_r;

  always_comb begin
    for (int i = 0; i < NUM_WEIGHTS; i++) begin
      count_sum[i] = count_r[i] + EVENT_COUNT_W'(hit_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (window_end_d_r || !enable_d_r) begin
      count_r <= '0;
    end else begin
      count_r <= count_sum;
    end
  end

  // The snapshot carries no reset because every walk follows the window end that loads it.
  always_ff @(posedge i_clk) begin
    if (window_end_d_r) begin
      snapshot_r <= count_sum;
    end
  end

  // Term sequencer
  logic              busy_r;
  logic [TERM_W-1:0] term_r;
  logic              last_term;

  assign last_term = (term_r == TERM_W'(NUM_TERMS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      term_r <= '0;
    end else if (!i_enable) begin
      busy_r <= 1'b0;
      term_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      term_r <= '0;
    end else if (busy_r) begin
      busy_r <= !last_term;
      term_r <= last_term ? '0 : term_r + 1'b1;
    end
  end

  // Operand select
  // A leakage word rides the two operand registers as its high and low halves.
  logic [     WEIGHT_W-1:0] operand_a;
  logic [EVENT_COUNT_W-1:0] operand_b;
  logic                     term_leak;

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    for (int i = 0; i < NUM_WEIGHTS; i++) begin
      operand_a |= i_weight[i] & {WEIGHT_W{term_r == TERM_W'(i)}};
      operand_b |= snapshot_r[i] & {EVENT_COUNT_W{term_r == TERM_W'(i)}};
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      operand_a |= i_leakage[d][ENERGY_W-1:LEAK_HALF_W]
          & {WEIGHT_W{term_r == TERM_W'(NUM_WEIGHTS + d)}};
      operand_b |= i_leakage[d][LEAK_HALF_W-1:0]
          & {EVENT_COUNT_W{term_r == TERM_W'(NUM_WEIGHTS + d)}};
    end
  end

  assign term_leak = (term_r >= TERM_W'(NUM_WEIGHTS));

  // Pipeline tags
  logic operand_valid_r;
  logic operand_first_r;
  logic operand_last_r;
  logic operand_leak_r;
  logic partial_valid_r;
  logic partial_first_r;
  logic partial_last_r;
  logic product_valid_r;
  logic product_first_r;
  logic product_last_r;
  logic sum_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_valid_r <= 1'b0;
      operand_first_r <= 1'b0;
      operand_last_r  <= 1'b0;
      operand_leak_r  <= 1'b0;
      partial_valid_r <= 1'b0;
      partial_first_r <= 1'b0;
      partial_last_r  <= 1'b0;
      product_valid_r <= 1'b0;
      product_first_r <= 1'b0;
      product_last_r  <= 1'b0;
      sum_done_r      <= 1'b0;
    end else begin
      operand_valid_r <= busy_r && i_enable;
      operand_first_r <= term_r == '0;
      operand_last_r  <= last_term;
      operand_leak_r  <= term_leak;
      partial_valid_r <= operand_valid_r && i_enable;
      partial_first_r <= operand_first_r;
      partial_last_r  <= operand_last_r;
      product_valid_r <= partial_valid_r && i_enable;
      product_first_r <= partial_first_r;
      product_last_r  <= partial_last_r;
      sum_done_r      <= product_valid_r && product_last_r && i_enable;
    end
  end

  // Datapath registers carry no reset because the tags qualify them.

  // Operands
  logic [     WEIGHT_W-1:0] operand_a_r;
  logic [EVENT_COUNT_W-1:0] operand_b_r;

  always_ff @(posedge i_clk) begin
    operand_a_r <= operand_a;
    operand_b_r <= operand_b;
  end

  // Partial products, weights 1 and 2^8
  logic [PARTIAL_W-1:0] partial_low_r;
  logic [PARTIAL_W-1:0] partial_high_r;

  always_ff @(posedge i_clk) begin
    if (operand_leak_r) begin
      partial_low_r  <= PARTIAL_W'(operand_b_r);
      partial_high_r <= {operand_a_r, HALF_W'(0)};
    end else begin
      partial_low_r  <= PARTIAL_W'(operand_a_r) * PARTIAL_W'(operand_b_r[HALF_W-1:0]);
      partial_high_r <= PARTIAL_W'(operand_a_r) * PARTIAL_W'(operand_b_r[EVENT_COUNT_W-1:HALF_W]);
    end
  end

  // Product
  logic [ENERGY_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    product_r <= ENERGY_W'(partial_low_r) + (ENERGY_W'(partial_high_r) << HALF_W);
  end

  // Accumulator with a sticky carry. The first term is loaded after the adder rather than
  // added to a zeroed sum, which keeps the first flag off the carry chain.
  logic [ENERGY_W-1:0] sum_r;
  logic                carry_r;
  logic [  ENERGY_W:0] sum_nxt;

  assign sum_nxt = {1'b0, sum_r} + {1'b0, product_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r   <= '0;
      carry_r <= 1'b0;
    end else if (product_valid_r && product_first_r) begin
      sum_r   <= product_r;
      carry_r <= 1'b0;
    end else if (product_valid_r) begin
      sum_r   <= sum_nxt[ENERGY_W-1:0];
      carry_r <= sum_nxt[ENERGY_W] || carry_r;
    end
  end

  // Result
  logic                valid_r;
  logic [ENERGY_W-1:0] estimate_r;
  logic                saturated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      estimate_r  <= '0;
      saturated_r <= 1'b0;
    end else begin
      valid_r <= sum_done_r && i_enable;
      if (sum_done_r) begin
        estimate_r  <= carry_r ? '1 : sum_r;
        saturated_r <= carry_r;
      end
    end
  end

  assign o_valid     = valid_r;
  assign o_estimate  = estimate_r;
  assign o_saturated = saturated_r;

`ifndef SYNTHESIS
  // A new window never meets the walk of the previous one
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r;
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  // The accumulator sees a term only from the product stage of a started walk
  property p_sum_progress;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && sum_done_r |-> $past(
        product_valid_r && product_last_r
    );
  endproperty
  a_sum_progress :
  assert property (p_sum_progress);

  // A window is at most 65535 cycles long, so no count wraps
  for (genvar i = 0; i < NUM_WEIGHTS; i++) begin : g_count_check
    property p_count_no_wrap;
      @(posedge i_clk) disable iff (!i_rst_n) hit_r[i] |-> !(&count_r[i]);
    endproperty
    a_count_no_wrap :
    assert property (p_count_no_wrap);
  end

  // Each snapshot holds exactly the events sampled in its own window
  logic [NUM_WEIGHTS-1:0][EVENT_COUNT_W-1:0] window_events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || i_window_end) begin
      window_events_r <= '0;
    end else begin
      for (int i = 0; i < NUM_WEIGHTS; i++) begin
        window_events_r[i] <= window_events_r[i] + EVENT_COUNT_W'(hit_nxt[i]);
      end
    end
  end

  for (genvar i = 0; i < NUM_WEIGHTS; i++) begin : g_snapshot_check
    property p_snapshot_count;
      @(posedge i_clk) disable iff (!i_rst_n) i_window_end |-> ##2 snapshot_r[i] == $past(
          window_events_r[i] + EVENT_COUNT_W'(hit_nxt[i]), 2
      );
    endproperty
    a_snapshot_count :
    assert property (p_snapshot_count);
  end
`endif

endmodule
