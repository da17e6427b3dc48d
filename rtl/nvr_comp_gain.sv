// Error normalization of one rail, e' = sat16((e * G + 2048) >>> 12), in three stages
module nvr_comp_gain
  import nvr_pkg::*;
  import nvr_comp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_valid,
    input  logic signed [ ERR_W-1:0] i_error,
    input  logic        [GAIN_W-1:0] i_gain,
    output logic                     o_valid,
    output logic signed [ ERR_W-1:0] o_error
);

  localparam int SLICE_W = 4;
  localparam int SLICES = GAIN_W / SLICE_W;
  localparam int PAIRS = SLICES / 2;
  localparam int PART_W = ERR_W + SLICE_W + 1;
  localparam int PAIR_W = PART_W + SLICE_W;
  localparam int PRODUCT_W = ERR_W + GAIN_W + 1;
  localparam int SCALED_W = PRODUCT_W - GAIN_FRAC;
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) <<< (GAIN_FRAC - 1);
  localparam logic signed [ERR_W-1:0] ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};

  // Operand registers
  //
  // A fresh sample's error is formed from the sense input in the start cycle, after the input
  // delay, the error subtract, its saturation and the hold mux. We register it before any multiply
  // so that the path from the port ends at a flop.
  logic                     operand_valid_r;
  logic signed [ ERR_W-1:0] error_in_r;
  logic        [GAIN_W-1:0] gain_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      operand_valid_r <= 1'b0;
      error_in_r      <= '0;
      gain_in_r       <= '0;
    end else begin
      operand_valid_r <= i_valid;
      if (i_valid) begin
        error_in_r <= i_error;
        gain_in_r  <= i_gain;
      end
    end
  end

  // Partial products, one per four gain bits, summed in pairs
  //
  // We add the pairs in this stage, so the output stage sums only two terms and the rounding
  // constant ahead of its saturation. All four partial products there missed setup at the slow
  // corner.
  logic signed [SLICES-1:0][PART_W-1:0] part;
  logic                                 pair_valid_r;
  logic signed [ PAIRS-1:0][PAIR_W-1:0] pair_r;

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      part[slice] = error_in_r * $signed({1'b0, gain_in_r[slice*SLICE_W+:SLICE_W]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pair_valid_r <= 1'b0;
      pair_r       <= '0;
    end else begin
      pair_valid_r <= operand_valid_r;
      if (operand_valid_r) begin
        for (int pair = 0; pair < PAIRS; pair++) begin
          pair_r[pair] <= PAIR_W'($signed(part[2*pair])) +
              (PAIR_W'($signed(part[2*pair+1])) <<< SLICE_W);
        end
      end
    end
  end

  // Sum, round and saturate
  logic signed [PRODUCT_W-1:0] rounded;
  logic signed [ SCALED_W-1:0] scaled;
  logic                        scaled_fits;
  logic                        valid_r;
  logic signed [    ERR_W-1:0] error_r;

  always_comb begin
    rounded = ROUND_HALF;
    for (int pair = 0; pair < PAIRS; pair++) begin
      rounded = rounded + (PRODUCT_W'($signed(pair_r[pair])) <<< (2 * pair * SLICE_W));
    end
  end

  assign scaled = rounded[PRODUCT_W-1:GAIN_FRAC];
  assign scaled_fits = (&scaled[SCALED_W-1:ERR_W-1]) || !(|scaled[SCALED_W-1:ERR_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= 1'b0;
      error_r <= '0;
    end else begin
      valid_r <= pair_valid_r;
      if (pair_valid_r) begin
        if (scaled_fits) begin
          error_r <= scaled[ERR_W-1:0];
        end else begin
          error_r <= scaled[SCALED_W-1] ? ERR_MIN : ERR_MAX;
        end
      end
    end
  end

  assign o_valid = valid_r;
  assign o_error = error_r;

`ifndef SYNTHESIS
  // Unit gain passes the error through. The errors are carried in registers cleared by reset and
  // clear, so no check compares with a value from before either.
  logic        [GAIN_STAGES-1:0]            unit_valid_r;
  logic signed [GAIN_STAGES-1:0][ERR_W-1:0] unit_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      unit_valid_r <= '0;
      unit_error_r <= '0;
    end else begin
      unit_valid_r <= {unit_valid_r[GAIN_STAGES-2:0], i_valid && (i_gain == GAIN_W'(GAIN_ONE))};
      unit_error_r <= {unit_error_r[GAIN_STAGES-2:0], i_error};
    end
  end

  property p_unit_gain;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    unit_valid_r[GAIN_STAGES-1] |-> o_valid && (o_error == unit_error_r[GAIN_STAGES-1]);
  endproperty
  a_unit_gain :
  assert property (p_unit_gain);
`endif

endmodule
