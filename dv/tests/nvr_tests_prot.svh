// Protection tests

// Answer a rail's next requests with fixed codes instead of the plant, from the first request
// after the ADC has gone idle
task automatic answer_codes(input int rail, input int code, input int count);
  take_vadc(rail);
  repeat (count) begin
    @(posedge clk);
    while (!vadc_start[rail]) @(posedge clk);
    cycles(5);
    inject_sample(rail, code);
  end
  vadc_external[rail] <= 1'b0;
endtask

// Design review: slews across the window in both directions do not trip, a real OV still does
task automatic test_slew_across_window();
  logic [31:0] data;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0, 600, 1800, 1748, 1900, 1300);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  wr(rail_reg(0, RREG_UV), (4 << 16) | 1700);
  commit(0);
  cycles(3000);

  // Down by 300 codes with the whole window moved
  wr(rail_reg(0, RREG_VTARGET), 1500);
  wr(rail_reg(0, RREG_OV), (1550 << 16) | 1600);
  wr(rail_reg(0, RREG_UV), (4 << 16) | 1400);
  wr(rail_reg(0, RREG_SLEW), 300);
  commit(0);
  rd(rail_reg(0, RREG_WINDOW), data);
  check(data[11:0] == 1900 && data[27:16] == 1400, $sformatf("window during the slew 0x%08h, expected the union", data));

  // A sample above the new OV but inside the union does not trip
  answer_codes(0, 1850, 1);
  cycles(200);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "OV at 1850 codes inside the union window");
  wait_status(0, STATUS_SLEW_DONE_BIT, 1, 1, 100000, "slew done");
  cycles(10000);
  rd(rail_reg(0, RREG_WINDOW), data);
  check(data[11:0] == 1600 && data[27:16] == 1400, $sformatf("window after the slew 0x%08h, expected the new one", data));
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the downward slew");

  // Up again, and a sample above the union OV trips mid-slew
  wr(rail_reg(0, RREG_VTARGET), 1800);
  wr(rail_reg(0, RREG_OV), (1850 << 16) | 1900);
  wr(rail_reg(0, RREG_UV), (4 << 16) | 1700);
  commit(0);
  cycles(5000);
  rd(rail_reg(0, RREG_STATUS), data);
  check(data[2:0] == RAIL_RUN && data[5:4] == PROT_NORMAL && !data[STATUS_SLEW_DONE_BIT],
        $sformatf("status 0x%08h during the upward slew, expected run, normal and the slew not done", data));
  answer_codes(0, 1950, 1);
  cycles(20);
  expect_state(0, RAIL_FAULT, PROT_CROWBAR, "after a sample above the union OV");
endtask

