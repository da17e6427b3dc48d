// Load-line droop of one rail, min((R_LL * max(I, 0)) >> 16, 4095), and the valley flag beside it
module nvr_comp_droop
  import nvr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  logic                         i_current_valid,
    input  logic signed [RAIL_CUR_W-1:0] i_current,
    input  logic                         i_valley,
    input  logic        [   DROOP_W-1:0] i_load_line,
    output logic        [   VCODE_W-1:0] o_droop,
    output logic                         o_valley
);

  localparam int CURRENT_W = RAIL_CUR_W - 1;
  localparam int CURRENT_LO_W = CURRENT_W / 2 + 1;
  localparam int CURRENT_HI_W = CURRENT_W - CURRENT_LO_W;
  localparam int PRODUCT_W = DROOP_W + CURRENT_W;
  localparam int SCALED_W = PRODUCT_W - DROOP_FRAC;

  // The rail current is summed 4 cycles after its boundary, and acceptance starts in the first
  // cycle of a soft start, so a current that arrives in the first 5 cycles of acceptance was
  // summed at a boundary of the run before.
  localparam int SUM_LATENCY = 4;
  localparam int DROP_W = $clog2(SUM_LATENCY + 2);
  localparam logic [DROP_W-1:0] DROP_CYCLES = DROP_W'(SUM_LATENCY + 1);

  logic [              DROP_W-1:0] drop_count_r;
  logic [                     2:0] valid_r;
  logic [           CURRENT_W-1:0] current_r;
  logic                            valley_in_r;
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
  logic                            valley_r;

  // Negative current gives no droop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      drop_count_r <= DROP_CYCLES;
      valid_r      <= '0;
      current_r    <= '0;
      valley_in_r  <= 1'b0;
      load_line_r  <= '0;
      pp_lo_r      <= '0;
      pp_hi_r      <= '0;
      droop_calc_r <= '0;
      droop_r      <= '0;
      valley_r     <= 1'b0;
    end else begin
      valid_r <= {valid_r[1:0], i_current_valid};
      if (drop_count_r != '0) begin
        drop_count_r <= drop_count_r - 1'b1;
        valid_r[0]   <= 1'b0;
      end

      if (i_current_valid) begin
        current_r   <= i_current[RAIL_CUR_W-1] ? '0 : i_current[CURRENT_W-1:0];
        valley_in_r <= i_valley;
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
        droop_r  <= droop_calc_r;
        valley_r <= valley_in_r;
      end
    end
  end

  assign product  = PRODUCT_W'(pp_lo_r) + (PRODUCT_W'(pp_hi_r) << CURRENT_LO_W);
  assign scaled   = product[PRODUCT_W-1:DROOP_FRAC];
  assign o_droop  = droop_r;
  assign o_valley = valley_r;

`ifndef SYNTHESIS
  // History from the cycles before, cleared in reset so that no check looks across it
  logic                   started_r;
  logic                   clear_prev_r;
  logic [    VCODE_W-1:0] droop_prev_r;
  logic                   valley_prev_r;
  logic [SUM_LATENCY-1:0] take_history_r;
  logic                   take;

  assign take = i_current_valid && (drop_count_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r      <= 1'b0;
      clear_prev_r   <= 1'b1;
      droop_prev_r   <= '0;
      valley_prev_r  <= 1'b0;
      take_history_r <= '0;
    end else begin
      started_r      <= 1'b1;
      clear_prev_r   <= i_clear;
      droop_prev_r   <= droop_r;
      valley_prev_r  <= valley_r;
      take_history_r <= {take_history_r[SUM_LATENCY-2:0], take};
    end
  end

  // New droop exactly four cycles after a rail current that is taken
  a_droop_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && !clear_prev_r && (droop_r != droop_prev_r) |-> take_history_r[SUM_LATENCY-1]);

  // No droop while the currents of the run before are dropped
  a_droop_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop_count_r != '0) |-> (droop_r == '0));

  // The valley flag moves with the droop of the same current, and is clear until one is taken
  a_valley_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && !clear_prev_r && (valley_r != valley_prev_r) |-> take_history_r[SUM_LATENCY-1]);

  a_valley_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop_count_r != '0) |-> !valley_r);
`endif

endmodule
