// Shared compensator multiplier, 24 x 32 bits with round-to-nearest and saturation
//
// We register the coefficient and operand in the issue cycle, form four 12 x 16 partial
// products, add them in two levels and round and saturate in the last stage, so a product
// issued in cycle t is at the output in cycle t + 5. Each stage carries the rail and the
// operation as a tag, and a rail's flush removes its tags so that an aborted update leaves
// nothing behind.
module nvr_comp_mac
  import nvr_pkg::*;
  import nvr_comp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_issue_valid,
    input  logic        [RAIL_IDX_W-1:0] i_issue_rail,
    input  mac_op_e                      i_issue_op,
    input  coef_t                        i_issue_coef,
    input  logic signed [     ACC_W-1:0] i_issue_operand,
    input  logic        [ MAX_RAILS-1:0] i_flush,
    output logic                         o_product_valid,
    output logic        [RAIL_IDX_W-1:0] o_product_rail,
    output mac_op_e                      o_product_op,
    output logic signed [     ACC_W-1:0] o_product
);

  localparam int STAGES = MAC_LATENCY;
  localparam int COEF_LO_W = COEF_W / 2;
  localparam int COEF_HI_W = COEF_W - COEF_LO_W;
  localparam int OPERAND_LO_W = ACC_W / 2;
  localparam int OPERAND_HI_W = ACC_W - OPERAND_LO_W;
  localparam int PP_LL_W = COEF_LO_W + OPERAND_LO_W;
  localparam int PP_HL_W = COEF_HI_W + OPERAND_LO_W + 1;
  localparam int PP_LH_W = COEF_LO_W + OPERAND_HI_W + 1;
  localparam int PP_HH_W = COEF_HI_W + OPERAND_HI_W;
  localparam int HALF_W = COEF_W + OPERAND_LO_W + 1;
  localparam int PRODUCT_W = COEF_W + ACC_W;
  localparam int ROUND_SHIFT = COEF_FRAC;
  localparam int ROUNDED_W = PRODUCT_W - ROUND_SHIFT + 1;

  // Tags
  logic    [STAGES-1:0]                 valid_r;
  logic    [STAGES-1:0][RAIL_IDX_W-1:0] rail_r;
  mac_op_e [STAGES-1:0]                 op_r;
  logic    [STAGES-1:0]                 valid_nxt;

  always_comb begin
    valid_nxt[0] = i_issue_valid && !i_flush[i_issue_rail];
    for (int stage = 1; stage < STAGES; stage++) begin
      valid_nxt[stage] = valid_r[stage-1] && !i_flush[rail_r[stage-1]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      rail_r  <= '0;
      op_r    <= {STAGES{OP_B0}};
    end else begin
      valid_r <= valid_nxt;
      rail_r  <= {rail_r[STAGES-2:0], i_issue_rail};
      op_r    <= {op_r[STAGES-2:0], i_issue_op};
    end
  end

  // Datapath registers carry no reset because the tags qualify them.

  // Issue registers
  coef_t                   coef_r;
  logic signed [ACC_W-1:0] operand_r;

  always_ff @(posedge i_clk) begin
    coef_r    <= i_issue_coef;
    operand_r <= i_issue_operand;
  end

  // Partial products
  logic        [   COEF_LO_W-1:0] coef_lo;
  logic signed [   COEF_HI_W-1:0] coef_hi;
  logic        [OPERAND_LO_W-1:0] operand_lo;
  logic signed [OPERAND_HI_W-1:0] operand_hi;
  logic        [     PP_LL_W-1:0] pp_ll_r;
  logic signed [     PP_HL_W-1:0] pp_hl_r;
  logic signed [     PP_LH_W-1:0] pp_lh_r;
  logic signed [     PP_HH_W-1:0] pp_hh_r;

  assign coef_lo    = coef_r[COEF_LO_W-1:0];
  assign coef_hi    = coef_r[COEF_W-1:COEF_LO_W];
  assign operand_lo = operand_r[OPERAND_LO_W-1:0];
  assign operand_hi = operand_r[ACC_W-1:OPERAND_LO_W];

  always_ff @(posedge i_clk) begin
    pp_ll_r <= coef_lo * operand_lo;
    pp_hl_r <= coef_hi * $signed({1'b0, operand_lo});
    pp_lh_r <= $signed({1'b0, coef_lo}) * operand_hi;
    pp_hh_r <= coef_hi * operand_hi;
  end

  // Half sums, weights 1 and 2^16
  logic signed [HALF_W-1:0] low_r;
  logic signed [HALF_W-1:0] high_r;

  always_ff @(posedge i_clk) begin
    low_r  <= $signed(HALF_W'(pp_ll_r)) + (HALF_W'(pp_hl_r) <<< COEF_LO_W);
    high_r <= HALF_W'(pp_lh_r) + (HALF_W'(pp_hh_r) <<< COEF_LO_W);
  end

  // Full product, keeping the bits that rounding needs
  /* verilator lint_off UNUSEDSIGNAL */
  // The bits below the rounding bit are dropped.
  logic signed [          PRODUCT_W-1:0] full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PRODUCT_W-ROUND_SHIFT:0] full_r;

  assign full = PRODUCT_W'(low_r) + (PRODUCT_W'(high_r) <<< OPERAND_LO_W);

  always_ff @(posedge i_clk) begin
    full_r <= full[PRODUCT_W-1:ROUND_SHIFT-1];
  end

  // Round to nearest and saturate, (x + 2^19) >>> 20 is (x >>> 20) + x[19]
  logic signed [ROUNDED_W-2:0] truncated;
  logic signed [ROUNDED_W-1:0] rounded;
  logic signed [    ACC_W-1:0] product_r;

  assign truncated = full_r[PRODUCT_W-ROUND_SHIFT:1];
  assign rounded   = ROUNDED_W'(truncated) + $signed({{(ROUNDED_W - 1) {1'b0}}, full_r[0]});

  // Saturate when the bits above the accumulator are not all sign
  logic overflow;

  assign overflow = !((&rounded[ROUNDED_W-1:ACC_W-1]) || !(|rounded[ROUNDED_W-1:ACC_W-1]));

  always_ff @(posedge i_clk) begin
    if (overflow) begin
      product_r <= {rounded[ROUNDED_W-1], {(ACC_W - 1) {!rounded[ROUNDED_W-1]}}};
    end else begin
      product_r <= rounded[ACC_W-1:0];
    end
  end

  assign o_product_valid = valid_r[STAGES-1];
  assign o_product_rail  = rail_r[STAGES-1];
  assign o_product_op    = op_r[STAGES-1];
  assign o_product       = product_r;

`ifndef SYNTHESIS
  // Look-back checks start in the second cycle after reset, so they never compare with a value
  // from before the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
  end

  // Tags move one stage per cycle and are never created inside the pipeline
  property p_tag_progress;
    @(posedge i_clk) disable iff (!i_rst_n || !past_valid_r) valid_r[STAGES-1] |-> $past(
        valid_r[STAGES-2]
    );
  endproperty
  a_tag_progress :
  assert property (p_tag_progress);
`endif

endmodule
