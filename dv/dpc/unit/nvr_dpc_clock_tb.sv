// nvr_dpc_clock unit testbench, random ceilings, entries and settings against a behavioral reference
`timescale 1ps / 1ps

module nvr_dpc_clock_tb
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter int CYCLES = 300000
) ();

  localparam int ONE = 65536;
  localparam int FLOOR = 1024;
  localparam int GAP_LIMIT = 63;
  localparam int SKIP_GAP_LIMIT = 127;
  localparam int HALF_PERIOD = 833;
  localparam int REPORT_LIMIT = 40;

  // Stimulus modes of a random segment
  localparam int MODE_DROOP = 0;
  localparam int MODE_WILD = 1;
  localparam int MODE_QUIET = 2;

  logic                                        clk = 1'b0;
  logic                                        rst_n;
  logic                                        enable;
  logic [        NUM_DOMAINS-1:0][RATIO_W-1:0] sw_ratio;
  logic [        NUM_DOMAINS-1:0][RATIO_W-1:0] emerg_ratio;
  logic [        NUM_DOMAINS-1:0][RATIO_W-1:0] warn_ratio;
  logic [            RATIO_W-1:0]              ramp_step;
  logic [    RAMP_INTERVAL_W-1:0]              ramp_interval;
  logic [            RATIO_W-1:0]              throttle_ratio;
  logic [            RATIO_W-1:0]              peak_ratio;
  logic [            RATIO_W-1:0]              cap_ratio;
  logic [        NUM_DOMAINS-1:0]              emerg_held;
  logic [        NUM_DOMAINS-1:0]              warn_held;
  logic [        NUM_DOMAINS-1:0][RATIO_W-1:0] safe_ceiling;
  logic                                        throttle_active;
  logic                                        peak_active;
  logic [        NUM_DOMAINS-1:0]              emerg_entry;
  logic [        NUM_DOMAINS-1:0]              domain_clk;
  logic [        NUM_DOMAINS-1:0]              edge_enable;
  logic [        NUM_DOMAINS-1:0][RATIO_W-1:0] ratio;
  logic [        NUM_DOMAINS-1:0][ WIDE_W-1:0] edges;
  logic [        NUM_DOMAINS-1:0]              trace_valid;
  logic [NUM_DOMAINS*RATIO_W-1:0]              trace_ratio;

  nvr_dpc_clock #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable),
      .i_sw_ratio         (sw_ratio),
      .i_emerg_ratio      (emerg_ratio),
      .i_warn_ratio       (warn_ratio),
      .i_ramp_step        (ramp_step),
      .i_ramp_interval    (ramp_interval),
      .i_throttle_ratio   (throttle_ratio),
      .i_peak_ratio       (peak_ratio),
      .i_cap_ratio        (cap_ratio),
      .i_emerg_held       (emerg_held),
      .i_warn_held        (warn_held),
      .i_safe_ceiling     (safe_ceiling),
      .i_throttle_active  (throttle_active),
      .i_peak_active      (peak_active),
      .i_emerg_entry      (emerg_entry),
      .o_domain_clk       (domain_clk),
      .o_edge_enable      (edge_enable),
      .o_ratio            (ratio),
      .o_edges            (edges),
      .o_trace_ratio_valid(trace_valid),
      .o_trace_ratio      (trace_ratio)
  );

  always #(HALF_PERIOD) clk = !clk;

  // Rising edges of every gated clock
  int gated_edges[NUM_DOMAINS];
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_gated
    initial gated_edges[d] = 0;
    always @(posedge domain_clk[d]) gated_edges[d]++;
  end

  // Reference state of each domain, as the specification states the rules
  int target[NUM_DOMAINS];
  int emergency[NUM_DOMAINS];
  int effective[NUM_DOMAINS];
  int accumulator[NUM_DOMAINS];
  bit enabled_edge[NUM_DOMAINS];
  bit override[NUM_DOMAINS];
  bit armed[NUM_DOMAINS];
  int ramp_count[NUM_DOMAINS];
  longint unsigned edge_total[NUM_DOMAINS];
  bit trace_seen[NUM_DOMAINS];
  int trace_value[NUM_DOMAINS];
  int trace_copy[NUM_DOMAINS];
  bit skipped[NUM_DOMAINS];

  // Bound trackers, read from the outputs
  int zero_run[NUM_DOMAINS];
  bit skip_in_run[NUM_DOMAINS];
  int since_rise[NUM_DOMAINS];
  int last_ratio[NUM_DOMAINS];
  int last_gated[NUM_DOMAINS];
  int longest_run;
  int longest_skip_run;
  int rises;
  int skips;

  // Droop emulation for the realistic mode
  bit level[NUM_DOMAINS];
  bit level_previous[NUM_DOMAINS];
  int emerg_hold_count[NUM_DOMAINS];
  bit warn_level[NUM_DOMAINS];
  int warn_hold_count[NUM_DOMAINS];
  int hold_time;
  int mode;
  int entry_permille;
  int change_permille;

  int passed;
  int failed;
  longint cycle = 0;
  bit reference_ready = 1'b0;

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // A ratio register above 65536 acts as 65536
  function automatic int effect(int value);
    return min2(value, ONE);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Ratio settings, biased toward the floor, the top and out-of-range values
  function automatic int random_ratio();
    case ($urandom % 8)
      0: return ONE;
      1: return random_range(0, 2048);
      2: return random_range(ONE, 131071);
      3: return random_range(1024, 4096);
      default: return random_range(0, ONE);
    endcase
  endfunction

  task automatic fail(input string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("MISMATCH @%0d %s", cycle, message);
  endtask

  task automatic check(input bit ok, input string message);
    if (ok) passed++;
    else fail(message);
  endtask

  // One edge of the reference, from the state and inputs of the cycle that ends there
  task automatic reference_edge();
    int ceiling;
    int step;
    int interval;
    int sum;
    bit entry;
    bit skip;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      skipped[d] = 1'b0;
      if (!rst_n) begin
        target[d] = ONE;
        emergency[d] = ONE;
        effective[d] = ONE;
        accumulator[d] = 0;
        enabled_edge[d] = 1'b1;
        override[d] = 1'b0;
        armed[d] = 1'b1;
        ramp_count[d] = 0;
        edge_total[d] = 0;
        trace_seen[d] = 1'b0;
        trace_value[d] = 0;
        trace_copy[d] = ONE;
        continue;
      end

      ceiling = effect(sw_ratio[d]);
      ceiling = min2(ceiling, effect(cap_ratio));
      if (emerg_held[d]) ceiling = min2(ceiling, effect(emerg_ratio[d]));
      if (warn_held[d]) ceiling = min2(ceiling, effect(warn_ratio[d]));
      ceiling = min2(ceiling, effect(safe_ceiling[d]));
      if (throttle_active) ceiling = min2(ceiling, effect(throttle_ratio));
      if (peak_active) ceiling = min2(ceiling, effect(peak_ratio));

      edge_total[d] += 64'(enabled_edge[d]);
      trace_seen[d]  = effective[d] != trace_copy[d];
      trace_value[d] = effective[d];
      trace_copy[d]  = effective[d];

      if (!enable) begin
        enabled_edge[d] = 1'b1;
        accumulator[d] = 0;
        effective[d] = ONE;
        override[d] = 1'b0;
        armed[d] = 1'b1;
        ramp_count[d] = 0;
      end else begin
        entry = emerg_entry[d];
        skip = entry && armed[d];
        skipped[d] = skip;
        if (skip) begin
          enabled_edge[d] = 1'b0;
          accumulator[d] = 0;
          armed[d] = 1'b0;
        end else begin
          sum = accumulator[d] + effective[d];
          armed[d] = armed[d] || enabled_edge[d];
          enabled_edge[d] = sum >= ONE;
          accumulator[d] = sum % ONE;
        end

        step = max2(int'(ramp_step), 1);
        interval = max2(int'(ramp_interval), 1);
        if (entry) begin
          effective[d]  = min2(effective[d], emergency[d]);
          ramp_count[d] = 0;
        end else if (override[d]) begin
          effective[d]  = min2(effective[d], target[d]);
          ramp_count[d] = 0;
        end else if (target[d] < effective[d]) begin
          effective[d]  = target[d];
          ramp_count[d] = 0;
        end else if (target[d] > effective[d] && ramp_count[d] + 1 >= interval) begin
          effective[d]  = min2(target[d], effective[d] + step);
          ramp_count[d] = 0;
        end else if (target[d] > effective[d]) begin
          ramp_count[d]++;
        end else begin
          ramp_count[d] = 0;
        end
        override[d] = entry;
      end

      target[d] = max2(FLOOR, ceiling);
      emergency[d] = max2(FLOOR, min2(int'(emerg_ratio[d]), ceiling));
    end
  endtask

  // Outputs against the reference, and the bounds against the outputs
  task automatic check_cycle(input bit enabled_before, input int step_before,
                             input int interval_before, input int target_before[NUM_DOMAINS],
                             input bit edge_before[NUM_DOMAINS]);
    int now_ratio;
    bit rose;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      now_ratio = int'(ratio[d]);
      if (edge_enable[d] == enabled_edge[d] && now_ratio == effective[d] &&
          edges[d] == edge_total[d] && trace_valid[d] == trace_seen[d] &&
          int'(trace_ratio[d*RATIO_W+:RATIO_W]) == trace_value[d])
        passed++;
      else
        fail($sformatf(
             "domain %0d: E %0b/%0b R %0d/%0d edges %0d/%0d trace %0b,%0d/%0b,%0d",
             d,
             edge_enable[d],
             enabled_edge[d],
             now_ratio,
             effective[d],
             edges[d],
             edge_total[d],
             trace_valid[d],
             trace_ratio[d*RATIO_W+:RATIO_W],
             trace_seen[d],
             trace_value[d]
             ));

      // The gate passes exactly the edges enabled in the cycle before
      if (gated_edges[d] - last_gated[d] == int'(edge_before[d])) passed++;
      else
        fail($sformatf(
             "domain %0d: %0d gated edges, enable was %0b",
             d,
             gated_edges[d] - last_gated[d],
             edge_before[d]
             ));
      last_gated[d] = gated_edges[d];

      // Floor and top
      if (now_ratio >= FLOOR && now_ratio <= ONE) passed++;
      else fail($sformatf("domain %0d: ratio %0d out of range", d, now_ratio));

      // Gaps between enabled edges
      if (edge_enable[d]) begin
        zero_run[d] = 0;
        skip_in_run[d] = 1'b0;
      end else begin
        zero_run[d]++;
        skip_in_run[d] |= skipped[d];
        if (skip_in_run[d]) longest_skip_run = max2(longest_skip_run, zero_run[d]);
        else longest_run = max2(longest_run, zero_run[d]);
      end
      if (zero_run[d] <= (skip_in_run[d] ? SKIP_GAP_LIMIT : GAP_LIMIT)) passed++;
      else fail($sformatf("domain %0d: %0d cycles without an enabled edge", d, zero_run[d]));

      // Rise limit, and never above the target of the cycle before
      rose = now_ratio > last_ratio[d];
      if (enabled_before) begin
        if (now_ratio <= target_before[d]) passed++;
        else
          fail($sformatf("domain %0d: ratio %0d above target %0d", d, now_ratio, target_before[d]));
        if (rose) begin
          rises++;
          if (now_ratio - last_ratio[d] <= step_before && since_rise[d] + 1 >= interval_before)
            passed++;
          else
            fail($sformatf(
                 "domain %0d: rise %0d after %0d cycles, step %0d interval %0d",
                 d,
                 now_ratio - last_ratio[d],
                 since_rise[d] + 1,
                 step_before,
                 interval_before
                 ));
        end
      end
      since_rise[d] = rose ? 0 : since_rise[d] + 1;
      last_ratio[d] = now_ratio;
    end
  endtask

  // Droop emulation: holds from the level of the cycle before, entry on a rising level
  task automatic droop_cycle(input bit droop_mode);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (level[d]) begin
        emerg_held[d] = 1'b1;
        emerg_hold_count[d] = hold_time;
      end else if (emerg_held[d] && emerg_hold_count[d] > 0) begin
        emerg_hold_count[d]--;
      end else begin
        emerg_held[d] = 1'b0;
      end
      if (warn_level[d]) begin
        warn_held[d] = 1'b1;
        warn_hold_count[d] = hold_time;
      end else if (warn_held[d] && warn_hold_count[d] > 0) begin
        warn_hold_count[d]--;
      end else begin
        warn_held[d] = 1'b0;
      end
      level_previous[d] = level[d];

      if (!droop_mode || !enable) begin
        level[d] = 1'b0;
        warn_level[d] = 1'b0;
      end else begin
        if (level[d]) level[d] = ($urandom % 100) >= 20;
        else level[d] = ($urandom % 1000) < entry_permille;
        if (warn_level[d]) warn_level[d] = ($urandom % 100) >= 5;
        else warn_level[d] = ($urandom % 1000) < entry_permille;
      end
      emerg_entry[d] = level[d] && !level_previous[d];
    end
  endtask

  // Random inputs of one cycle
  task automatic drive_cycle();
    if ($urandom % 1000 < change_permille) begin
      case ($urandom % 10)
        0: cap_ratio = RATIO_W'(random_ratio());
        1: throttle_active = !throttle_active;
        2: peak_active = !peak_active;
        3: throttle_ratio = RATIO_W'(random_ratio());
        4: peak_ratio = RATIO_W'(random_ratio());
        5: safe_ceiling[$urandom%NUM_DOMAINS] = ($urandom % 2) ? RATIO_W'(random_ratio()) : ONE;
        6: sw_ratio[$urandom%NUM_DOMAINS] = RATIO_W'(random_ratio());
        7: emerg_ratio[$urandom%NUM_DOMAINS] = RATIO_W'(random_ratio());
        8: ramp_step = RATIO_W'(($urandom % 4 == 0) ? random_range(0, 3) : random_ratio());
        default: ramp_interval = RAMP_INTERVAL_W'(random_range(0, ($urandom % 4 == 0) ? 400 : 8));
      endcase
    end

    case (mode)
      MODE_WILD: begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          emerg_entry[d] = ($urandom % 1000) < entry_permille;
          if ($urandom % 1000 < change_permille) begin
            case ($urandom % 3)
              0: emerg_held[d] = !emerg_held[d];
              1: warn_held[d] = !warn_held[d];
              default: warn_ratio[d] = RATIO_W'(random_ratio());
            endcase
          end
        end
      end
      MODE_DROOP: droop_cycle(1'b1);
      default: droop_cycle(1'b0);
    endcase
  endtask

  // New segment settings
  task automatic start_segment();
    mode = int'($urandom % 3);
    entry_permille = random_range(0, ($urandom % 3 == 0) ? 300 : 30);
    change_permille = random_range(0, 50);
    hold_time = random_range(0, ($urandom % 2) ? 8 : 300);
    for (int d = 0; d < NUM_DOMAINS; d++) warn_ratio[d] = RATIO_W'(random_ratio());
    if ($urandom % 4 == 0) ramp_interval = RAMP_INTERVAL_W'(random_range(0, 3));
  endtask

  // Every edge: the reference moves with the inputs of the cycle that ends, then the outputs are
  // checked once they have settled. The stimulus changes the inputs at the same offset.
  bit checking;
  always @(posedge clk) begin : reference_and_checks
    bit enabled_before;
    int step_before;
    int interval_before;
    int target_before[NUM_DOMAINS];
    bit edge_before[NUM_DOMAINS];
    enabled_before = enable && rst_n;
    step_before = max2(int'(ramp_step), 1);
    interval_before = max2(int'(ramp_interval), 1);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      target_before[d] = target[d];
      edge_before[d]   = enabled_edge[d];
    end
    cycle++;
    if (!rst_n) reference_ready = 1'b1;
    reference_edge();
    #1;
    if (checking && reference_ready) begin
      check_cycle(enabled_before, step_before, interval_before, target_before, edge_before);
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        last_gated[d] = gated_edges[d];
        last_ratio[d] = int'(ratio[d]);
        zero_run[d] = 0;
        skip_in_run[d] = 1'b0;
        since_rise[d] = 0;
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) if (skipped[d]) skips++;
  end

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic settle_defaults();
    enable = 1'b1;
    ramp_step = RATIO_W'(1024);
    ramp_interval = RAMP_INTERVAL_W'(64);
    throttle_ratio = RATIO_W'(32768);
    peak_ratio = RATIO_W'(32768);
    cap_ratio = RATIO_W'(ONE);
    throttle_active = 1'b0;
    peak_active = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      sw_ratio[d] = RATIO_W'(ONE);
      emerg_ratio[d] = RATIO_W'(16384);
      safe_ceiling[d] = RATIO_W'(ONE);
      emerg_entry[d] = 1'b0;
      level[d] = 1'b0;
      warn_level[d] = 1'b0;
      emerg_held[d] = 1'b0;
      warn_held[d] = 1'b0;
    end
  endtask

  // The worked example: a skip at 65536 with EMERG_RATIO 16384 withholds four edges
  task automatic directed_skip();
    int entry_cycle;
    settle_defaults();
    repeat (8) next_cycle();
    emerg_entry[0] = 1'b1;
    entry_cycle = int'(cycle);
    next_cycle();
    emerg_entry[0] = 1'b0;
    emerg_held[0]  = 1'b1;
    check(ratio[0] == RATIO_W'(16384) && !edge_enable[0], "example: ratio and first skip");
    for (int k = 1; k <= 4; k++) begin
      next_cycle();
      if (k < 4) check(!edge_enable[0], $sformatf("example: edge %0d after the entry", k));
      else check(edge_enable[0], "example: enabled edge after four withheld");
    end
    check(entry_cycle + 5 == int'(cycle), "example: cycle count");
    emerg_held[0] = 1'b0;
  endtask

  // At the floor every 64th edge is enabled
  task automatic directed_floor();
    int first;
    int second;
    settle_defaults();
    sw_ratio[0] = '0;
    repeat (200) next_cycle();
    first  = -1;
    second = -1;
    for (int k = 0; k < 200 && second < 0; k++) begin
      next_cycle();
      if (edge_enable[0]) begin
        if (first < 0) first = k;
        else second = k;
      end
    end
    check(ratio[0] == RATIO_W'(FLOOR) && second - first == 64, $sformatf(
          "floor: ratio %0d, edges %0d apart", ratio[0], second - first));
  endtask

  // Every ceiling above 65536, so only the limit keeps the ratio at 65536
  task automatic directed_top();
    settle_defaults();
    sw_ratio[0] = RATIO_W'(131071);
    cap_ratio = RATIO_W'(131071);
    safe_ceiling[0] = RATIO_W'(70000);
    warn_ratio[0] = RATIO_W'(98304);
    warn_held[0] = 1'b1;
    ramp_step = RATIO_W'(ONE);
    ramp_interval = RAMP_INTERVAL_W'(1);
    repeat (4) next_cycle();
    check(ratio[0] == RATIO_W'(ONE) && edge_enable[0], $sformatf("top: ratio %0d", ratio[0]));
    warn_held[0] = 1'b0;
  endtask

  // Edge counter preloads just below each segment carry and the 64-bit wrap, at a ratio of 65536
  task automatic directed_counter(input logic [WIDE_W-1:0] start);
    settle_defaults();
    @(negedge clk);
    dut.g_domain[0].u_domain.edges_r = start;
    dut.g_domain[0].u_domain.full_r = {start[47:32] == '1, start[31:16] == '1, start[15:0] == '1};
    edge_total[0] = start;
    repeat (6) next_cycle();
    check(edges[0] == start + 6, $sformatf("counter from %h: %h", start, edges[0]));
  endtask

  initial begin
    int seed;
    longint segment_end;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    longest_run = 0;
    longest_skip_run = 0;
    rises = 0;
    skips = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      last_gated[d] = 0;
      warn_ratio[d] = RATIO_W'(49152);
    end
    mode = MODE_QUIET;
    entry_permille = 0;
    change_permille = 0;
    hold_time = 16;
    settle_defaults();

    checking = 1'b0;
    rst_n = 1'b0;
    repeat (3) next_cycle();
    checking = 1'b1;
    rst_n = 1'b1;
    next_cycle();

    directed_counter(64'h0000_0000_0000_FFFC);
    directed_counter(64'h0000_0000_FFFF_FFFD);
    directed_counter(64'h0000_FFFF_FFFF_FFFE);
    directed_counter(64'hFFFF_FFFF_FFFF_FFFB);
    directed_counter(64'h1234_FFFF_0000_FFFF);
    directed_skip();
    directed_floor();
    directed_top();

    segment_end = cycle;
    while (cycle < CYCLES) begin
      if (cycle >= segment_end) begin
        start_segment();
        segment_end = cycle + random_range(50, 3000);
      end

      // Reset alone, now and then, in mid-traffic
      if ($urandom % 20000 == 0) begin
        rst_n = 1'b0;
        repeat (random_range(1, 3)) next_cycle();
        rst_n = 1'b1;
      end

      // The enable changes rarely, like a commit
      if ($urandom % 3000 == 0) enable = !enable;
      drive_cycle();
      next_cycle();
    end

    $display("longest run without an enabled edge %0d, %0d across a skip, %0d rises, %0d skips",
             longest_run, longest_skip_run, rises, skips);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "nvr_dpc_clock unit test failed");
    $finish;
  end

endmodule
