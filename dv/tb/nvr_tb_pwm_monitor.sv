// Port checks on one phase that hold in every mode: encoding, enable, dead time, pulses per period
module nvr_tb_pwm_monitor #(
  parameter int PHASE = 0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_high,
  input  logic i_low,
  input  logic i_stage_en,
  input  int   i_dead_time,
  input  int   i_period_min,
  input  int   i_min_rise_gap,
  input  int   i_max_rise_gap,
  output int   o_errors,
  output int   o_pulses
);

  int errors = 0;
  int pulses = 0;
  longint cycle = 0;

  logic high_q = 1'b0;
  logic low_q = 1'b0;
  longint high_rise = -1;
  longint high_fall = -1;
  longint low_fall = -1;

  // Shortest period that may hold since the rise before the last one
  int period_floor = 0;
  int period_floor_last = 0;

  assign o_errors = errors;
  assign o_pulses = pulses;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR pwm phase %0d cycle %0d: %s", PHASE, cycle, message);
  endfunction

  // A period is at least P - P/4 long and its rise comes no later than its middle, so rises of
  // two periods in a row are at least half of that apart. Two rises closer than this lie in one
  // period.
  function automatic int one_period_gap(input int period);
    return (period - (period >> 2)) / 2 - 1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle = 0;
      high_q = 1'b0;
      low_q = 1'b0;
      high_rise = -1;
      high_fall = -1;
      low_fall = -1;
      period_floor = 0;
      period_floor_last = 0;
    end else begin

      // Encoding and enable
      if (i_high && i_low) fail("high and low together");
      if ((i_high || i_low) && !i_stage_en) fail("drive with the stage enable low");

      if (period_floor == 0 || i_period_min < period_floor) period_floor = i_period_min;

      // Tracking restarts whenever the stage is disabled
      if (!i_stage_en) begin
        high_rise = -1;
        high_fall = -1;
      end

      // Rising edge of high
      if (i_high && !high_q) begin
        int floor_now;
        if (low_fall >= 0 && low_fall >= high_fall && int'(cycle - low_fall) < i_dead_time)
          fail($sformatf("dead time low to high %0d, at least %0d", int'(cycle - low_fall), i_dead_time));
        floor_now = period_floor_last < period_floor && period_floor_last > 0 ? period_floor_last : period_floor;
        if (high_rise >= 0 && int'(cycle - high_rise) <= one_period_gap(floor_now))
          fail($sformatf("two pulses %0d cycles apart in one period of at least %0d", int'(cycle - high_rise),
                         floor_now - (floor_now >> 2)));
        if (high_rise >= 0 && i_min_rise_gap > 0 && int'(cycle - high_rise) < i_min_rise_gap)
          fail($sformatf("rising edges %0d apart, below %0d", int'(cycle - high_rise), i_min_rise_gap));
        if (high_rise >= 0 && i_max_rise_gap > 0 && int'(cycle - high_rise) > i_max_rise_gap)
          fail($sformatf("rising edges %0d apart, above %0d", int'(cycle - high_rise), i_max_rise_gap));
        high_rise = cycle;
        period_floor_last = period_floor;
        period_floor = i_period_min;
      end

      // Falling edge of high
      if (!i_high && high_q) begin
        pulses++;
        high_fall = cycle;
      end

      // Low side
      if (i_low && !low_q && high_fall >= 0 && high_fall >= low_fall && int'(cycle - high_fall) < i_dead_time)
        fail($sformatf("dead time high to low %0d, at least %0d", int'(cycle - high_fall), i_dead_time));
      if (!i_low && low_q) low_fall = cycle;

      high_q = i_high;
      low_q = i_low;
      cycle++;
    end
  end

endmodule
