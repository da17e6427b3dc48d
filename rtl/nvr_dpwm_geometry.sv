// Width limit and edge-counter start values of a period of length L
module nvr_dpwm_geometry
  import nvr_pkg::*;
(
    input  logic        [PERIOD_W-1:0] i_length,
    input  logic        [TIMING_W-1:0] i_min_off,
    input  logic        [  DEAD_W-1:0] i_dead_time,
    output logic        [PERIOD_W-1:0] o_limit,
    output logic signed [PERIOD_W+1:0] o_rise_start,
    output logic signed [PERIOD_W+1:0] o_fall_start
);

  localparam int POS_W = PERIOD_W + 2;

  logic        [PERIOD_W:0] half_twice;
  logic signed [ POS_W-1:0] limit_off;
  logic signed [ POS_W-1:0] limit_dead;
  logic signed [ POS_W-1:0] limit_min;

  // The rise must leave room for the low side to turn off inside the period, so the width is
  // also held to 2 * (h - DEAD - 1).
  always_comb begin
    half_twice = {1'b0, i_length[PERIOD_W-1:1], 1'b0};
    limit_off = $signed({2'b0, i_length}) - $signed({{(POS_W - TIMING_W) {1'b0}}, i_min_off});
    limit_dead = $signed({1'b0, half_twice}) -
        $signed({{(POS_W - DEAD_W - 1) {1'b0}}, i_dead_time, 1'b0}) - POS_W'(2);
    limit_min = (limit_off < limit_dead) ? limit_off : limit_dead;
    if (limit_min < 0) begin
      limit_min = '0;
    end
  end

  assign o_limit      = limit_min[PERIOD_W-1:0];
  assign o_rise_start = limit_dead - POS_W'(1);
  assign o_fall_start = POS_W'(3) - $signed({1'b0, half_twice});

endmodule
