// Port monitors, included in nvr_dpc_tb

int monitor_errors = 0;
logic monitor_live = 1'b0;

function automatic void monitor_fail(input string message);
  monitor_errors++;
  if (monitor_errors <= 40) $display("ERROR monitor: %s (cycle %0d)", message, cycle);
endfunction

// Results per domain, printed at the end of every test
int monitor_responses[NUM_DOMAINS];
int monitor_max_gap[NUM_DOMAINS];
int monitor_max_skip_gap[NUM_DOMAINS];
int monitor_rises[NUM_DOMAINS];
longint monitor_stretch_cycles[NUM_DOMAINS];
longint monitor_worst_spread[NUM_DOMAINS];
logic monitor_hold[NUM_DOMAINS];
int monitor_entries[NUM_DOMAINS];
int monitor_skips[NUM_DOMAINS];
int monitor_publishes = 0;

// E(k) of the last 4096 cycles and the enabled edges counted since the last reset edge
localparam int RING = 4096;
logic enable_ring[NUM_DOMAINS][RING];
longint edges_ring[NUM_DOMAINS][RING];
longint enable_known = -1;

function automatic logic enable_at(input int domain, input longint k);
  check(k <= enable_known && k > enable_known - RING, $sformatf("E(%0d) asked for outside the record", k));
  return enable_ring[domain][int'(k % RING)];
endfunction

// EDGES as a read whose first access cycle is the given one should return it
function automatic longint edges_before(input int domain, input longint first_access);
  return edges_ring[domain][int'((first_access - 1) % RING)];
endfunction

initial begin
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    monitor_responses[d] = 0;
    monitor_max_gap[d] = 0;
    monitor_max_skip_gap[d] = 0;
    monitor_rises[d] = 0;
    monitor_stretch_cycles[d] = 0;
    monitor_worst_spread[d] = 0;
    monitor_hold[d] = 1'b0;
    monitor_entries[d] = 0;
    monitor_skips[d] = 0;
  end
end

function automatic void monitor_summary();
  for (int d = 0; d < NUM_DOMAINS; d++)
    $display("domain %0d: %0d droop responses at 3 cycles, longest gap %0d cycles, %0d across a skip, %0d ratio rises, spread %0.3f edges over %0d constant-ratio cycles",
             d, monitor_responses[d], monitor_max_gap[d], monitor_max_skip_gap[d], monitor_rises[d],
             real'(monitor_worst_spread[d]) / 65536.0, monitor_stretch_cycles[d]);
endfunction

// Outputs in reset and the window publishes
always @(negedge clk) begin
  if (reset_edge) monitor_live = 1'b1;
  if (monitor_live && reset_edge) begin
    a_reset_outputs :
    assert (!pready && !pslverr && !irq && !droop_alert && trace_ratio_valid == '0 && !trace_window_valid)
    else
      monitor_fail($sformatf("outputs active in reset: ready %b error %b irq %b alert %b ratio %b window %b", pready,
                             pslverr, irq, droop_alert, trace_ratio_valid, trace_window_valid));
  end
  if (monitor_live) begin
    a_prdata_idle :
    assert (pready || prdata == 0)
    else monitor_fail($sformatf("PRDATA 0x%08h while PREADY is low", prdata));
  end
  if (monitor_live && !reset_edge) begin
    logic any_hold;
    any_hold = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) any_hold |= monitor_hold[d];
    a_alert :
    assert (droop_alert == any_hold)
    else monitor_fail($sformatf("o_droop_alert %b, the emergency holds give %b", droop_alert, any_hold));

    while (publish_due.size() > 0 && publish_due[0] < cycle) begin
      monitor_fail($sformatf("window results due in cycle %0d were not published", publish_due[0]));
      void'(publish_due.pop_front());
    end
    if (trace_window_valid) begin
      monitor_publishes++;
      a_publish :
      assert (publish_due.size() > 0 && publish_due[0] == cycle)
      else monitor_fail("window results published 128 cycles after no window end");
      if (publish_due.size() > 0 && publish_due[0] == cycle) void'(publish_due.pop_front());
    end
  end
end

// Domain clock gates switch only with the root clock
for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_gate
  always @(posedge domain_clk[d]) begin
    a_gate_rise :
    assert ($time == rise_time)
    else monitor_fail($sformatf("domain %0d clock rose at %0t, away from a root edge", d, $time));
  end
  always @(negedge domain_clk[d]) begin
    a_gate_fall :
    assert ($time == fall_time)
    else monitor_fail($sformatf("domain %0d clock fell at %0t, away from a falling root edge", d, $time));
  end
end

for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain_monitor
  localparam int FIRST = d * SENSORS_PER_DOMAIN;

  // Port values and active settings of the cycle, sampled at its falling edge
  logic snap_reset;
  logic snap_rst_n;
  logic snap_en;
  logic snap_droop_en;
  int snap_level;
  int snap_hold;
  int snap_step;
  int snap_interval;
  logic snap_mask[SENSORS_PER_DOMAIN];
  int snap_offset[SENSORS_PER_DOMAIN];
  logic snap_valid[SENSORS_PER_DOMAIN];
  int snap_code[SENSORS_PER_DOMAIN];
  logic snap_ratio_valid;
  int snap_ratio;

  always @(negedge clk) begin
    snap_reset = reset_edge;
    snap_rst_n = rst_n;
    snap_en = active_reg(REG_CTRL) [CTRL_EN];
    snap_droop_en = active_reg(REG_CTRL) [CTRL_DROOP_EN];
    snap_level = int'(active_reg(domain_reg(d, DREG_LEVELS)) & 32'hFF);
    snap_hold = int'(active_reg(domain_reg(d, DREG_HOLD)) & 32'hFFFF);
    snap_step = int'(active_reg(REG_RAMP_STEP) & 32'h1FFFF);
    snap_interval = int'(active_reg(REG_RAMP_INTERVAL) & 32'hFFFF);
    for (int k = 0; k < SENSORS_PER_DOMAIN; k++) begin
      logic [31:0] config_word;
      config_word = active_reg(sensor_cfg_reg(FIRST + k));
      snap_mask[k] = config_word[SENSOR_MASK_BIT];
      snap_offset[k] = int'($signed(config_word[7:0]));
      snap_valid[k] = sensor_valid[FIRST+k];
      snap_code[k] = int'(sensor_code[(FIRST+k)*8+:8]);
    end
    snap_ratio_valid = trace_ratio_valid[d];
    snap_ratio = int'(trace_ratio[d*RATIO_W+:RATIO_W]);
  end

  // Events may change only in a cycle that follows an enabled edge of the domain
  logic [NUM_EVENTS-1:0] event_prev;
  logic enable_last = 1'b1;
  always @(negedge clk) begin
    logic [NUM_EVENTS-1:0] now;
    now = events[d*NUM_EVENTS+:NUM_EVENTS];
    if (monitor_live) begin
      a_event_edge :
      assert (now == event_prev || enable_last)
      else monitor_fail($sformatf("domain %0d events changed after a withheld edge", d));
    end
    event_prev = now;
  end

  logic rose = 1'b0;
  always @(posedge domain_clk[d]) rose = 1'b1;

  // Droop state rebuilt from the ports
  logic reg_valid[SENSORS_PER_DOMAIN];
  int reg_code[SENSORS_PER_DOMAIN];
  logic emergency[SENSORS_PER_DOMAIN];
  logic blocked[SENSORS_PER_DOMAIN];
  logic level_prev = 1'b0;
  logic arm = 1'b1;
  logic skip_prev = 1'b0;
  logic hold = 1'b0;
  int hold_count = 0;
  longint last_edge = 0;
  logic skip_in_gap = 1'b0;

  // Constant-ratio stretch and ramp
  int ratio_now = RATIO_ONE;
  longint stretch_start = 0;
  longint stretch_cycles = 0;
  longint stretch_edges = 0;
  longint spread_low = 0;
  longint spread_high = 0;
  logic stretch_failed = 1'b0;
  int stretch_skips = 0;
  int ratio_prev = RATIO_ONE;
  longint last_change = 0;
  logic en_history[2] = '{1'b0, 1'b0};
  int step_history[2] = '{1024, 1024};
  int interval_history[2] = '{64, 64};

  initial begin
    for (int k = 0; k < SENSORS_PER_DOMAIN; k++) begin
      reg_valid[k] = 1'b0;
      reg_code[k] = 255;
      emergency[k] = 1'b0;
      blocked[k] = 1'b1;
    end
  end

  // Cycle k is judged 1 ps after edge k + 1, when the domain clock shows E(k)
  always @(posedge clk) begin
    logic enable;
    longint k;
    #1;
    enable = rose;
    rose = 1'b0;
    k = cycle - 1;
    enable_last = enable;
    enable_ring[d][int'(k%RING)] = enable;
    edges_ring[d][int'(k%RING)] = !snap_rst_n ? 0 : (snap_reset ? 0 : edges_ring[d][int'((k+RING-1)%RING)]) + enable;
    if (d == 0) enable_known = k;

    if (snap_reset) begin
      if (monitor_live) begin
        a_gate_open :
        assert (enable)
        else monitor_fail($sformatf("domain %0d gate closed in reset", d));
      end
      for (int s = 0; s < SENSORS_PER_DOMAIN; s++) begin
        reg_valid[s] = 1'b0;
        emergency[s] = 1'b0;
        blocked[s] = 1'b1;
      end
      level_prev = 1'b0;
      arm = 1'b1;
      skip_prev = 1'b0;
      hold = 1'b0;
      last_edge = k;
      skip_in_gap = 1'b0;
      ratio_now = RATIO_ONE;
      ratio_prev = RATIO_ONE;
      last_change = k;
      stretch_start = k + 1;
      en_history = '{1'b0, 1'b0};
    end else if (monitor_live) begin
      logic level;
      logic entry;
      logic skip;

      // Emergency level of cycle k from the codes registered at edge k. A held state is cleared
      // by a cycle in which the DPC was disabled or the sensor masked.
      level = 1'b0;
      for (int s = 0; s < SENSORS_PER_DOMAIN; s++) begin
        if (reg_valid[s])
          emergency[s] = snap_level != 0 && clamp_int(reg_code[s] + snap_offset[s], 0, 255) < snap_level;
        else if (blocked[s]) emergency[s] = 1'b0;
        level |= emergency[s] && !snap_mask[s];
        blocked[s] = !snap_en || snap_mask[s];
      end
      level &= snap_en && snap_droop_en;
      entry = level && !level_prev;
      skip = entry && arm;
      monitor_entries[d] += entry;
      monitor_skips[d] += skip;

      // The skip of cycle k - 1 withholds edge k + 1
      if (skip_prev) begin
        a_droop_response :
        assert (!enable)
        else
          monitor_fail($sformatf("domain %0d: edge %0d enabled, 3 cycles after an emergency code at the port",
                                 d, k + 1));
        monitor_responses[d]++;
      end

      // Floor, 64 cycles between enabled edges or 128 across one skip
      if (enable) begin
        longint gap;
        gap = k - last_edge;
        a_floor :
        assert (gap <= (skip_in_gap ? 128 : 64))
        else
          monitor_fail($sformatf("domain %0d: %0d cycles between enabled edges%s", d, gap,
                                 skip_in_gap ? " across a skip" : ""));
        if (skip_in_gap && gap > monitor_max_skip_gap[d]) monitor_max_skip_gap[d] = int'(gap);
        if (!skip_in_gap && gap > monitor_max_gap[d]) monitor_max_gap[d] = int'(gap);
        last_edge = k;
        skip_in_gap = 1'b0;
      end
      if (skip) skip_in_gap = 1'b1;

      // Ratio trace: a strobe in cycle k shows R(k - 1), which sets E(k)
      if (snap_ratio_valid) begin
        a_ratio_range :
        assert (snap_ratio >= RATIO_FLOOR && snap_ratio <= RATIO_ONE)
        else monitor_fail($sformatf("domain %0d ratio %0d out of range", d, snap_ratio));
        if (snap_ratio > ratio_prev && en_history[1]) begin
          int step;
          int interval;
          step = step_history[1] > 1 ? step_history[1] : 1;
          interval = interval_history[1] > 1 ? interval_history[1] : 1;
          a_recovery :
          assert (snap_ratio - ratio_prev <= step && k - last_change >= interval)
          else
            monitor_fail($sformatf("domain %0d ratio rose from %0d to %0d %0d cycles after its last change, limit %0d per %0d",
                                   d, ratio_prev, snap_ratio, k - last_change, step, interval));
          monitor_rises[d]++;
        end
        ratio_prev = snap_ratio;
        last_change = k;
        ratio_now = snap_ratio;
        stretch_start = k;
      end

      // A disabled cycle loads E = 1 whatever the ratio, so the stretch starts after it
      if (!en_history[0]) stretch_start = k + 1;

      // Enabled edges at a constant ratio differ from L * R / 65536 by less than 1 in any L
      // cycles. A skip in cycle k - 1 withholds E(k) and restarts the accumulator, so a stretch
      // that starts at k still carries it.
      if (k == stretch_start) begin
        stretch_cycles = 0;
        stretch_edges = 0;
        spread_low = 0;
        spread_high = 0;
        stretch_failed = 1'b0;
        stretch_skips = skip_prev;
      end
      if (k >= stretch_start) begin
        longint deviation;
        stretch_cycles++;
        stretch_edges += enable;
        deviation = stretch_edges * RATIO_ONE - stretch_cycles * ratio_now;
        if (deviation < spread_low) spread_low = deviation;
        if (deviation > spread_high) spread_high = deviation;
        if (stretch_skips == 0 && spread_high - spread_low > monitor_worst_spread[d])
          monitor_worst_spread[d] = spread_high - spread_low;
        monitor_stretch_cycles[d]++;
        if (!stretch_failed) begin
          a_spacing :
          assert (spread_high - spread_low < RATIO_ONE + 2 * RATIO_ONE * stretch_skips)
          else begin
            monitor_fail($sformatf("domain %0d: enabled edges over %0d cycles at ratio %0d spread by %0.2f across %0d skips",
                                   d, stretch_cycles, ratio_now, real'(spread_high - spread_low) / 65536.0,
                                   stretch_skips));
            stretch_failed = 1'b1;
          end
        end
      end
      if (skip) stretch_skips++;

      // Emergency hold, which drives the alert
      if (!snap_en) hold = 1'b0;
      else if (level) begin
        hold = 1'b1;
        hold_count = snap_hold;
      end else if (hold && hold_count > 0) hold_count--;
      else hold = 1'b0;

      arm = !snap_en ? 1'b1 : (skip ? 1'b0 : arm || enable);
      level_prev = level;
      skip_prev = skip;
      en_history[1] = en_history[0];
      en_history[0] = snap_en;
      step_history[1] = step_history[0];
      step_history[0] = snap_step;
      interval_history[1] = interval_history[0];
      interval_history[0] = snap_interval;
    end

    // Codes at the port in cycle k are registered at edge k + 1
    for (int s = 0; s < SENSORS_PER_DOMAIN; s++) begin
      reg_valid[s] = snap_valid[s] && snap_rst_n;
      if (snap_valid[s]) reg_code[s] = snap_code[s];
    end
    monitor_hold[d] = hold;
  end
