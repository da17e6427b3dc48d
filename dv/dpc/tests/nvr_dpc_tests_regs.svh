// Register, refused-access and reset tests

// Every word of the map, mapped or not, with the values the reset gives. The driver checks the
// settings, the identification and every refusal by itself.
task automatic check_reset_values(input string where);
  for (int word = 0; word < WORDS; word++) begin
    logic [11:0] addr;
    logic [31:0] data;
    reg_info_t info;
    addr = 12'(4 * word);
    info = reg_info(addr);
    reg_read(addr, data);
    case (info.kind)
      KIND_RO, KIND_RC, KIND_W1C: begin
        logic [31:0] expected;
        expected = info.reset;

        // Edge counters run from the reset edge with every gate open
        if (info.name == "EDGES_LO") expected = 32'(apb_rsp_first - last_reset_edge);
        check(data == expected, $sformatf("%s: %s at 0x%03h reads 0x%08h, reset value 0x%08h", where, info.name, addr,
                                          data, expected));
      end
      default: ;
    endcase
  end
endtask

task automatic test_register_reset_values();
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.silent[s] = 1'b1;
  begin_test();
  check_reset_values("after reset");

  // Unaligned addresses are unmapped even inside a register
  for (int k = 0; k < 16; k++) reg_read_expect_refused(12'(4 * pick(0, 1023) + pick(1, 3)));
  reg_read_expect_refused(12'h001);
  reg_read_expect_refused(12'hFFF);
endtask

// Writes with random data and strobes to every setting, read back from the shadow
task automatic test_register_access_types();
  logic [31:0] data;
  logic [31:0] previous;
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.silent[s] = 1'b1;
  begin_test();

  // Settings and IRQ_MASK, byte strobes keep the bytes that are not written
  for (int word = 0; word < WORDS; word++) begin
    logic [11:0] addr;
    reg_info_t info;
    addr = 12'(4 * word);
    info = reg_info(addr);
    if (info.kind != KIND_SETTING && info.kind != KIND_RW) continue;
    for (int pass = 0; pass < 3; pass++) begin
      logic [31:0] value;
      logic [3:0] strb;
      value = $urandom();
      strb = pass == 0 ? 4'hF : 4'($urandom_range(15, 1));

      // A WINDOW below 1024 is refused, which the driver predicts
      reg_write(addr, value, strb);
      reg_read(addr, data);
    end
    reg_write(addr, info.reset);
  end

  // Read-only registers ignore writes and report them
  foreach (reg_list_ro[k]) begin
    reg_read(reg_list_ro[k], previous);
    reg_write_expect(reg_list_ro[k], 32'hFFFF_FFFF, 4'hF, 1'b1);
    if (reg_info(reg_list_ro[k]).name != "EDGES_LO" && reg_info(reg_list_ro[k]).name != "EDGES_HI")
      reg_read_check(reg_list_ro[k], previous, 32'hFFFF_FFFF, "read-only after a write");
  end

  // Write-one-to-clear: a dropped telemetry sample sets STATUS.TELEM_DROPPED
  u_telemetry.inject(3, 100, 100);
  cycles(4);
  reg_read_check(REG_STATUS, 32'(1 << ST_TELEM_DROPPED), 32'h3FF, "dropped sample");
  reg_read_check(REG_TELEM_DROPPED, 1);
  reg_write(REG_STATUS, 32'(1 << ST_TELEM_DROPPED), 4'b1110);
  reg_read_check(REG_STATUS, 32'(1 << ST_TELEM_DROPPED), 32'h3FF, "clear without its strobe");
  reg_write(REG_STATUS, 32'(1 << ST_TELEM_DROPPED), 4'b0001);
  reg_read_check(REG_STATUS, 0, 32'h3FF, "clear with its strobe");
  reg_read_check(REG_TELEM_DROPPED, 1);

  // The throttle pin is counted whether or not the DPC is enabled
  throttle_level = 1'b0;
  cycles(8);
  reg_read_check(REG_STATUS, 32'((1 << ST_THROTTLE) | (1 << ST_THROTTLE_NOW)), 32'h1F_03FF, "throttle held");
  throttle_level = 1'b1;
  cycles(8);
  reg_read_check(REG_STATUS, 32'(1 << ST_THROTTLE), 32'h1F_03FF, "throttle released");
  reg_read_check(REG_THROTTLE_COUNT, 1);
  reg_write(REG_STATUS, 32'h3FF);
  reg_read_check(REG_STATUS, 0, 32'h1F_03FF, "all sticky bits cleared");

  // A command write while the DPC is disabled moves every setting at once
  reg_write(domain_reg(0, DREG_SW_RATIO), 40000);
  reg_read_check(domain_reg(0, DREG_RATIO), RATIO_ONE);
  reg_write(REG_COMMIT, 1, 4'b1110);
  reg_read_check(REG_STATUS, 0, 32'(1 << ST_COMMIT_PENDING), "GO without its strobe");
  reg_read_check(REG_COMMIT, 0);
  commit_and_wait();
  reg_read_check(domain_reg(0, DREG_SW_RATIO), 40000);

  // Masking every sensor of a domain shows ALL_MASKED at once, enabled or not
  for (int k = 0; k < SENSORS_PER_DOMAIN; k++) reg_write(sensor_cfg_reg(k), 32'(1 << SENSOR_MASK_BIT));
  commit_and_wait();
  cycles(4);
  reg_read_check(REG_STATUS, 32'(1 << ST_ALL_MASKED), 32'(1 << ST_ALL_MASKED), "domain 0 masked");
  reg_read_check(domain_reg(0, DREG_STATUS), 32'(1 << DST_ALL_MASKED), 32'(1 << DST_ALL_MASKED), "domain 0 masked");
endtask

logic [11:0] reg_list_ro[$];

initial begin
  for (int word = 0; word < WORDS; word++) if (reg_info(12'(4 * word)).kind == KIND_RO) reg_list_ro.push_back(12'(4 * word));
end

task automatic test_refused_accesses();
  logic [31:0] data;
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.silent[s] = 1'b1;
  begin_test();

  // Gaps of the map and blocks the build does not have
  reg_read_expect_refused(12'h05C);
  reg_read_expect_refused(12'h074);
  reg_read_expect_refused(12'h0BC);
  reg_read_expect_refused(12'h0FC);
  reg_read_expect_refused(domain_reg(0, 6'h30));
  reg_read_expect_refused(icc_max_reg(NUM_RAILS));
  reg_read_expect_refused(icc_max_reg(3));
  reg_read_expect_refused(sensor_cfg_reg(NUM_SENSORS));
  reg_read_expect_refused(lowest_reg(NUM_SENSORS));
  reg_read_expect_refused(12'h380);
  reg_read_expect_refused(12'hFFC);
  if (NUM_DOMAINS < MAX_DOMAINS) begin
    reg_read_expect_refused(domain_reg(NUM_DOMAINS, DREG_SW_RATIO));
    reg_read_expect_refused(weight_reg(NUM_DOMAINS, 0));
    reg_write_expect(domain_reg(NUM_DOMAINS, DREG_SW_RATIO), 1024, 4'hF, 1'b1);
  end
  reg_write_expect(12'h05C, 32'hFFFF_FFFF, 4'hF, 1'b1);
  reg_write_expect(REG_CTRL + 12'h1, 32'hFFFF_FFFF, 4'hF, 1'b1);
  reg_read_check(REG_CTRL, 32'h2);

  // Read-only registers
  reg_write_expect(REG_ID, 0, 4'hF, 1'b1);
  reg_write_expect(REG_CAP_RATIO, 0, 4'hF, 1'b1);
  reg_write_expect(domain_reg(0, DREG_RATIO), 1024, 4'hF, 1'b1);
  reg_read_check(REG_ID, DPC_ID);
  reg_read_check(REG_CAP_RATIO, RATIO_ONE);

  // WINDOW below 1024 after the strobes
  reg_write_expect(REG_WINDOW, 1023, 4'hF, 1'b1);
  reg_write_expect(REG_WINDOW, 0, 4'b0001, 1'b0);
  reg_read_check(REG_WINDOW, 4096);
  reg_write_expect(REG_WINDOW, 0, 4'b0010, 1'b1);
  reg_write_expect(REG_WINDOW, 32'hFFFF_0000, 4'b1100, 1'b0);
  reg_read_check(REG_WINDOW, 4096);
  reg_write_expect(REG_WINDOW, 1024, 4'hF, 1'b0);
  reg_write_expect(REG_WINDOW, 65535, 4'hF, 1'b0);

  // Shadow writes while a commit is pending, in the longest window
  enable_dpc();
  reg_write(domain_reg(0, DREG_SW_RATIO), 30000);
  commit();
  reg_read_check(REG_STATUS, 32'(1 << ST_COMMIT_PENDING), 32'(1 << ST_COMMIT_PENDING), "commit pending");
  reg_write_expect(domain_reg(0, DREG_SW_RATIO), 20000, 4'hF, 1'b1);
  reg_write_expect(REG_PL1, 1000, 4'hF, 1'b1);
  reg_write_expect(REG_WINDOW, 100, 4'hF, 1'b1);
  reg_write_expect(weight_reg(0, 0), 7, 4'hF, 1'b1);
  reg_write_expect(REG_COMMIT, 1, 4'hF, 1'b0);
  reg_write_expect(REG_IRQ_MASK, 32'h3FF, 4'hF, 1'b0);
  reg_read_check(domain_reg(0, DREG_SW_RATIO), 30000);
  reg_read_check(REG_IRQ_MASK, 32'h3FF);
  while (commit_open) @(posedge clk);
  cycles(2);
  reg_read_check(REG_STATUS, 0, 32'(1 << ST_COMMIT_PENDING), "commit done");
  reg_write_expect(domain_reg(0, DREG_SW_RATIO), 20000, 4'hF, 1'b0);
  reg_read_check(domain_reg(0, DREG_SW_RATIO), 20000);
endtask

// Traffic that keeps every part of the DPC busy: droops, telemetry, throttle and APB
task automatic busy_setup();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    set_levels(d, 130, 140, 3);
    reg_write(domain_reg(d, DREG_HOLD), 40);
    for (int e = 0; e < NUM_EVENTS; e++) reg_write(weight_reg(d, e), 100 + 10 * e + d);
    reg_write(domain_reg(d, DREG_LEAKAGE), 5000);
    u_load.set_activity(d, 0.6);
  end
  reg_write(REG_WINDOW, 1024);
  reg_write(REG_RAMP_INTERVAL, 8);
  reg_write(REG_PL1, 300000);
  reg_write(REG_PL2, 400000);
  if (!pi_loaded) load_pi_gains();
  reg_write(REG_TAU, pi_tau);
  reg_write(REG_PI_GAIN, (pi_ki << 16) | (pi_kp & 32'hFFFF));
  reg_write(REG_PI_SHIFT, pi_shift);
  u_telemetry.start(97, 5);
  u_sensors.set_noise(4);
  enable_dpc(CTRL_W'((1 << CTRL_DROOP_EN) | (1 << CTRL_CAP_EN) | (1 << CTRL_PL1_EN) | (1 << CTRL_PL2_EN)));
endtask

// A reset with nothing else going on, from a busy state
task automatic test_reset_alone();
  begin_test();
  busy_setup();
  cycles(6000);
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.silent[s] = 1'b1;
  u_telemetry.start(0, 0);
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, 0.0);
  cycles(20);
  apply_reset(5);
  check_reset_values("after a reset alone");
  cycles(500);
endtask

// Reset in the middle of transfers, droops and a pending commit
task automatic test_reset_mid_traffic();
  longint when;
  begin_test();
  load_pi_gains();
  busy_setup();
  cycles(3000);
  reg_write(domain_reg(0, DREG_SW_RATIO), 30000);
  commit();
  when = cycle + pick(20, 60);
  fork
    begin
      u_power.set_ringing(0.04, 40);
      throttle_level = 1'b0;
      while (cycle < when + 10) begin
        logic [31:0] data;
        reg_read(12'(4 * pick(0, 1023)), data);
      end
    end
    begin
      at_cycle(when);
      rst_n <= 1'b0;
      throttle_level = 1'b1;
      cycles(3);
      rst_n <= 1'b1;
    end
  join
  u_power.set_ringing(0.0, 0);
  throttle_level = 1'b1;
  apb_predict = 1'b1;
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.silent[s] = 1'b1;
  u_telemetry.start(0, 0);
  u_telemetry.flush();
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, 0.0);
  cycles(10);
  reg_read_check(REG_STATUS, 0, 32'hFFFF_FFFF, "after the reset");
  reg_read_check(domain_reg(0, DREG_SW_RATIO), RATIO_ONE);

  // Everything works again
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.silent[s] = 1'b0;
  busy_setup();
  cycles(5000);
endtask

// Transfers whose access phase starts in the first cycle after reset
task automatic test_access_after_reset();
  logic [31:0] data;
  begin_test();
  busy_setup();
  cycles(2000);

  // Setup phase in the last cycle with reset asserted
  @(posedge clk);
  rst_n <= 1'b0;
  cycles(2);
  fork
    reg_read(REG_ID, data);
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
  join
  check(apb_rsp_first == last_reset_edge, $sformatf("read began its access phase in cycle %0d, reset edge %0d",
                                                    apb_rsp_first, last_reset_edge));
  check(data == DPC_ID, "ID read in the first cycle after reset");

  @(posedge clk);
  rst_n <= 1'b0;
  cycles(2);
  fork
    reg_write(domain_reg(0, DREG_SW_RATIO), 50000);
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
  join
  reg_read_check(domain_reg(0, DREG_SW_RATIO), 50000);

  // An access phase waiting through reset takes the first cycle after it as its first access cycle
  @(posedge clk);
  fork
    reg_read(REG_ID, data);
    begin
      @(posedge clk);
      rst_n <= 1'b0;
      cycles(3);
      rst_n <= 1'b1;
    end
  join
  check(apb_rsp_first == last_reset_edge, $sformatf("read waiting through reset began its access in cycle %0d",
                                                    apb_rsp_first));
  check(data == DPC_ID, "ID read after waiting through reset");

  // Setup phase in the first cycle after reset
  @(posedge clk);
  rst_n <= 1'b0;
  cycles(3);
  rst_n <= 1'b1;
  reg_write(REG_CTRL, 32'h3);
  commit();
  cycles(4);
  reg_read_check(REG_STATUS, 0, 32'(1 << ST_COMMIT_PENDING), "enabled at once");
  cycles(3000);
endtask
