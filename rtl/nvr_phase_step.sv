// Slot step, period times the reciprocal of a phase count
module nvr_phase_step
  import nvr_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [PERIOD_W-1:0] i_period,
    input  logic [ COUNT_W-1:0] i_count,
    output logic [PERIOD_W-1:0] o_step
);

  localparam int RECIP_LOW_W = 9;
  localparam int RECIP_HIGH_W = RECIP_W - RECIP_LOW_W;
  localparam int PRODUCT_W = PERIOD_W + RECIP_W;

  logic [             PERIOD_W-1:0] period_r;
  logic [              RECIP_W-1:0] recip_r;
  logic [ PERIOD_W+RECIP_LOW_W-1:0] low_r;
  logic [PERIOD_W+RECIP_HIGH_W-1:0] high_r;
  logic [            PRODUCT_W-1:0] product;
  logic [             PERIOD_W-1:0] step_r;

  // Table lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r <= '0;
      recip_r  <= '0;
    end else begin
      period_r <= i_period;
      recip_r  <= recip(i_count);
    end
  end

  // Partial products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r  <= '0;
      high_r <= '0;
    end else begin
      low_r  <= period_r * recip_r[RECIP_LOW_W-1:0];
      high_r <= period_r * recip_r[RECIP_W-1:RECIP_LOW_W];
    end
  end

  // Sum and scale
  assign product = PRODUCT_W'(low_r) + (PRODUCT_W'(high_r) << RECIP_LOW_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= product[RECIP_FRAC+:PERIOD_W];
    end
  end

  assign o_step = step_r;

`ifndef SYNTHESIS
  step_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) product[PRODUCT_W-1] == 1'b0);
`endif

endmodule