end

// Window energies rebuilt from the ports, with the settings of the cycle after each window end
int energy_count[NUM_DOMAINS][NUM_EVENTS];
logic [NUM_DOMAINS*NUM_EVENTS-1:0] energy_events;
logic energy_counting = 1'b0;
logic energy_end = 1'b0;
logic energy_reset = 1'b0;
longint sample_voltage[NUM_RAILS];
longint sample_current[NUM_RAILS];
longint rail_power[NUM_RAILS];
longint rail_energy[NUM_RAILS];
longint energy_due[$];
longint energy_estimate[$];
longint energy_measured[$];
int energy_checked = 0;

// (U * TELEM_SCALE) >> 20 with U up to 40 bits, so the product needs 56
function automatic longint scaled_energy(input longint energy, input longint scale);
  logic [63:0] product;
  product = 64'(energy) * 64'(scale);
  return longint'(product >> 20);
endfunction

function automatic longint saturate32(input longint value);
  return value > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : value;
endfunction

always @(negedge clk) begin
  energy_events = events;
  energy_counting = window_timer >= 0;
  energy_end = window_end_q;
  energy_reset = reset_edge;
  if (reset_edge) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      sample_voltage[r] = 0;
      sample_current[r] = 0;
    end
    energy_due.delete();
    energy_estimate.delete();
    energy_measured.delete();
  end else if (rst_n && telem_valid && int'(telem_rail) < NUM_RAILS) begin
    sample_voltage[telem_rail] = telem_voltage;
    sample_current[telem_rail] = telem_current;
  end
  for (int r = 0; r < NUM_RAILS; r++) rail_power[r] = sample_voltage[r] * sample_current[r];

  if (monitor_live && trace_window_valid && energy_due.size() > 0 && energy_due[0] == cycle) begin
    a_estimate :
    assert (trace_window_estimate == energy_estimate[0] && trace_window_measured == energy_measured[0])
    else
      monitor_fail($sformatf("window energies %0d and %0d published, the ports and weights give %0d and %0d",
                             trace_window_estimate, trace_window_measured, energy_estimate[0],
                             energy_measured[0]));
    energy_checked++;
  end
  while (energy_due.size() > 0 && energy_due[0] <= cycle) begin
    void'(energy_due.pop_front());
    void'(energy_estimate.pop_front());
    void'(energy_measured.pop_front());
  end
end

// Counts of cycle k once E(k) is in the ring
always @(posedge clk) begin
  longint k;
  #2;
  k = cycle - 1;
  if (energy_reset || !energy_counting) begin
    for (int d = 0; d < NUM_DOMAINS; d++) for (int e = 0; e < NUM_EVENTS; e++) energy_count[d][e] = 0;
    for (int r = 0; r < NUM_RAILS; r++) rail_energy[r] = 0;
  end else if (monitor_live) begin
    for (int r = 0; r < NUM_RAILS; r++) rail_energy[r] += rail_power[r];
    for (int d = 0; d < NUM_DOMAINS; d++)
      for (int e = 0; e < NUM_EVENTS; e++)
        if (enable_ring[d][int'(k%RING)] && energy_events[d*NUM_EVENTS+e] && energy_count[d][e] < 65535)
          energy_count[d][e]++;
    if (energy_end) begin
      if (dpc_enabled()) begin
        longint estimate;
        longint measured;
        estimate = 0;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          for (int e = 0; e < NUM_EVENTS; e++)
            estimate += longint'(active_reg(weight_reg(d, e)) & 32'hFFFF) * energy_count[d][e];
          estimate += longint'(active_reg(domain_reg(d, DREG_LEAKAGE)));
        end
        measured = 0;
        for (int r = 0; r < NUM_RAILS; r++)
          measured += scaled_energy(rail_energy[r], active_reg(REG_TELEM_SCALE) & 32'hFFFF);
        energy_due.push_back(k + 129);
        energy_estimate.push_back(saturate32(estimate));
        energy_measured.push_back(saturate32(measured));
      end
      for (int d = 0; d < NUM_DOMAINS; d++) for (int e = 0; e < NUM_EVENTS; e++) energy_count[d][e] = 0;
      for (int r = 0; r < NUM_RAILS; r++) rail_energy[r] = 0;
    end
  end
end
