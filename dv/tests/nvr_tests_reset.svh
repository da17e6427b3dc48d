// One-cycle resets of running rails

// Registers at their reset values, from the register map
localparam logic [31:0] RESET_DUTY_LIMIT = 32'hE000_0000;
localparam logic [31:0] RESET_PWM_TIMING = 32'h0408_1010;
localparam logic [31:0] RESET_PHASE_CTRL = 32'h0004_04C1;
localparam logic [31:0] RESET_VTRIM = 32'h4000_0000;
localparam logic [31:0] RESET_ITRIM = 32'h1000_0000;

function automatic logic [31:0] rail_status_reset(input int rail);
  return rail == 0 ? {4'h0, 4'(NUM_PHASES), 4'(NUM_PHASES), 20'h00600} : 32'h0000_0600;
endfunction

task automatic expect_map_reset_values(input string where);
  logic [31:0] expected[logic [11:0]];
  expected[REG_IRQ_STATUS] = 0;
  expected[REG_IRQ_MASK] = 0;
  expected[REG_PHASE_ASSIGN] = (1 << NUM_PHASES) - 1;
  expected[REG_PHASE_RAIL] = 0;
  expected[REG_PHASE_ISO] = 0;
  expected[REG_IADC_CFG] = 64 << 8;
  expected[REG_DEAD_CFG] = 0;
  expected[REG_FAULT_LOG] = 0;
  expected[REG_FAULT_LOG_STATUS] = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    expected[rail_reg(r, RREG_CTRL)] = 0;
    expected[rail_reg(r, RREG_STATUS)] = rail_status_reset(r);
    expected[rail_reg(r, RREG_PERIOD)] = 600;
    expected[rail_reg(r, RREG_VTARGET)] = 0;
    expected[rail_reg(r, RREG_SLEW)] = 0;
    expected[rail_reg(r, RREG_DROOP)] = 0;
    expected[rail_reg(r, RREG_DUTY_LIMIT)] = RESET_DUTY_LIMIT;
    expected[rail_reg(r, RREG_BOOST)] = 0;
    expected[rail_reg(r, RREG_OV)] = 32'hFFF;
    expected[rail_reg(r, RREG_UV)] = 0;
    expected[rail_reg(r, RREG_PWM_TIMING)] = RESET_PWM_TIMING;
    expected[rail_reg(r, RREG_PWM_MODE)] = 0;
    expected[rail_reg(r, RREG_PHASE_CTRL)] = RESET_PHASE_CTRL;
    expected[rail_reg(r, RREG_PHASE_LEVEL)] = 0;
    expected[rail_reg(r, RREG_SHARE)] = 0;
    expected[rail_reg(r, RREG_BANK)] = 0;
    expected[rail_reg(r, RREG_VTRIM)] = RESET_VTRIM;
    expected[rail_reg(r, RREG_VADC_TIMEOUT)] = 128;
    expected[rail_reg(r, RREG_HICCUP)] = 64;
    expected[rail_reg(r, RREG_TELEM_CFG)] = 4;
    expected[rail_reg(r, RREG_TELEM_V)] = 0;
    expected[rail_reg(r, RREG_TELEM_I)] = 0;
    expected[rail_reg(r, RREG_SLEW_VALUE)] = 0;
    expected[rail_reg(r, RREG_OVERRUN)] = 0;
    expected[rail_reg(r, RREG_FAULT_STATUS)] = 0;
    expected[rail_reg(r, RREG_WINDOW)] = 32'hFFF;
    expected[rail_reg(r, RREG_FAST_ADD)] = 0;
    expected[rail_reg(r, RREG_FEEDFORWARD)] = 0;
    for (int b = 0; b < 2; b++) for (int k = 0; k < NUM_COEFS; k++) expected[coef_reg(r, b, k)] = 0;
  end
  for (int p = 0; p < NUM_PHASES; p++) begin
    expected[phase_reg(p, PREG_ITRIM)] = RESET_ITRIM;
    expected[phase_reg(p, PREG_OC_LIMIT)] = 32'h3FF;
    expected[phase_reg(p, PREG_WEIGHT)] = 32'h4000;
    expected[phase_reg(p, PREG_STATUS)] = 0;
    expected[phase_reg(p, PREG_CURRENT)] = 0;
    expected[phase_reg(p, PREG_OC_COUNT)] = 0;
    expected[phase_reg(p, PREG_TRIM)] = 0;
  end
  foreach (expected[addr]) begin
    logic [31:0] data;
    rd(addr, data);
    check(data == expected[addr], $sformatf("%s: 0x%03h reads 0x%08h, reset value 0x%08h", where, addr, data,
                                            expected[addr]));
  end