// Requirement case: a slow-falling light-loaded output and a commit in the middle of a downward slew
task automatic test_slew_down_light_load_no_ov();
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0, 600, 1800, 1748, 1900, 1300);
  wr(rail_reg(0, RREG_PWM_MODE), 1);
  commit(0);
  u_plant.set_load(0, 4.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  expect_state(0, RAIL_RUN, PROT_NORMAL, "before the downward slews");
  wr(rail_reg(0, RREG_UV), (4 << 16) | 1700);
  commit(0);
  cycles(3000);

  wr(rail_reg(0, RREG_VTARGET), 1600);
  wr(rail_reg(0, RREG_OV), (1650 << 16) | 1700);
  wr(rail_reg(0, RREG_UV), (4 << 16) | 1500);
  wr(rail_reg(0, RREG_SLEW), 6000);
  commit(0);
  cycles(4000);
  wr(rail_reg(0, RREG_VTARGET), 1450);
  wr(rail_reg(0, RREG_OV), (1500 << 16) | 1550);
  wr(rail_reg(0, RREG_UV), (4 << 16) | 1350);
  arm_irq(1 << IRQ_RAIL_FAULT_LSB);
  commit(0);
  for (int k = 0; k < 150000; k++) begin
    @(posedge clk);
    if (irq) begin
      check(0, $sformatf("rail faulted at %0.4f V during the downward slews", u_plant.vout[0]));
      break;
    end
  end
  check(u_plant.vout[0] < 0.74, $sformatf("output %0.4f V, expected it near 0.725 V", u_plant.vout[0]));
endtask

// Requirement case: OV holds the crowbar until a sample at or below OV_RELEASE
task automatic test_ov_crowbar_until_release();
  logic [NUM_PHASES-1:0] mask;
  logic [31:0] data;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  wr(rail_reg(0, RREG_HICCUP), 4);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  mask = rail_phases(0);

  answer_codes(0, 1850, 1);
  cycles(10);
  expect_state(0, RAIL_FAULT, PROT_CROWBAR, "after OV");

  // Above the release code the phases stay low with their enables high
  for (int k = 0; k < 6; k++) begin
    answer_codes(0, 1701, 1);
    cycles(10);
    check((pwm_low & mask) == (stage_en & mask) && (stage_en & mask) != '0 && (pwm_high & mask) == '0,
          $sformatf("crowbar not held at 1701 codes, low %h en %h", pwm_low, stage_en));
  end

  // At the release code they go off
  answer_codes(0, 1700, 1);
  cycles(10);
  check((pwm_low & mask) == '0 && (pwm_high & mask) == '0, "phases still driven after the release sample");
  expect_state(0, RAIL_FAULT, PROT_HICCUP, "after the release");
  rd(rail_reg(0, RREG_FAULT_STATUS), data);
  check(data[3:0] == FAULT_OV, $sformatf("last fault %0d, expected OV", data[3:0]));

  // Hiccup ends in a new soft start
  wait_state(0, RAIL_SOFT_START, 2 * 4096 + 2000);
endtask

// Design review: stage fault and OV together, the isolated phase is never pulled low
task automatic stage_fault_then_ov(input int delay);
  int victim;
  logic bad;
  logic [NUM_PHASES-1:0] isolated;
  int state;
  int prot;
  victim = 3;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);

  fork
    begin
      u_plant.fault_flag[victim] = 1'b1;
    end
    begin
      vadc_external[0] <= 1'b1;
      cycles(delay);
      inject_sample(0, 2000);
      vadc_external[0] <= 1'b0;
    end
  join
  bad = 1'b0;
  for (int k = 0; k < 3000; k++) begin
    @(posedge clk);
    if (k > 4 && (pwm_low[victim] || pwm_high[victim] || stage_en[victim])) bad = 1'b1;
  end
  check(!bad, $sformatf("isolated phase %0d driven during the crowbar, delay %0d", victim, delay));
  read_isolated(isolated);
  check(isolated[victim], "phase not isolated");
  read_rail_state(0, state, prot);
  check(prot != PROT_NORMAL, "no OV response");
  u_plant.fault_flag[victim] = 1'b0;
endtask

task automatic test_stage_fault_then_ov();
  stage_fault_then_ov(1);
  stage_fault_then_ov(2);
  stage_fault_then_ov(3);
  stage_fault_then_ov(12);
endtask

