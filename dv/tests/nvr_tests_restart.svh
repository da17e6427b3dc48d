// Soft-start restarts, reset release and the first sample of a soft start

// Rail 0 at the ports. The values are taken at the falling edge, so each one belongs to the
// cycle u_trace.cycle and no test thread races with them.
longint port_request = -1;
longint port_first_request = -1;
longint port_boundary = -1;
longint port_strobe = -1;
longint port_disable_done = -1;
longint port_enable_done = -1;
longint port_apb_done = -1;
longint port_duty_cycle = -1;
int port_duty = -1;
longint port_irq = -1;
int port_boundary_gap = 0;

always @(negedge clk) begin
  if (rst_n) begin
    if (vadc_start[0]) begin
      if (port_first_request < 0) port_first_request = u_trace.cycle;
      if (port_request >= 0 && u_trace.cycle - port_request == longint'(port_boundary_gap))
        port_boundary = u_trace.cycle - 1;
      port_request = u_trace.cycle;
    end
    if (vadc_valid[0]) port_strobe = u_trace.cycle;
    if (duty_valid[0] && port_duty_cycle < 0) begin
      port_duty_cycle = u_trace.cycle;
      port_duty = int'(duty[0]);
    end
    if (irq && port_irq < 0) port_irq = u_trace.cycle;
    if (psel && penable && pready) begin
      port_apb_done = u_trace.cycle;
      if (pwrite && !pslverr && paddr == rail_reg(0, RREG_CTRL)) begin
        if (pwdata[CTRL_EN_BIT]) port_enable_done = u_trace.cycle;
        else port_disable_done = u_trace.cycle;
      end
    end
  end
end

// Returns at the clock edge that starts the given cycle. A transfer asked for now has that cycle
// as its setup cycle, and a sample injected now is strobed in the cycle after it.
task automatic cycle_start(input longint target, input string label);
  @(negedge clk);
  check(u_trace.cycle < target, $sformatf("%s: cycle %0d already passed", label, target));
  while (u_trace.cycle < target - 1) @(negedge clk);
  @(posedge clk);
endtask

task automatic strobe_at(input longint target, input int code, input string label);
  cycle_start(target - 1, label);
  inject_sample(0, code);
  @(negedge clk);
  #1;
  check(port_strobe == target, $sformatf("%s: strobe in cycle %0d, planned for %0d", label, port_strobe, target));
endtask

task automatic wait_duty(input string label);
  for (int k = 0; k < 60 && port_duty_cycle < 0; k++) @(posedge clk);
  check(port_duty_cycle >= 0, $sformatf("%s: no duty after the sample", label));
endtask

// Droop at a restart near a period boundary. Rail 0 runs four phases at P 603, so step(4) is 150
// and the request of each boundary comes 153 cycles after the one before it, which marks the
// boundaries at the ports. Every current code gives 400 units a phase, a rail current of 1600 and
// with DROOP 0xC000 a droop of 1200 codes. The soft start that follows a restart must run with
// D = 0 until the current of one of its own boundaries arrives, so its first sample gives the
// preset duty.
localparam int RESTART_PERIOD = 603;
localparam int RESTART_STEP = 150;
localparam int RESTART_IADC_CODE = IADC_ZERO + 200;
localparam int RESTART_DROOP = 32'hC000;
localparam int RESTART_CODE = 1000;
localparam int RESTART_GAIN = 11185;
localparam int RESTART_UV = 900;
localparam int RESTART_UV_CODE = 500;

function automatic int restart_preset();
  return (RESTART_CODE * RESTART_GAIN) >> 12;
endfunction

// First sample 10 cycles into the soft start that began in the given cycle
task automatic restart_first_sample(input longint start, input string label);
  port_duty_cycle = -1;
  strobe_at(start + 6, RESTART_CODE, label);
  wait_duty(label);
  check(port_duty == restart_preset(), $sformatf("%s: first duty %0d for sample %0d, expected the preset %0d", label,
                                                 port_duty, RESTART_CODE, restart_preset()));
  $display("%s: first duty %0d", label, port_duty);
endtask

// Run for three periods, so that every phase has its average and the droop is in force, and show
// it with one sample at the target. Its error is -1200 codes, so its duty falls below the preset.
task automatic restart_run(input string label);
  wait_state(0, RAIL_RUN, 2000);
  cycles(3 * RESTART_PERIOD);
  check(port_boundary >= 0, $sformatf("%s: no boundary found from the requests", label));
  port_duty_cycle = -1;
  strobe_at(u_trace.cycle + 4, RESTART_CODE, label);
  wait_duty(label);
  check(port_duty < restart_preset(), $sformatf("%s: run duty %0d with droop, expected below the preset %0d", label,
                                                port_duty, restart_preset()));
endtask

function automatic longint boundary_ahead(input int margin);
  longint boundary;
  boundary = port_boundary;
  while (boundary < u_trace.cycle + margin) boundary += RESTART_PERIOD;
  return boundary;
endfunction

// EN cleared by a write that completes in cycle b + offset and set again by the next, back to back.
// The soft start begins 4 cycles after the first write and its first request follows one cycle
// after that (Sample grid).
task automatic restart_by_write(input int offset);
  string label;
  longint boundary;
  longint done;
  label = $sformatf("EN cleared in cycle b %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  boundary = boundary_ahead(40);
  done = boundary + offset;
  cycle_start(done - 2, label);
  apb_back_to_back = 1'b1;
  disable_rail(0);
  enable_rail(0);
  apb_back_to_back = 1'b0;
  port_first_request = -1;
  @(negedge clk);
  check(port_disable_done == done && port_enable_done == done + 3,
        $sformatf("%s: writes done in cycles %0d and %0d, planned for %0d and %0d", label, port_disable_done,
                  port_enable_done, done, done + 3));
  for (int k = 0; k < 10 && port_first_request < 0; k++) @(negedge clk);
  check(port_first_request == done + 5, $sformatf("%s: first request in cycle %0d, expected %0d", label,
                                                  port_first_request, done + 5));
  restart_first_sample(done + 4, label);
endtask

// A UV sample handed over in cycle b + offset. We poll STATUS back to back and put the first
// sample 10 cycles after the first read that shows the soft start.
task automatic restart_by_uv(input int offset);
  string label;
  longint boundary;
  longint seen;
  logic [31:0] status;
  label = $sformatf("UV handed over in cycle b %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  boundary = boundary_ahead(40);
  strobe_at(boundary + offset - 4, RESTART_UV_CODE, label);
  seen = -1;
  apb_back_to_back = 1'b1;
  for (int k = 0; k < 40 && seen < 0; k++) begin
    rd(rail_reg(0, RREG_STATUS), status);
    if (status[2:0] == RAIL_SOFT_START) seen = port_apb_done - 1;
  end
  apb_back_to_back = 1'b0;
  check(seen >= 0, $sformatf("%s: no soft start after the UV sample", label));
  latency_misses_expected[0]++;
  restart_first_sample(seen, label);
  rd_expect(rail_reg(0, RREG_FAULT_STATUS), FAULT_UV, 32'hF);
endtask

task automatic test_restart_droop_boundary();
  apply_reset();
  setup_phases();
  setup_map(NUM_PHASES'(4'hF), '0);
  setup_rail(0, RESTART_PERIOD, RESTART_CODE, 0, 1800, RESTART_UV);
  wr(rail_reg(0, RREG_UV), (1 << 16) | RESTART_UV);
  wr(rail_reg(0, RREG_DROOP), RESTART_DROOP);
  wr(rail_reg(0, RREG_FEEDFORWARD), RESTART_GAIN);
  commit(0);
  wr(rail_reg(0, RREG_VADC_TIMEOUT), 0);
  wr(rail_reg(0, RREG_HICCUP), 0);
  for (int p = 0; p < NUM_PHASES; p++) iadc_forced[p] = RESTART_IADC_CODE;
  port_boundary_gap = RESTART_PERIOD - 3 * RESTART_STEP;
  vadc_external[0] <= 1'b1;

  // First soft start
  port_first_request = -1;
  enable_rail(0);
  @(negedge clk);
  restart_first_sample(port_enable_done + 1, "first soft start");
  restart_run("first run");

  // Restarts by software
  for (int offset = -1; offset <= 0; offset++) begin
    restart_by_write(offset);
    restart_run("run after a restart by software");
  end

  // Hiccup restarts after UV
  for (int offset = -1; offset <= 1; offset++) begin
    restart_by_uv(offset);
    restart_run("run after a hiccup restart");
  end
  disable_rail(0);
  vadc_external[0] <= 1'b0;
endtask

// Accesses in the first cycle after reset. Reset is held for three cycles and the last of them is
// the setup cycle of one write, so its access phase starts in the first cycle after reset. The
// refusal rules then read the reset state, in which no commit is pending, bank 0 is active and no
// swap is pending, every rail is off, and every phase is healthy, assigned and on rail 0.
task automatic write_at_release(input logic [11:0] addr, input logic [31:0] data, output logic err);
  @(posedge clk);
  rst_n <= 1'b0;
  psel <= 1'b0;
  penable <= 1'b0;
  u_plant.discharge();
  @(posedge clk);
  mirror_reset();
  @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= addr;
  pwdata <= data;
  pstrb <= 4'hF;
  @(posedge clk);
  rst_n <= 1'b1;
  penable <= 1'b1;
  @(negedge clk);
  check(!pready, $sformatf("write 0x%08h to 0x%03h: PREADY in the first access cycle", data, addr));
  @(negedge clk);
  check(pready, $sformatf("write 0x%08h to 0x%03h: no PREADY in the second access cycle", data, addr));
  err = pslverr;
  @(posedge clk);
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
  if (!err) mirror_write(addr, data, 4'hF);
  @(posedge clk);
endtask

task automatic expect_release_write(input logic [11:0] addr, input logic [31:0] data, input logic refused,
                                    input string what);
  logic err;
  write_at_release(addr, data, err);
  check(err == refused, $sformatf("%s in the first cycle after reset: PSLVERR %b, expected %b", what, err, refused));
endtask

task automatic test_reset_release_first_access();
  logic [31:0] status;
  logic [31:0] coefficient;
  apply_reset();
  coefficient = 32'h0012_3456;

  // EN of rail 0, which has every phase healthy and assigned in the last reset cycle
  port_first_request = -1;
  expect_release_write(rail_reg(0, RREG_CTRL), 1 << CTRL_EN_BIT, 1'b0, "EN of rail 0");
  @(negedge clk);
  for (int k = 0; k < 10 && port_first_request < 0; k++) @(negedge clk);
  check(port_first_request == port_enable_done + 2,
        $sformatf("EN of rail 0 done in cycle %0d, first request in cycle %0d", port_enable_done, port_first_request));
  rd_expect(rail_reg(0, RREG_CTRL), 1 << CTRL_EN_BIT);
  rd(rail_reg(0, RREG_STATUS), status);
  check(status[2:0] == RAIL_SOFT_START || status[2:0] == RAIL_RUN,
        $sformatf("rail 0 state %0d after EN in the first cycle after reset", status[2:0]));
  disable_rail(0);

  // EN of rail 1, which has no phase in the reset map
  if (NUM_RAILS > 1) begin
    expect_release_write(rail_reg(1, RREG_CTRL), 1 << CTRL_EN_BIT, 1'b1, "EN of rail 1");
    rd_expect(rail_reg(1, RREG_CTRL), 0);
    rd_expect(rail_reg(1, RREG_STATUS), RAIL_OFF, 32'h7);
  end

  // Shadowed register, no commit pending
  expect_release_write(rail_reg(0, RREG_VTARGET), 1234, 1'b0, "VTARGET");
  rd_expect(rail_reg(0, RREG_VTARGET), 1234);

  // Coefficients, bank 0 active and no swap pending
  expect_release_write(coef_reg(0, 1, COEF_B0), coefficient, 1'b0, "b0 of bank 1");
  rd_expect(coef_reg(0, 1, COEF_B0), coefficient);
  expect_release_write(coef_reg(0, 0, COEF_B0), coefficient, 1'b1, "b0 of the active bank 0");
  rd_expect(coef_reg(0, 0, COEF_B0), 0);

  // Phase map, every rail off
  expect_release_write(REG_PHASE_ASSIGN, 32'h3, 1'b0, "PHASE_ASSIGN");
  rd_expect(REG_PHASE_ASSIGN, 32'h3);
  if (NUM_RAILS > 1) begin
    expect_release_write(REG_PHASE_RAIL, 32'h1, 1'b0, "PHASE_RAIL");
    rd_expect(REG_PHASE_RAIL, 32'h1);
  end
endtask

// STATUS.SLEW_DONE around the hand-over cycle h of the first soft-start sample. T is 0 before h,
// the sample's code in h, and with SLEW 0 the committed target from h + 1 on. SLEW_DONE follows
// T, its rise in cycle e sets IRQ_STATUS bit 7 at the edge that ends e, and o_irq follows one
// cycle later. Each run of the soft start reads one register in one cycle.
localparam int SLEW_FIRST_CODE = 1210;

function automatic int first_slew_value(input int target, input int offset);
  if (offset < 0) return 0;
  if (offset == 0) return SLEW_FIRST_CODE;
  return target;
endfunction

function automatic int first_slew_rise(input int target);
  for (int offset = 0; offset < 4; offset++)
    if (first_slew_value(target, offset) == target && first_slew_value(target, offset - 1) != target) return offset;
  return -1;
endfunction

task automatic slew_done_probe(input int target, input logic [11:0] addr, input int offset);
  string label;
  logic [31:0] data;
  longint start;
  longint handover;
  int rise;
  int expected;
  rise = first_slew_rise(target);
  label = $sformatf("VTARGET %0d, read of 0x%03h in cycle h %s %0d", target, addr, offset < 0 ? "-" : "+",
                    offset < 0 ? -offset : offset);
  wr(REG_IRQ_STATUS, 32'hFFF);
  cycles(4);
  port_irq = -1;
  enable_rail(0);
  @(negedge clk);
  start = port_enable_done + 1;
  handover = start + 24;
  strobe_at(handover - 4, SLEW_FIRST_CODE, label);
  cycle_start(handover + offset - 1, label);
  rd(addr, data);
  if (addr == rail_reg(0, RREG_STATUS)) begin
    expected = first_slew_value(target, offset) == target;
    check(data[STATUS_SLEW_DONE_BIT] == expected[0], $sformatf("%s: SLEW_DONE %b, expected %0d", label,
                                                               data[STATUS_SLEW_DONE_BIT], expected));
  end else if (addr == rail_reg(0, RREG_SLEW_VALUE)) begin
    expected = first_slew_value(target, offset);
    check(data == expected, $sformatf("%s: SLEW_VALUE %0d, expected %0d", label, data, expected));
  end else begin
    expected = offset > rise;
    check(data[IRQ_SLEW_DONE_LSB] == expected[0], $sformatf("%s: IRQ_STATUS 0x%03h, bit %0d expected %0d", label, data,
                                                            IRQ_SLEW_DONE_LSB, expected));
  end
  cycles(20);
  if (port_irq < 0) check(0, $sformatf("%s: o_irq stayed low, expected high from cycle h + %0d", label, rise + 2));
  else
    check(port_irq == handover + rise + 2, $sformatf("%s: o_irq high from cycle h + %0d, expected h + %0d", label,
                                                     port_irq - handover, rise + 2));
  disable_rail(0);
  cycles(20);
endtask

task automatic test_slew_done_first_sample();
  int rise;
  apply_reset();
  setup_phases();
  setup_default_map();
  setup_rail(0, 600, 0, 0, 1800, 0);
  wr(rail_reg(0, RREG_VADC_TIMEOUT), 0);
  wr(REG_IRQ_MASK, 1 << IRQ_SLEW_DONE_LSB);
  vadc_external[0] <= 1'b1;

  // VTARGET 0, then VTARGET equal to the first sample
  for (int target = 0; target <= SLEW_FIRST_CODE; target += SLEW_FIRST_CODE) begin
    if (target > 0) begin
      wr(rail_reg(0, RREG_VTARGET), target);
      commit(0);
    end
    rise = first_slew_rise(target);
    for (int offset = -1; offset <= 2; offset++) slew_done_probe(target, rail_reg(0, RREG_STATUS), offset);
    for (int offset = 0; offset <= 1; offset++) slew_done_probe(target, rail_reg(0, RREG_SLEW_VALUE), offset);
    for (int offset = rise; offset <= rise + 1; offset++) slew_done_probe(target, REG_IRQ_STATUS, offset);
  end
  vadc_external[0] <= 1'b0;
endtask