endtask

// Registered outputs in the given cycle after the reset, sampled at the edge that ends it
function automatic void check_quiet(input string where, input int after);
  check(pwm_high == '0 && pwm_low == '0 && stage_en == '0 && vadc_start == '0 && duty_valid == '0 && !irq,
        $sformatf("%s: outputs in cycle %0d after reset: high %h low %h en %h start %b duty %b irq %b", where, after,
                  pwm_high, pwm_low, stage_en, vadc_start, duty_valid, irq));
endfunction

// The rails stay off after a reset, and no duty of a sample from before it comes out
task automatic expect_quiet_after_reset(input int length, input string where);
  int driven;
  driven = 0;
  for (int k = 0; k < length; k++) begin
    @(posedge clk);
    if (vadc_start != '0 || stage_en != '0 || pwm_high != '0 || pwm_low != '0 || duty_valid != '0 || irq) driven++;
  end
  check(driven == 0, $sformatf("%s: outputs active in %0d of the %0d cycles after the reset", where, driven, length));
endtask

// Called at the edge that starts cycle c - 3. A write to IRQ_MASK runs from c - 3 to c - 1,
// i_rst_n is low in cycle c alone, and the setup phase of the given access is in cycle c too, so
// its access phase starts in the first cycle after the reset. The mask write makes o_irq follow
// every status bit up to the reset edge.
task automatic short_reset(input logic write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [31:0] expected, input string where);
  string access;
  access = write ? "write to" : "read of";
  $display("one-cycle reset %s, %s 0x%03h in the first cycle after it", where, access, addr);

  // Back-to-back write up to the reset cycle
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= REG_IRQ_MASK;
  pwdata <= 32'h0000_0FFF;
  pstrb <= 4'hF;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  check(!pready, $sformatf("%s: PREADY in the first access cycle of the IRQ_MASK write", where));
  @(posedge clk);
  check(pready && !pslverr, $sformatf("%s: IRQ_MASK write before the reset ended with PREADY %b PSLVERR %b", where,
                                      pready, pslverr));

  // Reset cycle, with the setup phase of the next transfer
  rst_n <= 1'b0;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= addr;
  pwdata <= data;
  pstrb <= write ? 4'hF : 4'h0;
  @(posedge clk);
  mirror_reset();
  rst_n <= 1'b1;
  penable <= 1'b1;

  // First cycle after the reset, every registered output at its reset value
  @(posedge clk);
  check(!pready && !pslverr, $sformatf("%s: PREADY %b PSLVERR %b in the first access cycle after reset", where,
                                       pready, pslverr));
  check_quiet(where, 1);
  @(posedge clk);
  check_quiet(where, 2);
  check(pready && !pslverr, $sformatf("%s: %s 0x%03h after reset ended with PREADY %b PSLVERR %b", where, access,
                                      addr, pready, pslverr));
  if (!write)
    check(prdata == expected, $sformatf("%s: read of 0x%03h in the first cycle after reset gave 0x%08h, expected 0x%08h",
                                        where, addr, prdata, expected));
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
  @(posedge clk);
  check_quiet(where, 3);
  if (write) mirror_write(addr, data, 4'hF);
endtask

// Reset checks, then a soft start that regulates again
task automatic after_short_reset(input string where);
  expect_quiet_after_reset(2000, where);
  expect_map_reset_values(where);
  running_rails();
  settle();
  for (int r = 0; r < NUM_RAILS; r++) window(r, 1540, 1660);
  cycles(10000);
  for (int r = 0; r < NUM_RAILS; r++) window_off(r);
endtask

// Edge that starts the given cycle of the master count of a rail
task automatic wait_count(input int rail, input int count);
  int period;
  period = active[rail][RREG_PERIOD/4] & 32'h7FF;
  wait_grid(rail, (count + period - 1) % period);
endtask

// Edge that starts cycle c - 3 for a reset in cycle c, the given distance (3 or more) after the
// strobe that answers the rail's next request. The ADC model answers VADC latency cycles after
// the request cycle, and the strobe is checked where it falls.
task automatic wait_strobe_distance(input int rail, input int distance);
  int strobe;
  do @(negedge clk); while (!vadc_start[rail]);
  strobe = 1 + vadc_latency[rail];
  fork
    begin
      repeat (strobe) @(negedge clk);
      check(vadc_valid[rail], $sformatf("rail %0d: no voltage strobe %0d cycles after its request", rail, strobe));
    end
  join_none
  repeat (strobe + distance - 3) @(posedge clk);
endtask

task automatic test_short_reset_boundary();
  int period;
  apply_reset();
  running_rails();
  period = active[0][RREG_PERIOD/4] & 32'h7FF;

  // The boundary cycle of rail 0, TIME restarts from 0 at the reset edge
  wait_count(0, period - 3);
  short_reset(1'b0, REG_TIME, 0, 0, "in a boundary cycle");
  after_short_reset("boundary cycle");

  // The last cycle of a period of the last rail, so the reset edge takes the boundary's place
  wait_count(NUM_RAILS - 1, period - 4);
  short_reset(1'b0, rail_reg(NUM_RAILS - 1, RREG_STATUS), 0, rail_status_reset(NUM_RAILS - 1),
              "before a boundary");
  after_short_reset("before a boundary");
endtask

// The trimmed sample reaches the compensator 4 cycles after its strobe
task automatic test_short_reset_hand_over();
  apply_reset();
  running_rails();
  wait_strobe_distance(0, 4);
  short_reset(1'b1, rail_reg(0, RREG_VTARGET), 1234, 0, "in a sample hand-over");
  rd_expect(rail_reg(0, RREG_VTARGET), 1234);
  rd_expect(rail_reg(0, RREG_SLEW_VALUE), 0);
  wr(rail_reg(0, RREG_VTARGET), 0);
  after_short_reset("sample hand-over");

  // One cycle earlier, the edge that would hand the sample over is the reset edge
  wait_strobe_distance(NUM_RAILS - 1, 3);
  short_reset(1'b0, rail_reg(NUM_RAILS - 1, RREG_OVERRUN), 0, 0, "before a sample hand-over");
  after_short_reset("before a sample hand-over");
endtask

// A sample in the compensator and its duty not yet out
task automatic test_short_reset_mid_update();
  apply_reset();
  running_rails();
  wait_strobe_distance(0, 12);
  short_reset(1'b0, rail_reg(0, RREG_STATUS), 0, rail_status_reset(0), "during a compensator update");
  after_short_reset("compensator update");

  // In the cycle before the duty comes out
  wait_strobe_distance(0, 17);
  short_reset(1'b0, rail_reg(0, RREG_TELEM_V), 0, 0, "before a duty");
  after_short_reset("before a duty");
endtask

// A commit and a slew in progress, then a shadow write in the first cycle after the reset
task automatic test_short_reset_commit_pending();
  int period;
  apply_reset();
  running_rails();
  period = active[0][RREG_PERIOD/4] & 32'h7FF;
  wr(rail_reg(0, RREG_SLEW), 200);
  wr(rail_reg(0, RREG_VTARGET), 1650);
  commit(0);
  cycles(500);
  rd_expect(rail_reg(0, RREG_STATUS), 0, 1 << STATUS_SLEW_DONE_BIT);
  wait_count(0, period / 2);
  wr(rail_reg(0, RREG_VTARGET), 1600);
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);
  rd_expect(rail_reg(0, RREG_STATUS), 1 << STATUS_COMMIT_PENDING_BIT, 1 << STATUS_COMMIT_PENDING_BIT);
  short_reset(1'b1, rail_reg(0, RREG_VTARGET), 1234, 0, "with a commit pending");
  rd_expect(rail_reg(0, RREG_VTARGET), 1234);
  rd_expect(rail_reg(0, RREG_CTRL), 0);
  rd_expect(rail_reg(0, RREG_SLEW_VALUE), 0);
  wr(rail_reg(0, RREG_VTARGET), 0);
  after_short_reset("commit pending");
endtask

// Phase 0 driving its high side
task automatic test_short_reset_mid_pulse();
  apply_reset();
  running_rails();
  @(negedge clk);
  while (!pwm_high[0]) @(negedge clk);
  @(posedge clk);
  short_reset(1'b0, phase_reg(0, PREG_STATUS), 0, 0, "in a high-side pulse");
  after_short_reset("high-side pulse");
endtask
