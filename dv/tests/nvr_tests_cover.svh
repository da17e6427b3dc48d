// Tests for the test-plan cover points that the other tests leave open

// State and protection fields of RAIL_STATUS
task automatic cover_status(input int rail, output int state, output int prot,
                            output logic [31:0] status);
  rd(rail_reg(rail, RREG_STATUS), status);
  state = int'(status[STATUS_STATE_LSB+:STATUS_STATE_W]);
  prot  = int'(status[STATUS_PROT_LSB+:STATUS_PROT_W]);
endtask

// Whole width of the rail's on-time, from the duty at the port and P = 600
task automatic cover_width(input int rail, output int width);
  do @(posedge clk); while (!duty_valid[rail]);
  width = int'((longint'(duty[rail]) * 600) >>> 16);
endtask

// Pulse skipping in run at 2 A. We set SKIP just above the present width, so periods skip until
// the loop widens the pulse. Without DIODE_EMU a skipped period sinks current through the low
// side, so that mode gets one count of margin and a low UV level. Only the port behaviour of the
// specification is judged.
task automatic test_cover_skip_modes();
  logic [NUM_PHASES-1:0] phases;
  int low_run[NUM_PHASES];
  int off_run[NUM_PHASES];
  int longest_low;
  int longest_off;
  int width;
  int skip;
  int state;
  int prot;
  logic [31:0] status;

  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0, 600, 1600, 1748, 1800, 1000);
  u_plant.set_load(0, 2.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  phases = rail_phases(0);

  for (int mode = 0; mode < 2; mode++) begin
    cover_width(0, width);
    skip = width + (mode == 0 ? 1 : 3);
    wr(rail_reg(0, RREG_PWM_MODE), mode);
    wr(rail_reg(0, RREG_PWM_TIMING), (skip << 24) | (8 << 16) | (16 << 8) | 16);
    commit(0);

    // Longest stretch held low, and longest stretch off with the enable high
    longest_low = 0;
    longest_off = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      low_run[p] = 0;
      off_run[p] = 0;
    end
    for (int k = 0; k < 30000; k++) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (!phases[p]) continue;
        low_run[p] = pwm_low[p] ? low_run[p] + 1 : 0;
        off_run[p] = (stage_en[p] && !pwm_high[p] && !pwm_low[p]) ? off_run[p] + 1 : 0;
        if (low_run[p] > longest_low) longest_low = low_run[p];
        if (off_run[p] > longest_off) longest_off = off_run[p];
      end
    end

    // A skipped period holds low for a whole period, or stays off with DIODE_EMU
    if (mode == 0) begin
      check(longest_low > 600, $sformatf(
            "no period held low at SKIP %0d, longest low %0d cycles", skip, longest_low));
      check(longest_off <= 16, $sformatf(
            "phase off for %0d cycles without diode emulation", longest_off));
    end else begin
      check(longest_off >= 600 - 2 * 8, $sformatf(
            "no skipped period off at SKIP %0d, longest off %0d cycles", skip, longest_off));
    end
    cover_status(0, state, prot, status);
    check(state == RAIL_RUN && prot == PROT_NORMAL, $sformatf(
          "rail left run while skipping, state %0d prot %0d", state, prot));
  end

  // Back to the normal skip level
  wr(rail_reg(0, RREG_PWM_MODE), 0);
  wr(rail_reg(0, RREG_PWM_TIMING), (4 << 24) | (8 << 16) | (16 << 8) | 16);
  commit(0);
  cycles(5000);
  cover_status(0, state, prot, status);
  check(state == RAIL_RUN && prot == PROT_NORMAL, "rail left run after skipping");
endtask

// Commits that meet a bank swap. Each round commits a bank change and requests a second commit
// as soon as the first has moved, while the old bank may still serve an update in flight.
task automatic test_cover_commit_during_swap();
  logic [31:0] status;
  int bank;
  int waited;

  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);

  bank = 1;
  for (int round = 0; round < 6; round++) begin
    bank = 1 - bank;
    write_bank(0, bank);
    wr(rail_reg(0, RREG_BANK), bank);
    wr(rail_reg(0, RREG_CTRL), (1 << CTRL_EN_BIT) | (1 << CTRL_COMMIT_BIT));

    // Poll without idle time, then ask for the next commit at once
    waited = 0;
    do begin
      rd(rail_reg(0, RREG_STATUS), status);
      waited++;
    end while (status[STATUS_COMMIT_PENDING_BIT] && waited < 5000);
    check(!status[STATUS_COMMIT_PENDING_BIT], "bank commit still pending");
    wr(rail_reg(0, RREG_CTRL), (1 << CTRL_EN_BIT) | (1 << CTRL_COMMIT_BIT));

    // Both commits land, the swap finishes and the new bank is active
    wait_status(0, STATUS_COMMIT_PENDING_BIT, 1, 0, 20000, "second commit done");
    wait_status(0, STATUS_SWAP_DONE_BIT, 1, 1, 20000, "swap done");
    rd(rail_reg(0, RREG_STATUS), status);
    check(
        status[STATUS_ACTIVE_BANK_BIT] == 1'(bank), $sformatf(
        "active bank %0d after round %0d, expected %0d", status[STATUS_ACTIVE_BANK_BIT], round, bank
        ));

    // The bank left behind is writable again, the active one is not
    wr(coef_reg(0, 1 - bank, COEF_B0), 32'(coef_set[COEF_B0]));
    wr_refused(coef_reg(0, bank, COEF_B0), 32'(coef_set[COEF_B0]));
    cycles(3000);
  end
endtask

// A shed and an isolation in one update of a three-phase rail. The stage fault of phase 0 is
// swept around the boundary that completes the shed debounce, as in the two-phase case, so one
// offset lands the isolation in the shed's own update. Phase 0 ends isolated, one of the other
// two is shed, and the rail keeps running on the third.
task automatic cover_shed_and_isolate(input int offset);
  logic [31:0] data;
  apply_reset();
  setup_phases();
  setup_map(NUM_PHASES'(3'b111), '0);
  setup_rail(0);
  wr(rail_reg(0, RREG_PHASE_LEVEL), (int'(20.0 * 16.0) << 16) | int'(60.0 * 16.0));
  commit(0);
  u_plant.set_load(0, 5.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);

  // Auto on at a known boundary, the first shed comes DEBOUNCE boundaries later
  wr(rail_reg(0, RREG_PHASE_CTRL), (1 << 24) | (4 << 16) | (4 << 8) | (3 << 4) | 1);
  commit(0);
  wait (dut.boundary[0]);
  repeat (3) begin
    @(posedge clk);
    wait (dut.boundary[0]);
  end
  @(posedge clk);
  if (offset >= 0) begin
    wait (dut.boundary[0]);
    while (dut.master_count[0] != 11'(offset)) @(posedge clk);
  end else begin
    wait (dut.master_count[0] == 11'(600 + offset));
  end
  u_plant.fault_flag[0] = 1'b1;
  cycles(12000);

  rd(REG_PHASE_ISO, data);
  check(data[0], $sformatf("phase 0 not isolated after its stage fault, offset %0d", offset));
  rd(rail_reg(0, RREG_STATUS), data);
  check(
      int'(data[STATUS_STATE_LSB+:STATUS_STATE_W]) == RAIL_RUN && int'(data[STATUS_PROT_LSB+:STATUS_PROT_W]) == PROT_NORMAL,
      $sformatf("rail not running after shed and isolation, status 0x%08h, offset %0d", data, offset
      ));
  check(int'(data[STATUS_ACTIVE_COUNT_LSB+:STATUS_ACTIVE_COUNT_W]) == 1, $sformatf(
        "active count %0d after shed and isolation, expected 1, offset %0d",
        data[STATUS_ACTIVE_COUNT_LSB+:STATUS_ACTIVE_COUNT_W],
        offset
        ));
  u_plant.fault_flag[0] = 1'b0;
endtask

task automatic test_cover_shed_and_isolate();
  for (int offset = -8; offset <= 4; offset++) cover_shed_and_isolate(offset);
endtask

// Bank swaps with all phases on rail 0 and a slow voltage ADC, so an update of the old bank is
// still in flight at the boundary where the commit moves. A second commit is requested as soon
// as the first has moved, while SWAP_DONE may still be low.
task automatic test_cover_swap_under_load();
  logic [31:0] status;
  int bank;
  int waited;

  apply_reset();
  setup_phases();
  setup_map('1, '0);
  vadc_latency[0] = 40;
  setup_rail(0);
  u_plant.set_load(0, 30.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);

  bank = 1;
  for (int round = 0; round < 8; round++) begin
    bank = 1 - bank;
    write_bank(0, bank);
    wr(rail_reg(0, RREG_BANK), bank);
    wr(rail_reg(0, RREG_CTRL), (1 << CTRL_EN_BIT) | (1 << CTRL_COMMIT_BIT));
    waited = 0;
    do begin
      rd(rail_reg(0, RREG_STATUS), status);
      waited++;
    end while (status[STATUS_COMMIT_PENDING_BIT] && waited < 5000);
    check(!status[STATUS_COMMIT_PENDING_BIT], "bank commit still pending");
    wr(rail_reg(0, RREG_CTRL), (1 << CTRL_EN_BIT) | (1 << CTRL_COMMIT_BIT));

    wait_status(0, STATUS_COMMIT_PENDING_BIT, 1, 0, 20000, "second commit done");
    wait_status(0, STATUS_SWAP_DONE_BIT, 1, 1, 20000, "swap done");
    rd(rail_reg(0, RREG_STATUS), status);
    check(
        status[STATUS_ACTIVE_BANK_BIT] == 1'(bank), $sformatf(
        "active bank %0d after round %0d, expected %0d", status[STATUS_ACTIVE_BANK_BIT], round, bank
        ));
    wr_refused(coef_reg(0, bank, COEF_B0), 32'(coef_set[COEF_B0]));
    cycles(1000 + 37 * round);
  end
endtask

`NVR_TEST(cover_skip_modes)
`NVR_TEST(cover_commit_during_swap)
`NVR_TEST(cover_shed_and_isolate)
`NVR_TEST(cover_swap_under_load)
