// Exponential telemetry average, A += ((x << 4) - A) >>> shift.
// An update takes three registered steps: the difference, the shift and the add, so no barrel
// shifter sits in series with an adder. A sample that arrives while an update is in flight waits
// in a one-deep hold and a later one replaces it, which keeps one update per sample for strobes
// at least three cycles apart.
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
  logic signed [DIFF_W-1:0] step_r;
  logic                     diff_valid_r;
  logic                     step_valid_r;
  logic                     busy;
  logic                     hold_valid_r;
  logic signed [  IN_W-1:0] hold_r;
  logic                     take;
  logic signed [  IN_W-1:0] sample;
  logic signed [ AVG_W-1:0] scaled;

  assign busy   = diff_valid_r || step_valid_r;
  assign take   = !busy && (hold_valid_r || i_valid);
  assign sample = hold_valid_r ? hold_r : i_value;
  assign scaled = {sample, TELEM_FRAC'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      average_r <= '0;
      diff_r <= '0;
      step_r <= '0;
      diff_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
      hold_valid_r <= 1'b0;
      hold_r <= '0;
    end else begin
      diff_valid_r <= take;
      step_valid_r <= diff_valid_r;

      // Difference
      if (take) begin
        diff_r <= DIFF_W'(scaled) - DIFF_W'(average_r);
      end

      // Shift
      if (diff_valid_r) begin
        step_r <= diff_r >>> i_shift;
      end

      // Add
      if (step_valid_r) begin
        average_r <= AVG_W'(DIFF_W'(average_r) + step_r);
      end

      // Hold a sample that found an update in flight or the hold in use
      if (i_valid && (busy || hold_valid_r)) begin
        hold_valid_r <= 1'b1;
        hold_r <= i_value;
      end else if (take) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  assign o_average = average_r;

`ifndef SYNTHESIS
  // One update in flight, so every difference sees the average of the update before
  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      diff_valid_r |=> !diff_valid_r ##1 !diff_valid_r);

  a_average_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      take |-> !diff_valid_r && !step_valid_r);

  // The add uses the shift of the difference it follows
  a_step_shifted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      diff_valid_r |=> step_r == ($past(
      diff_r
  ) >>> $past(
      i_shift
  )));
`endif

endmodule
