// Port checks on one phase: encoding, enable, dead time, pulses per period
module nvr_tb_pwm_monitor #(
  parameter int PHASE = 0
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_high,
  input  logic        i_low,
  input  logic        i_stage_en,
  input  int          i_dead_time,
  input  int          i_period_min,
  input  int          i_period_max,
  input  int          i_min_rise_gap,
  input  int          i_max_rise_gap,
  input  logic        i_add_shed,
  input  logic        i_duty_valid,
  input  logic [15:0] i_duty,
  input  int          i_min_on,
  input  int          i_min_off,
  input  int          i_skip,
  input  int          i_trim_bound,
  input  int          i_wake,
  output int          o_errors,
  output int          o_pulses
);

  // Counts of slack on every bound of the add and shed rule. It covers the two-count shortening
  // next to a re-interleaving period and the few cycles a duty takes to reach the modulator.
  localparam int SLACK = 4;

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

  // Add and shed rule: earliest and latest start of the next period, and the duties in force
  logic anchored = 1'b0;
  logic add_shed_q = 1'b0;
  longint next_earliest = 0;
  longint next_latest = 0;
  logic [15:0] duty_now = '0;
  logic [15:0] duty_before = '0;
  longint duty_changed = -1;
  logic [15:0] duty_lowest = '0;

  // Missing pulse waiting for the rail's next duty
  logic missing_open = 1'b0;
  longint missing_cycle = 0;
  string missing_text = "";
  logic halted = 1'b0;

  assign o_errors = errors + int'(missing_open);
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

  // Whole counts of the on-time of a duty, before share trim, dither and limits
  function automatic int counts_of(input logic [15:0] duty, input int period);
    return int'((longint'(duty) * longint'(period)) >>> 16);
  endfunction

  function automatic int shortest_period();
    return i_period_min - (i_period_min >> 2);
  endfunction

  function automatic int longest_period();
    return i_period_max + (i_period_max >> 2);
  endfunction

  // A rail in soft start or run hands out a duty for every sample, so even with one sample per
  // period it is never silent this long. A faulted rail (crowbar, hiccup, latched) gives none.
  function automatic int quiet_limit();
    return longest_period() + 64;
  endfunction

  // Narrowest pulse a period can have with the duties seen, or below SKIP when it may be skipped
  function automatic int narrowest(input logic [15:0] duty);
    return counts_of(duty, i_period_min) - (i_trim_bound >> 4) - 1;
  endfunction

  // A width below SKIP skips, and one from SKIP up to MIN_ON gets a MIN_ON pulse only when the
  // phase's light-load count has built up, so any period below either bound may have no pulse
  function automatic int pulse_bound();
    return i_skip > i_min_on ? i_skip : i_min_on;
  endfunction

  // Latest rise inside a period: the longest half period less half of the narrowest pulse
  function automatic int latest_rise(input logic [15:0] duty);
    int width;
    width = narrowest(duty);
    if (width < i_min_on) width = i_min_on;
    return (longest_period() >> 1) - width / 2 + SLACK;
  endfunction

  // Earliest rise inside a period: the shortest half period less half of the widest pulse, and
  // never before the low side has had DEAD cycles to turn off
  function automatic int earliest_rise(input logic [15:0] duty);
    int width;
    int rise;
    width = counts_of(duty, i_period_max) + (i_trim_bound >> 4) + 2;
    if (width < i_min_on) width = i_min_on;
    rise = (shortest_period() >> 1) - (width + 1) / 2;
    if (rise < i_dead_time + 1) rise = i_dead_time + 1;
    return rise - SLACK;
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
      anchored = 1'b0;
      add_shed_q = 1'b0;
      duty_now = '0;
      duty_before = '0;
      duty_changed = -1;
      duty_lowest = '0;
      if (missing_open) fail({missing_text, ", undecided at reset"});
      missing_open = 1'b0;
      halted = 1'b0;
    end else begin

      // Encoding and enable
      if (i_high && i_low) fail("high and low together");
      if ((i_high || i_low) && !i_stage_en) fail("drive with the stage enable low");

      if (period_floor == 0 || i_period_min < period_floor) period_floor = i_period_min;

      // Duty of the rail as handed to the modulators
      if (i_duty_valid) begin
        duty_before = duty_now;
        duty_now = i_duty;
        duty_changed = cycle;
        if (i_duty < duty_lowest) duty_lowest = i_duty;
      end

      // Tracking restarts whenever the stage is disabled
      if (!i_stage_en) begin
        high_rise = -1;
        high_fall = -1;
      end

      // Open missing pulse. A duty or a rise shows the rail still regulating, so the pulse was
      // lost. A rail that stays silent has left soft start or run, and the model judges that fault.
      if (missing_open) begin
        if ((i_duty_valid && cycle > missing_cycle) || (i_high && !high_q)) begin
          fail(missing_text);
          missing_open = 1'b0;
          halted = 1'b0;
        end else if (cycle - missing_cycle > longint'(quiet_limit())) begin
          $display("NOTE pwm phase %0d cycle %0d: %s, not counted because the rail gave no duty for %0d cycles",
                   PHASE, cycle, missing_text, quiet_limit());
          missing_open = 1'b0;
        end
      end

      // Halted by a fault until the enable falls or the rail hands out duties again
      if (halted && !missing_open && (!i_add_shed || !i_stage_en || i_duty_valid)) halted = 1'b0;

      // Add and shed rule starts on an enable rise, or when it is switched on. A waking phase
      // waits WAKE * 16 cycles and then up to a period for its slot.
      if (!i_add_shed || !i_stage_en) begin
        anchored = 1'b0;
      end else if (!anchored && !halted) begin
        anchored = 1'b1;
        next_earliest = add_shed_q ? cycle : cycle - 2 * longest_period();
        next_latest = cycle + i_wake + i_period_max + SLACK;
        duty_lowest = duty_now;
      end
      add_shed_q = i_add_shed;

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

        // This period started between start_earliest and start_latest. If it cannot have started
        // after the earliest start of the period that follows the last pulse, both pulses lie in
        // one period.
        if (anchored) begin
          logic [15:0] widest;
          longint start_earliest;
          longint start_latest;
          widest = (duty_changed >= 0 && cycle - duty_changed <= SLACK && duty_before > duty_now) ? duty_before : duty_now;
          start_latest = cycle - earliest_rise(widest);
          start_earliest = cycle - latest_rise(duty_lowest);

          // A rise held back by MIN_OFF can lie late in its period
          if (high_fall >= 0 && cycle - high_fall <= longint'(i_min_off + SLACK) && start_earliest > next_earliest)
            start_earliest = next_earliest;
          if (start_latest < next_earliest - SLACK)
            fail($sformatf("double pulse: rise %0d cycles after the last one, inside the period that had it",
                           high_rise >= 0 ? int'(cycle - high_rise) : -1));
          next_earliest = start_earliest + shortest_period();
          next_latest = start_latest + longest_period();
          duty_lowest = duty_now;
        end
        high_rise = cycle;
        period_floor_last = period_floor;
        period_floor = i_period_min;
      end

      // Missing pulse: the next period has started and passed its latest rise. Only a period
      // whose width may be below SKIP or MIN_ON can end without a pulse, and then the one after it
      // is due.
      if (anchored && !(i_high && !high_q) && cycle > next_latest + latest_rise(duty_lowest)) begin
        if (narrowest(duty_lowest) < pulse_bound()) begin
          next_earliest += shortest_period();
          next_latest += longest_period();
          duty_lowest = duty_now;
        end else begin
          missing_open = 1'b1;
          missing_cycle = cycle;
          missing_text = $sformatf("missing pulse: no rise in the period that started by cycle %0d, narrowest pulse %0d, SKIP %0d, MIN_ON %0d",
                                   next_latest, narrowest(duty_lowest), i_skip, i_min_on);
          anchored = 1'b0;
          halted = 1'b1;
        end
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

  final if (missing_open) $display("ERROR pwm phase %0d: %s, undecided at the end of the test", PHASE, missing_text);

endmodule