// Design review: current ADC clipped at both ends at load release, no false dead phase
task automatic test_iadc_saturation_load_release();
  logic [NUM_PHASES-1:0] mask;
  logic [NUM_PHASES-1:0] isolated;
  apply_reset();
  setup_phases();
  for (int p = 0; p < NUM_PHASES; p++) begin
    iadc_zero[p] = 32;
    wr(phase_reg(p, PREG_ITRIM), (IADC_GAIN_TRIM << 16) | 32);
  end
  setup_default_map();
  setup_rail(0, 600, 1600, 1748, 1900, 1300);
  wr(REG_DEAD_CFG, (20 << 16) | 10);
  mask = rail_phases(0);
  u_plant.set_load(0, 100.0, 0.01);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle();
  arm_irq(1 << IRQ_PHASE_ISO_BIT);
  u_plant.set_load(0, 0.0, 0.0);
  for (int k = 0; k < 30000 && !irq; k++) @(posedge clk);
  read_isolated(isolated);
  check((isolated & mask) == '0, $sformatf("phases %h isolated after the load release", isolated));
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after the load release");
endtask

// Design review: every stage fault in one cycle, and both rails faulting in one cycle
task automatic test_fault_log_burst();
  logic [31:0] records[$];
  int next_phase;
  int rail_seen[2];
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  if (NUM_RAILS > 1) setup_rail(1);
  for (int r = 0; r < NUM_RAILS; r++) wr(rail_reg(r, RREG_CTRL), 3);
  wait_state(0, RAIL_RUN);
  settle(20000);

  // Both rails OV in one cycle
  for (int r = 0; r < NUM_RAILS; r++) vadc_external[r] <= 1'b1;
  cycles(30);
  for (int r = 0; r < NUM_RAILS; r++) begin
    vadc_inject_code[r] <= 12'd2000;
    vadc_inject_valid[r] <= 1'b1;
  end
  @(posedge clk);
  for (int r = 0; r < NUM_RAILS; r++) vadc_inject_valid[r] <= 1'b0;
  cycles(100);
  read_log(records);
  check(records.size() == NUM_RAILS, $sformatf("%0d records after the double OV", records.size()));
  for (int k = 0; k < records.size() && k < NUM_RAILS; k++)
    check(records[k][27:24] == FAULT_OV && int'(records[k][LOG_RAIL_BIT]) == k,
          $sformatf("record %0d is 0x%08h, expected OV of rail %0d", k, records[k], k));
  for (int r = 0; r < NUM_RAILS; r++) vadc_external[r] <= 1'b0;

  // All stage faults in one cycle
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  if (NUM_RAILS > 1) setup_rail(1);
  for (int r = 0; r < NUM_RAILS; r++) wr(rail_reg(r, RREG_CTRL), 3);
  wait_state(0, RAIL_RUN);
  cycles(3000);
  u_plant.fault_flag = '1;
  cycles(200);
  read_log(records);
  next_phase = 0;
  rail_seen = '{0, 0};
  foreach (records[k]) begin
    if (records[k][27:24] == FAULT_STAGE) begin
      check(int'(records[k][19:16]) == next_phase, $sformatf("stage record of phase %0d, expected phase %0d",
                                                              records[k][19:16], next_phase));
      next_phase = int'(records[k][19:16]) + 1;
    end else if (records[k][27:24] == FAULT_NO_PHASE) begin
      rail_seen[records[k][LOG_RAIL_BIT]]++;
    end
  end
  check(next_phase == NUM_PHASES, $sformatf("stage records end at phase %0d", next_phase - 1));
  for (int r = 0; r < NUM_RAILS; r++) check(rail_seen[r] == 1, $sformatf("%0d no-phase records of rail %0d", rail_seen[r], r));
  rd_expect(REG_FAULT_LOG_STATUS, 0, 32'h100);
  u_plant.fault_flag = '0;
endtask

// UV needs UV_COUNT consecutive samples below the effective UV code. setup_rail sets a count of
// 4, so a dip of three samples is no fault and a dip of four is.
task automatic test_uv_count_consecutive();
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  wr(rail_reg(0, RREG_HICCUP), 4);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);

  // Three below, then the plant again
  answer_codes(0, 1200, 3);
  cycles(400);
  expect_state(0, RAIL_RUN, PROT_NORMAL, "after three samples below UV with UV_COUNT 4");
  settle(20000);

  // Four below
  answer_codes(0, 1200, 4);
  cycles(20);
  expect_state(0, RAIL_FAULT, PROT_HICCUP, "after four samples below UV with UV_COUNT 4");
endtask

// The window narrows on the first sample inside the new window once the slew is done, but not on
// a sample handed over in the commit cycle or the cycle after it. The commit is seen in the cycle
// after the boundary (master count 0), and a strobe three cycles before the commit is handed over
// in the cycle after it, so it must leave the union window in force.
task automatic test_window_narrow_after_commit();
  localparam int PERIOD = 600;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0, PERIOD);
  wr(rail_reg(0, RREG_HICCUP), 4);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  wait_state(0, RAIL_RUN);
  settle(20000);

  // New OV 1700 with release 1600, target unchanged so the slew stays done
  wr(rail_reg(0, RREG_OV), (1600 << 16) | 1700);
  wait_boundary(0);
  wr(rail_reg(0, RREG_CTRL), (shadow[0][0] & 32'h3) | (1 << CTRL_COMMIT_BIT));
  wait_grid(0, PERIOD - 4);
  vadc_external[0] <= 1'b1;
  inject_sample(0, 1600);
  cycles(40);

  // Between the new and the old OV code: the union window still holds
  inject_sample(0, 1750);
  cycles(20);
  vadc_external[0] <= 1'b0;
  expect_state(0, RAIL_RUN, PROT_NORMAL, "sample at 1750 while the union window is in force");
  rd_expect(rail_reg(0, RREG_WINDOW), 1800, 32'hFFF);

  // Plant samples inside the new window narrow it, and then the same code is an OV
  settle(5000);
  rd_expect(rail_reg(0, RREG_WINDOW), 1700, 32'hFFF);
  answer_codes(0, 1750, 1);
  cycles(20);
  expect_state(0, RAIL_FAULT, PROT_CROWBAR, "sample at 1750 after the window narrowed");
endtask
