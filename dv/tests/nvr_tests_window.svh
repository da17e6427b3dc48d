// OV and UV window of rail 0 through a step as the last shed ends and a release on two phases

localparam int WINDOW_SLEW = 32'h0800;
localparam int WINDOW_UV_COUNT = 2;
localparam int WINDOW_SEED = 1;

// The watch ends with the rail-fault interrupt, so that the extremes are those of run and not of
// the crowbar or the hiccup after it
logic window_watch_to_fault = 1'b0;

always @(posedge clk) if (window_watch_to_fault && irq) fast_watch = 1'b0;

// Rail 0 at 2 MHz with every phase of the build, the reset DUTY_LIMIT, UV after two samples and
// jittered ADC timing. Nothing is committed yet.
task automatic window_rail_setup();
  fast_rail_setup(1800, 1300, WINDOW_SLEW);
  wr(rail_reg(0, RREG_DUTY_LIMIT), RST_DUTY_LIMIT);
  wr(rail_reg(0, RREG_UV), (WINDOW_UV_COUNT << 16) | 1300);
  fast_jitter_state = WINDOW_SEED;
  fast_jitter = 1'b1;
endtask

// Shed to one phase, polled on STATUS, then the cycle the last shed phase's enable falls
task automatic wait_last_shed(input string where);
  int count;
  int waited;
  count = NUM_PHASES;
  waited = 0;
  while (count > 1 && waited < 100000) begin
    read_active_count(0, count);
    waited += 3;
  end
  check(count == 1, $sformatf("%s: %0d phases after %0d cycles at %0.0f A", where, count, waited, FAST_LIGHT));
  while ($countones(stage_en & rail_phases(0)) > 1) @(posedge clk);
  $display("%s: last shed enable low in cycle %0d", where, u_trace.cycle);
endtask

// Step from 20 A to 20 A per phase of the build at 0, 1 and 2 sample events after the last
// shed phase's enable falls, where Nd and then G(Nd) drop, and once 3000 cycles after it
task automatic test_load_step_as_shed_ends();
  window_watch_to_fault = 1'b1;
  for (int delay = 0; delay <= 3; delay++) begin
    string where;
    where = delay < 3 ? $sformatf("step %0d samples after the last shed", delay) :
                        "step 3000 cycles after the last shed";
    window_rail_setup();
    fast_step_enable();
    wait_last_shed(where);
    if (delay < 3) begin
      for (int k = 0; k < delay; k++) begin
        @(posedge clk);
        while (!vadc_start[0]) @(posedge clk);
      end
    end else begin
      cycles(3000);
    end
    u_plant.set_load(0, fast_heavy(), 0.0);
    $display("%s: load step to %0.0f A in cycle %0d", where, fast_heavy(), u_trace.cycle);
    expect_filled(where);
    fast_step_end(where);
  end
endtask

// Two phases drive with AUTO clear, so Nd stays at 2 and G(Nd) never changes. The load is
// released in one cycle after 200 periods at 60 A in run.
localparam real RELEASE_LOAD = 60.0;
localparam int RELEASE_PERIODS = 200;
localparam int RELEASE_PHASE_CTRL = (1 << 16) | (2 << 8) | (2 << 4) | 1;

task automatic test_load_release_two_phases();
  real remaining[3] = '{0.0, 2.0, 4.0};
  window_watch_to_fault = 1'b1;
  foreach (remaining[k]) begin
    string where;
    where = $sformatf("release from %0.0f A to %0.0f A", RELEASE_LOAD, remaining[k]);
    window_rail_setup();
    wr(rail_reg(0, RREG_PHASE_CTRL), RELEASE_PHASE_CTRL);
    commit(0);
    u_plant.set_load(0, RELEASE_LOAD, 0.0);
    enable_rail(0);
    wait_state(0, RAIL_RUN);
    arm_irq(1 << IRQ_RAIL_FAULT_LSB);
    window(0, 1300, 1800);
    cycles(RELEASE_PERIODS * 300);
    wait_driving(2, 0, where);
    fast_watch_start();
    u_plant.set_load(0, remaining[k], 0.0);
    $display("%s: load release in cycle %0d", where, u_trace.cycle);
    fast_step_end(where);
  end
endtask
