// Rail on-time, held duty times the present period, (d * P) >> 12 in two stages
module nvr_comp_ontime
  import nvr_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic [  DUTY_W-1:0] i_duty,
    input  logic [PERIOD_W-1:0] i_period,
    output logic [ONTIME_W-1:0] o_ontime
);

  localparam int PERIOD_LO_W = PERIOD_W / 2 + 1;
  localparam int PERIOD_HI_W = PERIOD_W - PERIOD_LO_W;
  localparam int PRODUCT_W = DUTY_W + PERIOD_W;
  localparam int ONTIME_SHIFT = DUTY_W - DITHER_W;

  logic [DUTY_W+PERIOD_LO_W-1:0] pp_lo_r;
  logic [DUTY_W+PERIOD_HI_W-1:0] pp_hi_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The bits below the dither fraction are dropped.
  logic [         PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          ONTIME_W-1:0] ontime_r;

  // The multiply runs every cycle, so a new duty and a new period are treated alike. The period is
  // not registered first, because nvr_dpwm takes the on-time of a new P two cycles after the commit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pp_lo_r  <= '0;
      pp_hi_r  <= '0;
      ontime_r <= '0;
    end else begin
      pp_lo_r  <= i_duty * i_period[PERIOD_LO_W-1:0];
      pp_hi_r  <= i_duty * i_period[PERIOD_W-1:PERIOD_LO_W];
      ontime_r <= product[PRODUCT_W-1:ONTIME_SHIFT];
    end
  end

  assign product  = PRODUCT_W'(pp_lo_r) + (PRODUCT_W'(pp_hi_r) << PERIOD_LO_W);
  assign o_ontime = ontime_r;

`ifndef SYNTHESIS
  // On-time follows the duty and the period two cycles later
  property p_ontime_value;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $past(
        i_rst_n, 2
    ) && !$past(
        i_clear
    ) && !$past(
        i_clear, 2
    ) |-> o_ontime == ONTIME_W'((PRODUCT_W'($past(
        i_duty, 2
    )) * PRODUCT_W'($past(
        i_period, 2
    ))) >> ONTIME_SHIFT);
  endproperty
  a_ontime_value :
  assert property (p_ontime_value);
`endif

endmodule
