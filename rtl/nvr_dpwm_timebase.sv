// Rail master counter and period boundary
module nvr_dpwm_timebase
  import nvr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  rail_state_e                i_rail_state,
    input  logic        [PERIOD_W-1:0] i_period,
    output logic                       o_counting,
    output logic                       o_counting_nxt,
    output logic        [PERIOD_W-1:0] o_count,
    output logic        [PERIOD_W-1:0] o_count_nxt,
    output logic                       o_boundary
);

  logic                counting_r;
  logic                counting_nxt;
  logic [PERIOD_W-1:0] count_r;
  logic [PERIOD_W-1:0] count_nxt;
  logic [PERIOD_W-1:0] count_last_r;
  logic                boundary_r;
  logic                boundary_nxt;

  // The counter moves in every cycle the rail is not off, so it reads 1 in the second such cycle.
  // The first count 0 after the rail leaves off is not a boundary, because no period ended there.
  assign counting_nxt = (i_rail_state != RAIL_OFF);

  // A commit that shortens P lands in the cycle after a boundary, so the wrap compare is >=
  always_comb begin
    count_nxt = '0;
    if (counting_nxt && (count_r < count_last_r)) begin
      count_nxt = count_r + 1'b1;
    end
  end

  assign boundary_nxt = counting_nxt && (count_r >= count_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r   <= 1'b0;
      count_r      <= '0;
      count_last_r <= PERIOD_W'(PERIOD_RESET - 1);
      boundary_r   <= 1'b0;
    end else begin
      counting_r   <= counting_nxt;
      count_r      <= count_nxt;
      count_last_r <= i_period - 1'b1;
      boundary_r   <= boundary_nxt;
    end
  end

  assign o_counting     = counting_r;
  assign o_counting_nxt = counting_nxt;
  assign o_count        = count_r;
  assign o_count_nxt    = count_nxt;

  // The registered boundary was decided with the state of the cycle before, so a wrap can land in
  // the first cycle of an off rail. We mask it with the present state, because no use of the
  // boundary may see one in an off cycle.
  assign o_boundary     = boundary_r && counting_nxt;

`ifndef SYNTHESIS
  // Boundary only at count 0
  a_boundary_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_boundary |-> count_r == '0);

  // Counter held at 0 while the rail is off
  a_off_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !counting_r |-> count_r == '0);
`endif

endmodule
