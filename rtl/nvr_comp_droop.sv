// Load-line droop of one rail, min((R_LL * max(I, 0)) >> 16, 4095)
module nvr_comp_droop
  import nvr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  logic                         i_current_valid,
    input  logic signed [RAIL_CUR_W-1:0] i_current,
    input  logic        [   DROOP_W-1:0] i_load_line,
    output logic        [   VCODE_W-1:0] o_droop
);

  localparam int CURRENT_W = RAIL_CUR_W - 1;
  localparam int CURRENT_LO_W = CURRENT_W / 2 + 1;
  localparam int CURRENT_HI_W = CURRENT_W - CURRENT_LO_W;
  localparam int PRODUCT_W = DROOP_W + CURRENT_W;
  localparam int SCALED_W = PRODUCT_W - DROOP_FRAC;

  logic [                     2:0] valid_r;
  logic [           CURRENT_W-1:0] current_r;
  logic [             DROOP_W-1:0] load_line_r;
  logic [DROOP_W+CURRENT_LO_W-1:0] pp_lo_r;
  logic [DROOP_W+CURRENT_HI_W-1:0] pp_hi_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits of the droop are dropped.
  logic [           PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            SCALED_W-1:0] scaled;
  logic [             VCODE_W-1:0] droop_calc_r;
  logic [             VCODE_W-1:0] droop_r;

  // Negative current gives no droop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r      <= '0;
      current_r    <= '0;
      load_line_r  <= '0;
      pp_lo_r      <= '0;
      pp_hi_r      <= '0;
      droop_calc_r <= '0;
      droop_r      <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_current_valid};

      if (i_current_valid) begin
        current_r   <= i_current[RAIL_CUR_W-1] ? '0 : i_current[CURRENT_W-1:0];
        load_line_r <= i_load_line;
      end

      if (valid_r[0]) begin
        pp_lo_r <= load_line_r * current_r[CURRENT_LO_W-1:0];
        pp_hi_r <= load_line_r * current_r[CURRENT_W-1:CURRENT_LO_W];
      end

      if (valid_r[1]) begin
        droop_calc_r <= (|scaled[SCALED_W-1:VCODE_W]) ? VCODE_W'(VCODE_MAX) : scaled[VCODE_W-1:0];
      end

      if (valid_r[2]) begin
        droop_r <= droop_calc_r;
      end
    end
  end

  assign product = PRODUCT_W'(pp_lo_r) + (PRODUCT_W'(pp_hi_r) << CURRENT_LO_W);
  assign scaled  = product[PRODUCT_W-1:DROOP_FRAC];
  assign o_droop = droop_r;

`ifndef SYNTHESIS
  // New droop exactly four cycles after the rail current
  property p_droop_latency;
    @(posedge i_clk) disable iff (!i_rst_n) $changed(
        droop_r
    ) && !$past(
        i_clear
    ) && $past(
        i_rst_n
    ) |-> $past(
        i_current_valid, 4
    );
  endproperty
  a_droop_latency :
  assert property (p_droop_latency);
`endif

endmodule
