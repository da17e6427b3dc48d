// Exponential telemetry average, A += ((x << 4) - A) >>> shift.
// The difference is registered before the shift and add, so an update takes two cycles. A
// sample that arrives during the second cycle waits in a one-deep hold, which keeps the result
// exact for strobes at least two cycles apart on average.
module nvr_ctrl_ema
  import nvr_pkg::*;
#(
    parameter int IN_W = 13
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_clear,
    input  logic        [  TELEM_SHIFT_W-1:0] i_shift,
    input  logic                              i_valid,
    input  logic signed [           IN_W-1:0] i_value,
    output logic signed [IN_W+TELEM_FRAC-1:0] o_average
);

  localparam int AVG_W = IN_W + TELEM_FRAC;
  localparam int DIFF_W = AVG_W + 1;

  logic signed [ AVG_W-1:0] average_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic                     busy_r;
  logic                     hold_valid_r;
  logic signed [  IN_W-1:0] hold_r;
  logic                     take;
  logic signed [  IN_W-1:0] sample;
  logic signed [ AVG_W-1:0] scaled;
  logic signed [DIFF_W-1:0] shifted;

  assign take = !busy_r && (hold_valid_r || i_valid);
  assign sample = hold_valid_r ? hold_r : i_value;
  assign scaled = {sample, TELEM_FRAC'(0)};
  assign shifted = diff_r >>> i_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      average_r <= '0;
      diff_r <= '0;
      busy_r <= 1'b0;
      hold_valid_r <= 1'b0;
      hold_r <= '0;
    end else begin
      busy_r <= take;

      // Difference stage
      if (take) begin
        diff_r <= DIFF_W'(scaled) - DIFF_W'(average_r);
      end

      // Shift and add stage
      if (busy_r) begin
        average_r <= AVG_W'(DIFF_W'(average_r) + shifted);
      end

      // Hold a sample that found the unit busy or the hold in use
      if (i_valid && (busy_r || hold_valid_r)) begin
        hold_valid_r <= 1'b1;
        hold_r <= i_value;
      end else if (take) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  assign o_average = average_r;

`ifndef SYNTHESIS
  a_busy_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) busy_r |=> !busy_r);
`endif

endmodule
