// nvr_dpwm unit testbench, drives scripted segments and logs every edge for check_dpwm.py
module nvr_dpwm_tb;
  import nvr_pkg::*;

  localparam int NUM_RAILS = 2;
  localparam int NUM_PHASES = 12;
  localparam int DUTY_30 = 19661;

  logic i_clk;
  logic i_rst_n;
  rail_cfg_t [NUM_RAILS-1:0] rail_cfg;
  logic [NUM_RAILS-1:0] commit;
  rail_state_e [NUM_RAILS-1:0] rail_state;
  prot_state_e [NUM_RAILS-1:0] prot_state;
  logic [NUM_RAILS-1:0] soft_rising;
  logic [NUM_RAILS-1:0] descending;
  logic [NUM_PHASES-1:0] phase_rail;
  logic [NUM_RAILS-1:0][ONTIME_W-1:0] ontime;
  logic signed [NUM_PHASES-1:0][TRIM_W-1:0] share_trim;
  phase_state_e [NUM_PHASES-1:0] phase_state;
  phase_state_e [NUM_PHASES-1:0] phase_state_nxt;
  logic [NUM_PHASES-1:0][PERIOD_W-1:0] phase_offset;
  logic [NUM_PHASES-1:0] isolated;
  logic [NUM_PHASES-1:0] oc_cut;
  logic [NUM_RAILS-1:0] boundary;
  logic [NUM_RAILS-1:0][PERIOD_W-1:0] master_count;
  logic [NUM_RAILS-1:0] period_settled;
  logic [NUM_PHASES-1:0] phase_start;
  logic [NUM_PHASES-1:0] phase_skipped;
  logic [NUM_PHASES-1:0] phase_rise;
  logic [NUM_PHASES-1:0] phase_fall;
  logic [NUM_PHASES-1:0] phase_high;
  logic [NUM_PHASES-1:0] phase_blank;
  logic [NUM_PHASES-1:0] phase_running;
  logic [NUM_PHASES-1:0] shed_done;
  logic [NUM_PHASES-1:0] pwm_high;
  logic [NUM_PHASES-1:0] pwm_low;
  logic [NUM_PHASES-1:0] stage_en;

  nvr_dpwm #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rail_cfg      (rail_cfg),
      .i_commit        (commit),
      .i_rail_state    (rail_state),
      .i_prot_state    (prot_state),
      .i_soft_rising   (soft_rising),
      .i_descending    (descending),
      .i_phase_rail    (phase_rail),
      .i_ontime        (ontime),
      .i_share_trim    (share_trim),
      .i_phase_state   (phase_state),
      .i_phase_offset  (phase_offset),
      .i_isolated      (isolated),
      .i_oc_cut        (oc_cut),
      .o_boundary      (boundary),
      .o_master_count  (master_count),
      .o_period_settled(period_settled),
      .o_phase_start   (phase_start),
      .o_phase_skipped (phase_skipped),
      .o_phase_rise    (phase_rise),
      .o_phase_fall    (phase_fall),
      .o_phase_high    (phase_high),
      .o_phase_blank   (phase_blank),
      .o_phase_running (phase_running),
      .o_shed_done     (shed_done),
      .o_pwm_high      (pwm_high),
      .o_pwm_low       (pwm_low),
      .o_stage_en      (stage_en)
  );

  int cycle;
  int log_fd;
  bit running;
  logic [NUM_PHASES-1:0] last_high;
  logic [NUM_PHASES-1:0] last_low;
  logic [NUM_PHASES-1:0] last_en;
  int duty;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // Phase states move one edge after the script sets them, as nvr_phase registers its update
  always @(posedge i_clk) phase_state <= phase_state_nxt;

  // Edge log, sampled at the end of each cycle
  always @(posedge i_clk) begin
    if (running) begin
      if (boundary[0]) $fdisplay(log_fd, "B %0d 0 %0d", cycle, master_count[0]);
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (pwm_high[p] != last_high[p] || pwm_low[p] != last_low[p] || stage_en[p] != last_en[p])
          $fdisplay(
              log_fd, "O %0d %0d %0d %0d %0d", cycle, p, pwm_high[p], pwm_low[p], stage_en[p]
          );
        if (phase_start[p]) $fdisplay(log_fd, "T %0d %0d %0d", cycle, p, phase_skipped[p]);
        if (shed_done[p]) $fdisplay(log_fd, "F %0d %0d", cycle, p);
      end
      last_high <= pwm_high;
      last_low <= pwm_low;
      last_en <= stage_en;
      cycle <= cycle + 1;
    end
  end

  // Stimulus helpers, each change logged in the cycle it is driven
  task automatic tick(input int count = 1);
    repeat (count) @(negedge i_clk);
  endtask

  task automatic wait_boundary();
    do tick(); while (!boundary[0]);
  endtask

  function automatic int step_of(input int period, input int count);
    return (period * int'(recip(COUNT_W'(count)))) >>> 16;
  endfunction

  function automatic int ontime_of(input int duty_value, input int period);
    return (duty_value * period) >>> 12;
  endfunction

  task automatic mark(input string name);
    $fdisplay(log_fd, "M %0d %s", cycle, name);
  endtask

  task automatic set_ontime(input int value);
    ontime[0] = ONTIME_W'(value);
    $fdisplay(log_fd, "U %0d 0 %0d %0d", cycle, value, rail_cfg[0].period);
  endtask

  task automatic log_cfg(input bit with_commit);
    $fdisplay(log_fd, "K %0d 0 %0d %0d %0d %0d %0d %0d %0d", cycle, with_commit,
              rail_cfg[0].period, rail_cfg[0].min_on, rail_cfg[0].min_off, rail_cfg[0].dead_time,
              rail_cfg[0].skip_threshold, rail_cfg[0].diode_emulation);
  endtask

  task automatic set_phase(input int p, input phase_state_e state, input int offset);
    phase_state_nxt[p] = state;
    phase_offset[p] = PERIOD_W'(offset);
    $fdisplay(log_fd, "Q %0d %0d %0d %0d", cycle + 1, p, state, offset);
  endtask

  task automatic next_ontime(input int value);
    tick(296);
    set_ontime(value);
  endtask

  task automatic set_trim(input int p, input int value);
    share_trim[p] = TRIM_W'(value);
    $fdisplay(log_fd, "H %0d %0d %0d", cycle, p, value);
  endtask

  task automatic set_rail(input rail_state_e state, input prot_state_e prot);
    rail_state[0] = state;
    prot_state[0] = prot;
    $fdisplay(log_fd, "Y %0d 0 %0d %0d", cycle, state, prot);
  endtask

  task automatic set_soft(input bit value);
    soft_rising[0] = value;
    $fdisplay(log_fd, "R %0d 0 %0d", cycle, value);
  endtask

  task automatic set_descending(input bit value);
    descending[0] = value;
    $fdisplay(log_fd, "D %0d 0 %0d", cycle, value);
  endtask

  task automatic set_isolated(input int p, input bit value);
    isolated[p] = value;
    $fdisplay(log_fd, "Z %0d %0d %0d", cycle, p, value);
  endtask

  // Active set of the lowest phases with their slot offsets
  task automatic set_active(input int count, input int period);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (p < count) set_phase(p, PHASE_ACTIVE, p * step_of(period, count));
      else if (phase_state_nxt[p] == PHASE_ACTIVE) set_phase(p, PHASE_OFF, 0);
    end
  endtask

  // Commit of a new period and its on-time at the next boundary, after the present one has settled
  task automatic commit_period(input int period, input int count);
    while (!period_settled[0]) tick();
    wait_boundary();
    rail_cfg[0].period = PERIOD_W'(period);
    commit[0] = 1'b1;
    log_cfg(1'b1);
    set_ontime(ontime_of(duty, period));
    for (int p = 0; p < count; p++) set_phase(p, PHASE_ACTIVE, p * step_of(period, count));
    tick();
    commit[0] = 1'b0;
  endtask

  // Timing settings at once, as a commit of a rail that is off
  task automatic set_timing(input int min_on, input int min_off, input int dead, input int skip,
                            input bit diode);
    rail_cfg[0].min_on = TIMING_W'(min_on);
    rail_cfg[0].min_off = TIMING_W'(min_off);
    rail_cfg[0].dead_time = DEAD_W'(dead);
    rail_cfg[0].skip_threshold = TIMING_W'(skip);
    rail_cfg[0].diode_emulation = diode;
    commit[0] = 1'b1;
    log_cfg(1'b1);
    tick();
    commit[0] = 1'b0;
  endtask

  task automatic commit_timing(input int min_on, input int min_off, input int dead, input int skip,
                               input bit diode);
    wait_boundary();
    set_timing(min_on, min_off, dead, skip, diode);
  endtask

  // New on-time a set number of cycles after a boundary, away from every period start
  task automatic ontime_after(input int value, input int delay);
    wait_boundary();
    tick(delay);
    set_ontime(value);
  endtask

  // Rail on from off with the lowest phases active at P = 600, so each starts running afresh
  task automatic start_rail(input int count, input rail_state_e state);
    set_active(count, 600);
    set_rail(RAIL_SOFT_START, PROT_NORMAL);
    tick();
    set_rail(state, PROT_NORMAL);
  endtask

  task automatic stop_rail();
    set_rail(RAIL_OFF, PROT_NORMAL);
    tick(700);
  endtask

  // Changes of the descending level at and near the period starts of phase 0, which is at slot 0
  // of P = 600. The other phases see each change in mid-period.
  task automatic toggle_descending();
    wait_boundary();
    tick(599);
    set_descending(1'b0);  // falls in the deciding cycle
    tick(600);
    set_descending(1'b1);  // rises in the deciding cycle
    tick();
    set_descending(1'b0);  // falls in the first count
    tick(600);
    set_descending(1'b1);  // rises in the first count
    tick(598);
    set_descending(1'b0);  // falls two cycles before a start
    tick(4);
    set_descending(1'b1);  // rises in the third count
    tick(599);
    set_descending(1'b0);  // falls in the second count
    tick(1198);
    set_descending(1'b1);  // rises in the deciding cycle
    repeat (3) wait_boundary();
  endtask

  initial begin
    string log_path;

    if (!$value$plusargs("log=%s", log_path)) log_path = "dpwm.log";
    log_fd = $fopen(log_path, "w");
    running = 1'b0;
    cycle = 0;
    last_high = '0;
    last_low = '0;
    last_en = '0;

    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_cfg[r] = '0;
      rail_cfg[r].period = PERIOD_W'(300);
      rail_cfg[r].duty_max = 16'hE000;
      rail_cfg[r].ov_code = 12'hFFF;
      rail_cfg[r].min_on = 8'd8;
      rail_cfg[r].min_off = 8'd16;
      rail_cfg[r].dead_time = 6'd4;
      rail_cfg[r].skip_threshold = 8'd4;
      rail_cfg[r].phase_min = 4'd1;
      rail_cfg[r].phase_max = 4'd12;
      rail_cfg[r].wake_time = 8'd2;
      rail_cfg[r].vgain = 16'h4000;
      rail_state[r] = RAIL_OFF;
      prot_state[r] = PROT_NORMAL;
      ontime[r] = '0;
    end
    commit = '0;
    soft_rising = '0;
    descending = '0;
    phase_rail = '0;
    share_trim = '0;
    isolated = '0;
    oc_cut = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_state_nxt[p] = PHASE_OFF;
      phase_offset[p] = '0;
    end

    i_rst_n = 1'b0;
    tick(5);
    i_rst_n = 1'b1;
    running = 1'b1;
    tick();

    // Width sweep through every count of a range and every dither fraction
    mark("sweep");
    log_cfg(1'b0);
    set_active(2, 300);
    set_ontime(20 * 16);
    set_rail(RAIL_SOFT_START, PROT_NORMAL);
    tick();
    set_rail(RAIL_RUN, PROT_NORMAL);
    for (int width = 20; width <= 40; width++) begin
      for (int fraction = 0; fraction < 16; fraction++) begin
        wait_boundary();
        tick(250);
        set_ontime(width * 16 + fraction);
        repeat (17) wait_boundary();
      end
    end

    // Timing limits and skipping on phase 0 alone, with each new on-time after the fall and
    // before the next rise so that no edge of a period in progress moves
    mark("limits");
    wait_boundary();
    set_phase(1, PHASE_OFF, 0);
    next_ontime(6 * 16);
    repeat (4) wait_boundary();
    next_ontime(3 * 16);
    repeat (4) wait_boundary();

    // A duty that rises early in a skipped period waits for the next period start, with the low
    // side held and then with diode emulation
    wait_boundary();
    tick(20);
    set_ontime(100 * 16);
    repeat (3) wait_boundary();
    next_ontime(3 * 16);
    repeat (4) wait_boundary();
    commit_timing(8, 16, 4, 4, 1'b1);
    repeat (4) wait_boundary();
    tick(20);
    set_ontime(100 * 16);
    repeat (3) wait_boundary();
    next_ontime(290 * 16 + 9);
    repeat (20) wait_boundary();
    commit_timing(12, 24, 7, 4, 1'b0);
    next_ontime(100 * 16 + 3);
    repeat (20) wait_boundary();

    // Add and shed with share trims
    mark("count");
    duty = DUTY_30;
    commit_period(600, 4);
    set_trim(0, -24);
    set_trim(1, 13);
    set_trim(2, 0);
    set_trim(3, 40);
    repeat (10) wait_boundary();
    mark("shed");
    tick(100);
    set_phase(3, PHASE_SHED, 450);
    for (int p = 0; p < 3; p++) set_phase(p, PHASE_ACTIVE, p * step_of(600, 3));
    while (!shed_done[3]) tick();
    tick();
    set_phase(3, PHASE_OFF, 0);
    repeat (8) wait_boundary();
    mark("add");
    tick(77);
    for (int p = 0; p < 3; p++) set_phase(p, PHASE_ACTIVE, p * step_of(600, 4));
    set_phase(3, PHASE_WAKE, 3 * step_of(600, 4));
    tick(int'(rail_cfg[0].wake_time) * 16);
    set_phase(3, PHASE_ACTIVE, 3 * step_of(600, 4));
    repeat (8) wait_boundary();
    for (int p = 0; p < 4; p++) set_trim(p, 0);

    // Period changes in both directions at N = 4 and N = 12
    mark("period");
    commit_period(1500, 4);
    repeat (6) wait_boundary();
    commit_period(300, 4);
    repeat (10) wait_boundary();
    commit_period(1500, 4);
    repeat (6) wait_boundary();
    mark("period12");
    tick(333);
    set_active(12, 1500);
    repeat (6) wait_boundary();
    commit_period(300, 12);
    repeat (10) wait_boundary();
    commit_period(1500, 12);
    repeat (6) wait_boundary();
    commit_period(600, 12);
    repeat (6) wait_boundary();

    // Output priority
    mark("priority");
    set_active(4, 600);
    repeat (4) wait_boundary();
    tick(600 / 4 * 2 + 30);
    set_isolated(2, 1'b1);
    set_phase(2, PHASE_ISOLATED, 0);
    repeat (3) wait_boundary();
    tick(290);
    set_rail(RAIL_FAULT, PROT_CROWBAR);
    tick(2000);
    set_rail(RAIL_FAULT, PROT_HICCUP);
    tick(2000);
    set_rail(RAIL_OFF, PROT_NORMAL);
    for (int p = 0; p < NUM_PHASES; p++) if (p != 2) set_phase(p, PHASE_OFF, 0);
    tick(1000);

    // Rising soft start: no low side in periods that start with the level high, skipped ones
    // included, whatever DIODE_EMU says. The level falls once in the cycle before a period of
    // phase 0 starts and once in its first cycle.
    mark("soft");
    set_isolated(2, 1'b0);
    set_phase(2, PHASE_OFF, 0);
    set_active(2, 600);
    set_ontime(60 * 16);
    set_soft(1'b1);
    set_rail(RAIL_SOFT_START, PROT_NORMAL);
    repeat (4) wait_boundary();
    next_ontime(2 * 16);
    repeat (3) wait_boundary();
    commit_timing(12, 24, 7, 4, 1'b1);
    repeat (3) wait_boundary();
    next_ontime(60 * 16);
    repeat (2) wait_boundary();
    commit_timing(12, 24, 7, 4, 1'b0);
    repeat (2) wait_boundary();
    tick(599);
    set_soft(1'b0);
    set_rail(RAIL_RUN, PROT_NORMAL);
    repeat (4) wait_boundary();
    set_rail(RAIL_OFF, PROT_NORMAL);
    tick(700);
    set_soft(1'b1);
    set_rail(RAIL_SOFT_START, PROT_NORMAL);
    repeat (3) wait_boundary();
    tick(600);
    set_soft(1'b0);
    repeat (3) wait_boundary();

    // A commit above the target in a soft start that slews down raises the level again
    tick(599);
    set_soft(1'b1);
    repeat (3) wait_boundary();
    tick(599);
    set_soft(1'b0);
    set_rail(RAIL_RUN, PROT_NORMAL);
    repeat (3) wait_boundary();

    // The crowbar drives low during a rising soft start
    set_rail(RAIL_OFF, PROT_NORMAL);
    tick(700);
    set_soft(1'b1);
    set_rail(RAIL_SOFT_START, PROT_NORMAL);
    repeat (3) wait_boundary();
    tick(320);
    set_rail(RAIL_FAULT, PROT_CROWBAR);
    tick(1500);
    set_soft(1'b0);
    set_rail(RAIL_OFF, PROT_NORMAL);
    for (int p = 0; p < NUM_PHASES; p++) set_phase(p, PHASE_OFF, 0);
    tick(1000);

    // Light-load band at several MIN_ON and SKIP settings, each phase's count starting from its
    // bit-reversed index
    mark("density");
    set_timing(16, 24, 7, 4, 1'b0);
    set_ontime(10 * 16);
    start_rail(4, RAIL_RUN);
    repeat (24) wait_boundary();
    ontime_after(10 * 16 + 5, 75);
    repeat (24) wait_boundary();
    commit_timing(24, 24, 7, 2, 1'b0);
    ontime_after(3 * 16, 75);
    repeat (24) wait_boundary();
    ontime_after(23 * 16, 75);
    repeat (12) wait_boundary();

    // An empty band, and SKIP 0 with widths of 0 and 1
    commit_timing(9, 24, 7, 9, 1'b0);
    ontime_after(8 * 16 + 8, 75);
    repeat (12) wait_boundary();
    commit_timing(12, 24, 7, 0, 1'b0);
    ontime_after(8, 75);
    repeat (40) wait_boundary();

    // MIN_ON lowered below counts already reached, once inside the band and once from above it
    commit_timing(32, 24, 7, 4, 1'b0);
    ontime_after(30 * 16, 75);
    repeat (12) wait_boundary();
    ontime_after(15 * 16, 75);
    repeat (4) wait_boundary();
    commit_timing(20, 24, 7, 4, 1'b0);
    repeat (12) wait_boundary();
    commit_timing(32, 24, 7, 4, 1'b0);
    ontime_after(30 * 16, 75);
    repeat (12) wait_boundary();
    commit_timing(8, 24, 7, 4, 1'b0);
    repeat (2) wait_boundary();
    ontime_after(5 * 16, 75);
    repeat (16) wait_boundary();

    // The same from a fresh start, which leaves phase 0 at a count of 26 or more
    stop_rail();
    set_timing(32, 24, 7, 4, 1'b0);
    set_ontime(30 * 16);
    start_rail(4, RAIL_RUN);
    repeat (2) wait_boundary();
    commit_timing(8, 24, 7, 4, 1'b0);
    ontime_after(5 * 16, 75);
    repeat (8) wait_boundary();

    // New P inside the band. The on-time also changes in the first counts of the first new-P
    // period of phase 1, which decides again there.
    commit_timing(32, 24, 7, 4, 1'b0);
    duty = 1100;
    ontime_after(ontime_of(duty, 600), 75);
    repeat (8) wait_boundary();
    commit_period(1500, 4);
    while (!phase_start[1]) tick();
    set_ontime(ontime_of(1300, 1500));
    repeat (6) wait_boundary();
    commit_period(300, 4);
    repeat (12) wait_boundary();
    commit_period(600, 4);
    repeat (8) wait_boundary();
    commit_period(1500, 4);
    repeat (6) wait_boundary();
    commit_period(600, 4);
    repeat (8) wait_boundary();

    // Start values of all twelve phases
    stop_rail();
    set_timing(16, 24, 7, 4, 1'b0);
    set_ontime(10 * 16);
    start_rail(12, RAIL_RUN);
    repeat (12) wait_boundary();
    stop_rail();

    // Sink periods, first in soft start before any pulse, with DIODE_EMU clear and set, then in
    // the band before and after the first pulse, pulsed, and in run
    mark("sink");
    set_ontime(2 * 16);
    set_descending(1'b1);
    start_rail(4, RAIL_SOFT_START);
    repeat (4) wait_boundary();
    commit_timing(16, 24, 7, 4, 1'b1);
    repeat (3) wait_boundary();
    ontime_after(10 * 16, 75);
    repeat (8) wait_boundary();
    commit_timing(16, 24, 7, 4, 1'b0);
    repeat (8) wait_boundary();
    ontime_after(60 * 16, 75);
    repeat (3) wait_boundary();
    set_rail(RAIL_RUN, PROT_NORMAL);
    repeat (3) wait_boundary();
    ontime_after(2 * 16, 75);
    repeat (3) wait_boundary();

    // Level changes around period starts after the first pulses with DIODE_EMU set, and before
    // any pulse with it clear
    commit_timing(16, 24, 7, 4, 1'b1);
    repeat (2) wait_boundary();
    toggle_descending();
    stop_rail();
    set_timing(16, 24, 7, 4, 1'b0);
    start_rail(4, RAIL_RUN);
    repeat (2) wait_boundary();
    toggle_descending();

    // Rising and descending together keeps the soft-start periods
    stop_rail();
    set_soft(1'b1);
    start_rail(4, RAIL_SOFT_START);
    repeat (3) wait_boundary();
    ontime_after(60 * 16, 75);
    repeat (3) wait_boundary();
    tick(599);
    set_soft(1'b0);
    repeat (3) wait_boundary();
    ontime_after(2 * 16, 75);
    repeat (3) wait_boundary();
    set_descending(1'b0);
    set_rail(RAIL_RUN, PROT_NORMAL);
    repeat (3) wait_boundary();
    set_rail(RAIL_OFF, PROT_NORMAL);
    for (int p = 0; p < NUM_PHASES; p++) set_phase(p, PHASE_OFF, 0);
    tick(1000);
    mark("end");
    tick();
    $fclose(log_fd);
    $finish;
  end

endmodule
