// Measured window energy from the per-rail power sums
//
// We pass the rails one per cycle through a pipelined 40 x 16 multiplier built from 16 x 8
// partial products, keep only the product bits from 2^20 up, and add the rails into a 32-bit
// sum whose sticky carry saturates it.
module nvr_dpc_meter_scale
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_RAILS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                  i_enable,
    input logic [  SCALE_W-1:0]                  i_telem_scale,
    input logic                                  i_start,
    input logic [NUM_RAILS-1:0][POWER_SUM_W-1:0] i_power_sum,

    output logic                o_valid,
    output logic [ENERGY_W-1:0] o_measured,
    output logic                o_saturated
);

  localparam int RAIL_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int CHUNK_W = 16;
  localparam int CHUNKS = (POWER_SUM_W + CHUNK_W - 1) / CHUNK_W;
  localparam int OPERAND_W = CHUNKS * CHUNK_W;
  localparam int SCALE_HALF_W = SCALE_W / 2;
  localparam int PARTIAL_W = CHUNK_W + SCALE_HALF_W;
  localparam int CHUNK_PRODUCT_W = CHUNK_W + SCALE_W;
  localparam int MID_SHIFT = SCALE_SHIFT - CHUNK_W;
  localparam int MID_W = CHUNK_PRODUCT_W + 1 - MID_SHIFT;
  localparam int TOP_W = CHUNK_PRODUCT_W + 1;
  localparam int SCALED_W = TOP_W + 2 * CHUNK_W - SCALE_SHIFT;

  if (CHUNKS != 3) begin : g_chunk_count
    $error("nvr_dpc_meter_scale: the power sum must split into three 16-bit chunks");
  end

  // Rail sequencer
  logic              busy_r;
  logic [RAIL_W-1:0] rail_r;
  logic              last_rail;

  assign last_rail = (rail_r == RAIL_W'(NUM_RAILS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      rail_r <= '0;
    end else if (!i_enable) begin
      busy_r <= 1'b0;
      rail_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      rail_r <= '0;
    end else if (busy_r) begin
      busy_r <= !last_rail;
      rail_r <= last_rail ? '0 : rail_r + 1'b1;
    end
  end

  // Operand select
  logic [POWER_SUM_W-1:0] power_sum;

  always_comb begin
    power_sum = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      power_sum |= i_power_sum[r] & {POWER_SUM_W{rail_r == RAIL_W'(r)}};
    end
  end

  // Pipeline tags
  logic operand_valid_r;
  logic operand_first_r;
  logic operand_last_r;
  logic partial_valid_r;
  logic partial_first_r;
  logic partial_last_r;
  logic chunk_valid_r;
  logic chunk_first_r;
  logic chunk_last_r;
  logic mid_valid_r;
  logic mid_first_r;
  logic mid_last_r;
  logic scaled_valid_r;
  logic scaled_first_r;
  logic scaled_last_r;
  logic sum_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_valid_r <= 1'b0;
      operand_first_r <= 1'b0;
      operand_last_r  <= 1'b0;
      partial_valid_r <= 1'b0;
      partial_first_r <= 1'b0;
      partial_last_r  <= 1'b0;
      chunk_valid_r   <= 1'b0;
      chunk_first_r   <= 1'b0;
      chunk_last_r    <= 1'b0;
      mid_valid_r     <= 1'b0;
      mid_first_r     <= 1'b0;
      mid_last_r      <= 1'b0;
      scaled_valid_r  <= 1'b0;
      scaled_first_r  <= 1'b0;
      scaled_last_r   <= 1'b0;
      sum_done_r      <= 1'b0;
    end else begin
      operand_valid_r <= busy_r && i_enable;
      operand_first_r <= rail_r == '0;
      operand_last_r  <= last_rail;
      partial_valid_r <= operand_valid_r && i_enable;
      partial_first_r <= operand_first_r;
      partial_last_r  <= operand_last_r;
      chunk_valid_r   <= partial_valid_r && i_enable;
      chunk_first_r   <= partial_first_r;
      chunk_last_r    <= partial_last_r;
      mid_valid_r     <= chunk_valid_r && i_enable;
      mid_first_r     <= chunk_first_r;
      mid_last_r      <= chunk_last_r;
      scaled_valid_r  <= mid_valid_r && i_enable;
      scaled_first_r  <= mid_first_r;
      scaled_last_r   <= mid_last_r;
      sum_done_r      <= scaled_valid_r && scaled_last_r && i_enable;
    end
  end

  // Datapath registers carry no reset because the tags qualify them.

  // Operands
  logic [OPERAND_W-1:0] operand_r;
  logic [  SCALE_W-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    operand_r <= OPERAND_W'(power_sum);
    scale_r   <= i_telem_scale;
  end

  // Partial products of each 16-bit chunk, weights 1 and 2^8
  logic [CHUNKS-1:0][PARTIAL_W-1:0] partial_low_r;
  logic [CHUNKS-1:0][PARTIAL_W-1:0] partial_high_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      partial_low_r[c] <= PARTIAL_W'(operand_r[c*CHUNK_W+:CHUNK_W])
          * PARTIAL_W'(scale_r[SCALE_HALF_W-1:0]);
      partial_high_r[c] <= PARTIAL_W'(operand_r[c*CHUNK_W+:CHUNK_W])
          * PARTIAL_W'(scale_r[SCALE_W-1:SCALE_HALF_W]);
    end
  end

  // Chunk products
  logic [CHUNKS-1:0][CHUNK_PRODUCT_W-1:0] chunk_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_r[c] <= CHUNK_PRODUCT_W'(partial_low_r[c])
          + (CHUNK_PRODUCT_W'(partial_high_r[c]) << SCALE_HALF_W);
    end
  end

  // Chunks 0 and 1 meet at weight 2^16
  // Bits of chunk 0 below 2^16 cannot carry into 2^20, so they are dropped here.
  logic [          MID_W-1:0] mid_r;
  logic [CHUNK_PRODUCT_W-1:0] upper_r;

  always_ff @(posedge i_clk) begin
    mid_r <= MID_W'((TOP_W'(chunk_r[0][CHUNK_PRODUCT_W-1:CHUNK_W]) + TOP_W'(chunk_r[1])) >> MID_SHIFT);
    upper_r <= chunk_r[2];
  end

  // Chunk 2 at weight 2^32, result shifted down by 20
  logic [SCALED_W-1:0] scaled_r;
  logic [   TOP_W-1:0] top_sum;

  assign top_sum = TOP_W'(mid_r[MID_W-1:CHUNK_W-MID_SHIFT]) + TOP_W'(upper_r);

  always_ff @(posedge i_clk) begin
    scaled_r <= {top_sum, mid_r[CHUNK_W-MID_SHIFT-1:0]};
  end

  // Sum over the rails with a sticky carry
  logic [ENERGY_W-1:0] sum_r;
  logic                carry_r;
  logic [  ENERGY_W:0] sum_nxt;
  logic                scaled_over;

  assign sum_nxt = {1'b0, scaled_first_r ? ENERGY_W'(0) : sum_r} + {1'b0, scaled_r[ENERGY_W-1:0]};
  assign scaled_over = |scaled_r[SCALED_W-1:ENERGY_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r   <= '0;
      carry_r <= 1'b0;
    end else if (scaled_valid_r) begin
      sum_r   <= sum_nxt[ENERGY_W-1:0];
      carry_r <= sum_nxt[ENERGY_W] || scaled_over || (carry_r && !scaled_first_r);
    end
  end

  // Result
  logic                valid_r;
  logic [ENERGY_W-1:0] measured_r;
  logic                saturated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      measured_r  <= '0;
      saturated_r <= 1'b0;
    end else begin
      valid_r <= sum_done_r && i_enable;
      if (sum_done_r) begin
        measured_r  <= carry_r ? '1 : sum_r;
        saturated_r <= carry_r;
      end
    end
  end

  assign o_valid     = valid_r;
  assign o_measured  = measured_r;
  assign o_saturated = saturated_r;

`ifndef SYNTHESIS
  // A new window never meets the rails of the previous one
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r;
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  property p_sum_progress;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && sum_done_r |-> $past(
        scaled_valid_r && scaled_last_r
    );
  endproperty
  a_sum_progress :
  assert property (p_sum_progress);
`endif

endmodule
