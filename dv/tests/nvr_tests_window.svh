// OV and UV window of rail 0 through load steps and releases at the edges of phase management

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

// The UV code of the window tests, 0.65 V
localparam int LIGHT_UV = 1300;
localparam int LIGHT_CYCLES = 60000;

// Voltage samples of rail 0 against the UV code while watched, stopped by the rail-fault interrupt
logic light_sample_watch = 1'b0;
int light_sample_lowest;
int light_samples_low;

always @(posedge clk) begin
  if (light_sample_watch && irq) light_sample_watch = 1'b0;
  if (light_sample_watch && vadc_valid[0]) begin
    if (int'(vadc_data[0]) < light_sample_lowest) light_sample_lowest = int'(vadc_data[0]);
    if (int'(vadc_data[0]) < LIGHT_UV) begin
      light_samples_low++;
      if (light_samples_low <= 4)
        $display("ERROR sample %0d below the UV code %0d at cycle %0d", vadc_data[0], LIGHT_UV, u_trace.cycle);
    end
  end
end

// FEEDFORWARD at 0, so the rail has no legal VIN_GAIN, and diode emulation. The rail sheds to one
// phase at 20 A, carries a light load on that phase for 100 us, and then takes 20 A per phase of
// the build in one cycle, which must bring a fast add to PHASE_MAX.
task automatic light_load_step(input real light, input int seed);
  string where;
  where = $sformatf("%0.1f A, seed %0d", light, seed);
  window_watch_to_fault = 1'b1;
  window_rail_setup();
  fast_jitter_state = seed;
  wr(rail_reg(0, RREG_FEEDFORWARD), 0);
  wr(rail_reg(0, RREG_PWM_MODE), 1);
  fast_step_enable();
  wait_last_shed(where);
  u_plant.set_load(0, light, 0.0);
  $display("%s: light load from cycle %0d", where, u_trace.cycle);
  cycles(LIGHT_CYCLES);

  // Bound: the rail's own UV code. Two samples below it in a row trip UV, and the plant window of
  // fast_step_end holds the output between the UV and OV codes as well.
  fast_watch_start();
  light_sample_lowest = 4095;
  light_samples_low = 0;
  light_sample_watch = 1'b1;
  u_plant.set_load(0, fast_heavy(), 0.0);
  $display("%s: load step to %0.0f A in cycle %0d", where, fast_heavy(), u_trace.cycle);
  expect_filled(where);
  fast_step_end(where);
  light_sample_watch = 1'b0;
  $display("%s: lowest sample %0d after the step", where, light_sample_lowest);
  check(light_samples_low == 0, $sformatf("%s: %0d samples below the UV code %0d, lowest %0d", where,
                                          light_samples_low, LIGHT_UV, light_sample_lowest));
endtask

// Light loads and ADC timing seeds, each from reset
localparam int LIGHT_RUNS = 5;
localparam real LIGHT_AMPS[LIGHT_RUNS] = '{1.0, 0.0, 0.5, 1.0, 2.0};
localparam int LIGHT_SEEDS[LIGHT_RUNS] = '{5, 2, 1, 1, 4};

task automatic test_fast_add_after_light_load();
  for (int k = 0; k < LIGHT_RUNS; k++) light_load_step(LIGHT_AMPS[k], LIGHT_SEEDS[k]);
endtask
