// Error normalization of one rail, e' = sat16((e * G + 2048) >>> 12), in two stages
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
  localparam int PART_W = ERR_W + SLICE_W + 1;
  localparam int PRODUCT_W = ERR_W + GAIN_W + 1;
  localparam int SCALED_W = PRODUCT_W - GAIN_FRAC;
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) <<< (GAIN_FRAC - 1);
  localparam logic signed [ERR_W-1:0] ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};

  // Partial products, one per four gain bits. The error arrives late in the start cycle (it is
  // formed from the sample in the same cycle), so this stage gets only narrow products and the
  // carry-save sum of all of them is left to the next cycle.
  logic                                 part_valid_r;
  logic signed [SLICES-1:0][PART_W-1:0] part_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      part_valid_r <= 1'b0;
      part_r       <= '0;
    end else begin
      part_valid_r <= i_valid;
      if (i_valid) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          part_r[slice] <= i_error * $signed({1'b0, i_gain[slice*SLICE_W+:SLICE_W]});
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
    for (int slice = 0; slice < SLICES; slice++) begin
      rounded = rounded + (PRODUCT_W'($signed(part_r[slice])) <<< (slice * SLICE_W));
    end
  end

  assign scaled = rounded[PRODUCT_W-1:GAIN_FRAC];
  assign scaled_fits = (&scaled[SCALED_W-1:ERR_W-1]) || !(|scaled[SCALED_W-1:ERR_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= 1'b0;
      error_r <= '0;
    end else begin
      valid_r <= part_valid_r;
      if (part_valid_r) begin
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
  // Unit gain passes the error through
  property p_unit_gain;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid && (i_gain == GAIN_W'(GAIN_ONE)) |-> ##2 o_valid && (o_error == $past(
        i_error, 2
    ));
  endproperty
  a_unit_gain :
  assert property (p_unit_gain);
`endif

endmodule
