// One-cycle resets of an enabled DPC

// Inputs from the first cycle after a reset, quiet so that every register keeps its reset value
task automatic quiet_inputs();
  for (int s = 0; s < NUM_SENSORS; s++) u_sensors.silent[s] = 1'b1;
  u_telemetry.start(0, 0);
  u_telemetry.flush();
  for (int d = 0; d < NUM_DOMAINS; d++) u_load.set_activity(d, 0.0);
endtask

// Holds i_rst_n low in the given cycle only, with the setup phase of a transfer in that cycle so
// that its access phase starts in the first cycle after the reset. The reset cycle still carries
// sensor codes, a dropped telemetry sample and a throttle pulse, none of which may be taken.
task automatic short_reset(input longint when, input logic write, input logic [11:0] addr, input logic [31:0] data,
                           output logic [31:0] rdata, output logic err);
  string access;
  access = write ? "write to" : "read of";
  at_cycle(when);
  $display("one-cycle reset in cycle %0d, %s 0x%03h (%s) in the first cycle after it", when, access, addr,
           reg_info(addr).name);
  rst_n <= 1'b0;
  throttle_level = 1'b0;
  u_telemetry.inject(3, 100, 100);
  fork
    apb_transfer(write, addr, data, 4'hF, rdata, err);
    begin
      @(posedge clk);
      rst_n <= 1'b1;
      throttle_level = 1'b1;
      quiet_inputs();
    end
  join
  check(last_reset_edge == when + 1, $sformatf("reset edge in cycle %0d, expected %0d", last_reset_edge, when + 1));
  check(apb_rsp_first == when + 1, $sformatf("access after the reset began in cycle %0d, expected %0d",
                                             apb_rsp_first, when + 1));
endtask

// Every register at its reset value, then the busy set-up again, checked by the model
task automatic restart_after_reset(input string where, input int run_cycles);
  check_reset_values(where);
  for (int s = 0; s < NUM_SENSORS; s++) begin
    u_sensors.silent[s] = 1'b0;
    u_sensors.forced[s] = -1;
  end
  busy_setup();
  cycles(run_cycles);
endtask

// First cycle of the window the mirror is in
function automatic longint window_start();
  return timer_cycle - window_timer;
endfunction

// Reset 100 cycles after the DPC is enabled, and in the first cycles of a window
task automatic test_short_reset_enabled();
  logic [31:0] data;
  logic err;
  longint enabled;
  begin_test();
  enable_dpc();
  enabled = window_start();
  short_reset(enabled + 100, 1'b0, REG_ID, 0, data, err);
  check(!err && data == DPC_ID, $sformatf("ID read in the first cycle after reset gave 0x%08h error %0d", data, err));
  restart_after_reset("reset 100 cycles after enable", 3000);

  // The first cycle of a window, then the second
  for (int offset = 0; offset < 2; offset++) begin
    longint start;
    start = window_end_from(cycle + 20) + 1;
    short_reset(start + offset, 1'b0, REG_STATUS, 0, data, err);
    check(!err && data == 0, $sformatf("STATUS read in the first cycle after reset gave 0x%08h error %0d", data, err));
    restart_after_reset($sformatf("reset in cycle %0d of a window", offset), 3000);
  end
endtask

// Reset in the middle of a window with events counting and telemetry flowing
task automatic test_short_reset_mid_window();
  logic [31:0] data;
  logic err;
  longint last;
  begin_test();
  busy_setup();
  cycles(3000);
  last = window_end_from(cycle + 600);
  short_reset(last - window_length / 2, 1'b1, domain_reg(0, DREG_SW_RATIO), 50000, data, err);
  check(!err && data == 0, $sformatf("SW_RATIO write in the first cycle after reset: error %0d data 0x%08h", err,
                                     data));
  reg_read_check(domain_reg(0, DREG_SW_RATIO), 50000, 32'hFFFF_FFFF, "written in the first cycle after reset");
  reg_read_check(REG_WINDOW_COUNT_LO, 0);
  reg_read_check(REG_WINDOW_EST, 0);
  restart_after_reset("reset mid-window", 5000);
endtask

// Reset while every domain holds its emergency ceiling
task automatic test_short_reset_emergency_hold();
  logic [31:0] data;
  logic err;
  int waited;
  begin_test();
  droop_settings(100, 0, 4, 16384, 49152, 3000);
  reg_write(REG_WINDOW, 1024);
  enable_dpc();
  cycles(200);
  for (int d = 0; d < NUM_DOMAINS; d++) pulse_code(d * SENSORS_PER_DOMAIN, 60, 4);
  waited = 0;
  while (!droop_alert && waited < 100) begin
    @(negedge clk);
    waited++;
  end
  check(droop_alert, "no droop alert after emergency codes");
  cycles(300);
  reg_read_check(domain_reg(0, DREG_STATUS), 32'(1 << DST_EMERGENCY), 32'(1 << DST_EMERGENCY), "before the reset");

  // Emergency codes go on up to the reset cycle
  force_all(60);
  short_reset(cycle + 10, 1'b0, domain_reg(0, DREG_STATUS), 0, data, err);
  check(!err && data == 0, $sformatf("DSTATUS read in the first cycle after reset gave 0x%08h error %0d", data,
                                     err));
  check(!droop_alert, "droop alert after the reset");
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    reg_read_check(domain_reg(d, DREG_RATIO), RATIO_ONE);
    reg_read_check(domain_reg(d, DREG_EMERG_EVENTS), 0);
  end
  restart_after_reset("reset in an emergency hold", 4000);
endtask

// Reset with a commit pending, far from its window end
task automatic test_short_reset_commit_pending();
  logic [31:0] data;
  logic err;
  longint last;
  begin_test();
  busy_setup();
  cycles(2000);
  if (window_end_from(cycle) - cycle < 200) cycles(300);
  reg_write(domain_reg(0, DREG_SW_RATIO), 30000);
  reg_write(REG_WINDOW, 2048);
  commit();
  reg_read_check(REG_STATUS, 32'(1 << ST_COMMIT_PENDING), 32'(1 << ST_COMMIT_PENDING), "commit pending");

  // A shadow write in the first cycle after the reset finds no commit pending
  short_reset(cycle + 4, 1'b1, domain_reg(0, DREG_SW_RATIO), 45000, data, err);
  check(!err, "shadow write in the first cycle after reset refused");
  reg_read_check(REG_STATUS, 0, 32'hFFFF_FFFF, "after the reset");
  reg_read_check(REG_WINDOW, 4096);
  restart_after_reset("reset with a commit pending", 4000);

  // A commit write in the first cycle after the reset starts a commit of its own
  reg_write(domain_reg(0, DREG_SW_RATIO), 20000);
  commit();
  last = window_end_from(cycle + 100);
  short_reset(last - 50, 1'b1, REG_COMMIT, 1, data, err);
  check(!err, "commit write in the first cycle after reset refused");
  reg_read_check(domain_reg(0, DREG_SW_RATIO), RATIO_ONE);
  reg_read_check(domain_reg(0, DREG_RATIO), RATIO_ONE);
  restart_after_reset("reset with a second commit pending", 4000);
endtask

// Reset in the last cycle of a window with a commit pending, in the computation that follows
// and in the cycle before its publish
task automatic test_short_reset_window_end();
  logic [31:0] data;
  logic err;
  longint last;
  begin_test();
  busy_setup();
  cycles(3000);

  // The window end edge meets the reset and the pending commit, and reset wins
  reg_write(domain_reg(0, DREG_SW_RATIO), 30000);
  last = window_end_from(cycle + 40);
  reg_write_at(last - 10, REG_COMMIT, 1);
  short_reset(last, 1'b0, domain_reg(0, DREG_SW_RATIO), 0, data, err);
  check(!err && data == RATIO_ONE, $sformatf("SW_RATIO read in the first cycle after reset gave 0x%08h error %0d",
                                             data, err));
  restart_after_reset("reset in the last cycle of a window", 4000);

  // Halfway through the computation of a window
  last = window_end_from(cycle + 20);
  short_reset(last + 64, 1'b0, REG_WINDOW_COUNT_LO, 0, data, err);
  check(!err && data == 0, $sformatf("WINDOW_COUNT_LO read in the first cycle after reset gave 0x%08h", data));
  restart_after_reset("reset during a window computation", 4000);

  // The publish edge is the reset edge
  last = window_end_from(cycle + 20);
  short_reset(last + 128, 1'b0, REG_WINDOW_EST, 0, data, err);
  check(!err && data == 0, $sformatf("WINDOW_EST read in the first cycle after reset gave 0x%08h", data));
  restart_after_reset("reset at a publish edge", 4000);
endtask
