// Port checks on one phase: encoding, dead time, minimum times, pulses per period and width
module nvr_tb_pwm_monitor #(
  parameter int PHASE = 0
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_high,
  input  logic        i_low,
  input  logic        i_stage_en,
  input  logic        i_phase_start,
  input  logic        i_phase_skipped,
  input  logic        i_exempt,
  input  logic        i_duty_valid,
  input  logic [15:0] i_duty,
  input  int          i_period,
  input  int          i_dead_time,
  input  int          i_min_on,
  input  int          i_min_off,
  input  int          i_skip,
  input  int          i_trim_bound,
  input  logic        i_check_missing,
  input  logic        i_check_width,
  input  int          i_min_rise_gap,
  input  int          i_max_rise_gap,
  output int          o_errors,
  output int          o_pulses
);

  int errors = 0;
  int pulses = 0;
  int last_width = 0;
  longint cycle = 0;

  logic high_q = 1'b0;
  logic low_q = 1'b0;
  longint high_rise = -1;
  longint high_fall = -1;
  longint low_rise = -1;
  longint low_fall = -1;
  int rises_in_period = 0;
  logic exempt_in_pulse = 1'b0;
  logic exempt_since_fall = 1'b0;
  logic started = 1'b0;
  int period_latched = 0;
  longint period_start = 0;
  int period_seen = 0;
  int period_before = 0;
  int period_after = 0;
  longint period_changed = -100;
  int duty_min = 0;
  int duty_max = 0;
  int duty_now = 0;

  // A period that starts within a few cycles of a period commit may run either length
  function automatic logic width_fits(input int period);
    int low_limit;
    int high_limit;
    low_limit = (duty_min * period) / 65536 - 2 - i_trim_bound;
    high_limit = (duty_max * period + 65535) / 65536 + 2 + i_trim_bound;
    if (low_limit < i_min_on) low_limit = i_min_on;
    if (high_limit < i_min_on) high_limit = i_min_on;
    if (high_limit > period - i_min_off) high_limit = period - i_min_off;
    return last_width >= low_limit && last_width <= high_limit;
  endfunction

  assign o_errors = errors;
  assign o_pulses = pulses;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR pwm phase %0d cycle %0d: %s", PHASE, cycle, message);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle = 0;
      high_q = 1'b0;
      low_q = 1'b0;
      high_rise = -1;
      high_fall = -1;
      low_rise = -1;
      low_fall = -1;
      rises_in_period = 0;
      started = 1'b0;
      exempt_in_pulse = 1'b0;
      exempt_since_fall = 1'b0;
    end else begin

      // Encoding
      if (i_high && i_low) fail("high and low together");
      if ((i_high || i_low) && !i_stage_en) fail("drive with the stage enable low");

      if (i_duty_valid) begin
        duty_now = int'(i_duty);
        if (duty_now < duty_min) duty_min = duty_now;
        if (duty_now > duty_max) duty_max = duty_now;
      end
      if (i_exempt) begin
        exempt_in_pulse = 1'b1;
        exempt_since_fall = 1'b1;
      end

      // Pulses per period
      if (!i_stage_en) begin
        started = 1'b0;
        high_rise = -1;
        high_fall = -1;
      end
      if (i_phase_start) begin
        if (started) begin
          if (rises_in_period > 1) fail($sformatf("%0d pulses in one period", rises_in_period));
          if (i_check_missing && !i_exempt && rises_in_period == 0 && !i_phase_skipped) fail("period without a pulse and not marked skipped");
          if (i_check_missing && !i_exempt && rises_in_period == 0 && i_phase_skipped && duty_min * i_period / 65536 >= i_skip + 2)
            fail("period skipped with the duty above the skip threshold");
        end
        started = 1'b1;
        rises_in_period = 0;
        period_latched = i_period;
        period_start = cycle;
        duty_min = duty_now;
        duty_max = duty_now;
      end

      // Rising edge of high
      if (i_high && !high_q) begin
        if (low_fall >= 0 && low_fall >= high_fall) begin
          int gap;
          gap = int'(cycle - low_fall);
          if (gap < i_dead_time) fail($sformatf("dead time low to high %0d, expected %0d", gap, i_dead_time));
          if (!i_exempt && gap != i_dead_time && gap < i_min_off)
            fail($sformatf("dead time low to high %0d, expected exactly %0d", gap, i_dead_time));
        end
        if (high_fall >= 0 && !exempt_since_fall && int'(cycle - high_fall) < i_min_off)
          fail($sformatf("off time %0d below MIN_OFF %0d", int'(cycle - high_fall), i_min_off));
        if (high_rise >= 0 && i_min_rise_gap > 0 && int'(cycle - high_rise) < i_min_rise_gap)
          fail($sformatf("rising edges %0d apart, below %0d", int'(cycle - high_rise), i_min_rise_gap));
        if (high_rise >= 0 && i_max_rise_gap > 0 && int'(cycle - high_rise) > i_max_rise_gap)
          fail($sformatf("rising edges %0d apart, above %0d", int'(cycle - high_rise), i_max_rise_gap));
        high_rise = cycle;
        rises_in_period++;
        exempt_in_pulse = i_exempt;
      end

      // Falling edge of high
      if (!i_high && high_q) begin
        last_width = int'(cycle - high_rise);
        pulses++;
        if (!exempt_in_pulse && !i_exempt && last_width < i_min_on)
          fail($sformatf("on time %0d below MIN_ON %0d", last_width, i_min_on));
        if (i_check_width && started && !exempt_in_pulse && !i_exempt) begin
          logic near_change;
          near_change = (period_changed - period_start <= 4) && (period_start - period_changed <= 4);
          if (!width_fits(period_latched) && !(near_change && (width_fits(period_before) || width_fits(period_after))))
            fail($sformatf("pulse width %0d does not fit duties %0d..%0d in a period of %0d", last_width, duty_min,
                           duty_max, period_latched));
        end
        high_fall = cycle;
        exempt_since_fall = i_exempt;
      end

      // Low side edges
      if (i_low && !low_q) begin
        if (high_fall >= 0 && high_fall >= low_fall) begin
          int gap;
          gap = int'(cycle - high_fall);
          if (gap < i_dead_time) fail($sformatf("dead time high to low %0d, expected %0d", gap, i_dead_time));
          if (!i_exempt && gap != i_dead_time && gap < i_min_off)
            fail($sformatf("dead time high to low %0d, expected exactly %0d", gap, i_dead_time));
        end
        low_rise = cycle;
      end
      if (!i_low && low_q) low_fall = cycle;

      if (i_period != period_seen) begin
        period_before = period_seen;
        period_after = i_period;
        period_changed = cycle;
      end
      period_seen = i_period;

      high_q = i_high;
      low_q = i_low;
      cycle++;
    end
  end

endmodule
