// Error normalization of one rail, sat24((e * G + 8) >>> 4) in three stages, two passes per update
module nvr_comp_gain
  import nvr_pkg::*;
  import nvr_comp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_valid,
    input  logic                     i_repeat,
    input  logic signed [ ERR_W-1:0] i_error,
    input  logic        [GAIN_W-1:0] i_gain,
    output logic                     o_output_valid,
    output logic signed [NORM_W-1:0] o_output_error,
    output logic                     o_history_valid,
    output logic signed [NORM_W-1:0] o_history_error
);

  localparam int SLICE_W = 4;
  localparam int SLICES = GAIN_W / SLICE_W;
  localparam int PAIRS = SLICES / 2;
  localparam int PART_W = ERR_W + SLICE_W + 1;
  localparam int PAIR_W = PART_W + SLICE_W;
  localparam int PRODUCT_W = ERR_W + GAIN_W + 1;
  localparam int ROUND_SHIFT = GAIN_FRAC - NORM_FRAC;
  localparam int SCALED_W = PRODUCT_W - ROUND_SHIFT;
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [NORM_W-1:0] NORM_MAX = {1'b0, {(NORM_W - 1) {1'b1}}};
  localparam logic signed [NORM_W-1:0] NORM_MIN = {1'b1, {(NORM_W - 1) {1'b0}}};

  // Operand registers
  //
  // A fresh sample's error is formed from the sense input in the start cycle, after the input
  // delay, the error subtract, its saturation and the hold mux. We register it before any multiply
  // so that the path from the port ends at a flop. A repeat pass keeps the error of the pass
  // before and loads only a new gain, so the second pass of an update always scales its own
  // sample.
  logic                     operand_valid_r;
  logic                     operand_repeat_r;
  logic signed [ ERR_W-1:0] error_in_r;
  logic        [GAIN_W-1:0] gain_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      operand_valid_r  <= 1'b0;
      operand_repeat_r <= 1'b0;
      error_in_r       <= '0;
      gain_in_r        <= '0;
    end else begin
      operand_valid_r  <= i_valid || i_repeat;
      operand_repeat_r <= i_repeat;
      if (i_valid) begin
        error_in_r <= i_error;
      end
      if (i_valid || i_repeat) begin
        gain_in_r <= i_gain;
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
  logic                                 pair_repeat_r;
  logic signed [ PAIRS-1:0][PAIR_W-1:0] pair_r;

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      part[slice] = error_in_r * $signed({1'b0, gain_in_r[slice*SLICE_W+:SLICE_W]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pair_valid_r  <= 1'b0;
      pair_repeat_r <= 1'b0;
      pair_r        <= '0;
    end else begin
      pair_valid_r  <= operand_valid_r;
      pair_repeat_r <= operand_repeat_r;
      if (operand_valid_r) begin
        for (int pair = 0; pair < PAIRS; pair++) begin
          pair_r[pair] <= PAIR_W'($signed(part[2*pair])) +
              (PAIR_W'($signed(part[2*pair+1])) <<< SLICE_W);
        end
      end
    end
  end

  // Sum, round and saturate into the result of the pass
  logic signed [PRODUCT_W-1:0] rounded;
  logic signed [ SCALED_W-1:0] scaled;
  logic                        scaled_fits;
  logic signed [   NORM_W-1:0] saturated;
  logic                        output_valid_r;
  logic signed [   NORM_W-1:0] output_error_r;
  logic                        history_valid_r;
  logic signed [   NORM_W-1:0] history_error_r;

  always_comb begin
    rounded = ROUND_HALF;
    for (int pair = 0; pair < PAIRS; pair++) begin
      rounded = rounded + (PRODUCT_W'($signed(pair_r[pair])) <<< (2 * pair * SLICE_W));
    end
  end

  assign scaled = rounded[PRODUCT_W-1:ROUND_SHIFT];
  assign scaled_fits = (&scaled[SCALED_W-1:NORM_W-1]) || !(|scaled[SCALED_W-1:NORM_W-1]);
  assign saturated = scaled_fits ? scaled[NORM_W-1:0] : (scaled[SCALED_W-1] ? NORM_MIN : NORM_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      output_valid_r  <= 1'b0;
      output_error_r  <= '0;
      history_valid_r <= 1'b0;
      history_error_r <= '0;
    end else begin
      output_valid_r  <= pair_valid_r && !pair_repeat_r;
      history_valid_r <= pair_valid_r && pair_repeat_r;
      if (pair_valid_r && !pair_repeat_r) begin
        output_error_r <= saturated;
      end
      if (pair_valid_r && pair_repeat_r) begin
        history_error_r <= saturated;
      end
    end
  end

  assign o_output_valid  = output_valid_r;
  assign o_output_error  = output_error_r;
  assign o_history_valid = history_valid_r;
  assign o_history_error = history_error_r;

`ifndef SYNTHESIS
  // Unit gain gives the error with a zero fraction. The errors are carried in registers cleared
  // by reset and clear, so no check compares with a value from before either.
  logic        [GAIN_STAGES-1:0]            unit_valid_r;
  logic        [GAIN_STAGES-1:0]            unit_repeat_r;
  logic signed [GAIN_STAGES-1:0][ERR_W-1:0] unit_error_r;
  logic signed [      ERR_W-1:0]            unit_error;
  logic signed [     NORM_W-1:0]            unit_result;

  assign unit_error  = i_valid ? i_error : error_in_r;
  assign unit_result = unit_repeat_r[GAIN_STAGES-1] ? o_history_error : o_output_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      unit_valid_r  <= '0;
      unit_repeat_r <= '0;
      unit_error_r  <= '0;
    end else begin
      unit_valid_r <= {
        unit_valid_r[GAIN_STAGES-2:0], (i_valid || i_repeat) && (i_gain == GAIN_W'(GAIN_ONE))
      };
      unit_repeat_r <= {unit_repeat_r[GAIN_STAGES-2:0], i_repeat};
      unit_error_r <= {unit_error_r[GAIN_STAGES-2:0], unit_error};
    end
  end

  property p_unit_gain;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    unit_valid_r[GAIN_STAGES-1] |-> (o_output_valid || o_history_valid)
        && (unit_result == (NORM_W'(unit_error_r[GAIN_STAGES-1]) <<< NORM_FRAC));
  endproperty
  a_unit_gain :
  assert property (p_unit_gain);

  // A repeat pass follows a first pass of its own
  property p_repeat_after_pass;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_repeat |-> operand_valid_r && !i_valid;
  endproperty
  a_repeat_after_pass :
  assert property (p_repeat_after_pass);
`endif

endmodule
