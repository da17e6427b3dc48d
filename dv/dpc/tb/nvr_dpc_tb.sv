// DPC top-level testbench
`timescale 1ps / 1ps

module nvr_dpc_tb
  import nvr_dpc_pkg::*;
  import nvr_dpc_tb_pkg::*;
#(
  parameter int NUM_DOMAINS = 4,
  parameter int SENSORS_PER_DOMAIN = 4,
  parameter int NUM_EVENTS = 8,
  parameter int NUM_RAILS = 2
) ();

  localparam int NUM_SENSORS = NUM_DOMAINS * SENSORS_PER_DOMAIN;
  localparam int HALF_PERIOD = 833;

  // Clock and cycle count. Cycle k begins with rising edge k, and the count moves before the
  // edge so that every process woken by the edge reads the new cycle.
  logic clk = 1'b0;
  longint cycle = -1;
  time rise_time = 0;
  time fall_time = 0;
  initial begin
    forever begin
      #(HALF_PERIOD);
      cycle++;
      rise_time = $time;
      clk = 1'b1;
      #(HALF_PERIOD);
      fall_time = $time;
      clk = 1'b0;
    end
  end

  // Reset, driven with nonblocking assignments at the rising edge
  logic rst_n = 1'b0;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic pslverr;
  logic [31:0] prdata;

  // Other ports
  logic [NUM_DOMAINS-1:0] domain_clk;
  logic [NUM_SENSORS-1:0] sensor_valid;
  logic [NUM_SENSORS*CODE_W-1:0] sensor_code;
  logic [NUM_DOMAINS*NUM_EVENTS-1:0] events;
  logic telem_valid;
  logic [RAIL_INDEX_W-1:0] telem_rail;
  logic [TELEM_W-1:0] telem_voltage;
  logic [TELEM_W-1:0] telem_current;
  logic throttle_n = 1'b1;
  logic droop_alert;
  logic irq;
  logic [NUM_DOMAINS-1:0] trace_ratio_valid;
  logic [NUM_DOMAINS*RATIO_W-1:0] trace_ratio;
  logic trace_window_valid;
  logic [ENERGY_W-1:0] trace_window_estimate;
  logic [ENERGY_W-1:0] trace_window_measured;
  logic [RATIO_W-1:0] trace_window_cap;

  nvr_dpc_top #(
    .NUM_DOMAINS       (NUM_DOMAINS),
    .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN),
    .NUM_EVENTS        (NUM_EVENTS),
    .NUM_RAILS         (NUM_RAILS)
  ) dut (
    .i_clk                  (clk),
    .i_rst_n                (rst_n),
    .i_psel                 (psel),
    .i_penable              (penable),
    .i_pwrite               (pwrite),
    .i_paddr                (paddr),
    .i_pwdata               (pwdata),
    .i_pstrb                (pstrb),
    .i_pprot                (pprot),
    .o_pready               (pready),
    .o_pslverr              (pslverr),
    .o_prdata               (prdata),
    .o_domain_clk           (domain_clk),
    .i_sensor_valid         (sensor_valid),
    .i_sensor_code          (sensor_code),
    .i_event                (events),
    .i_telem_valid          (telem_valid),
    .i_telem_rail           (telem_rail),
    .i_telem_voltage        (telem_voltage),
    .i_telem_current        (telem_current),
    .i_throttle_n           (throttle_n),
    .o_droop_alert          (droop_alert),
    .o_irq                  (irq),
    .o_trace_ratio_valid    (trace_ratio_valid),
    .o_trace_ratio          (trace_ratio),
    .o_trace_window_valid   (trace_window_valid),
    .o_trace_window_estimate(trace_window_estimate),
    .o_trace_window_measured(trace_window_measured),
    .o_trace_window_cap     (trace_window_cap)
  );

  // Workloads, power delivery, sensors and telemetry
  real domain_current[NUM_DOMAINS];
  real local_volts[NUM_DOMAINS];
  real core_volts;
  real core_amps;

  nvr_dpc_tb_load #(
    .NUM_DOMAINS(NUM_DOMAINS),
    .NUM_EVENTS (NUM_EVENTS)
  ) u_load (
    .i_clk       (clk),
    .i_domain_clk(domain_clk),
    .o_event     (events),
    .o_current   (domain_current)
  );

  nvr_dpc_tb_power #(
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_power (
    .i_clk    (clk),
    .i_current(domain_current)
  );

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) local_volts[d] = u_power.local_volts[d];
    core_volts = u_power.die_volts;
    core_amps = u_power.package_current;
  end

  nvr_dpc_tb_sensors #(
    .NUM_DOMAINS       (NUM_DOMAINS),
    .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN)
  ) u_sensors (
    .i_clk  (clk),
    .i_cycle(cycle),
    .i_volts(local_volts),
    .o_valid(sensor_valid),
    .o_code (sensor_code)
  );

  nvr_dpc_tb_telemetry #(
    .NUM_RAILS(NUM_RAILS)
  ) u_telemetry (
    .i_clk       (clk),
    .i_cycle     (cycle),
    .i_core_volts(core_volts),
    .i_core_amps (core_amps),
    .o_valid     (telem_valid),
    .o_rail      (telem_rail),
    .o_voltage   (telem_voltage),
    .o_current   (telem_current)
  );

  // Throttle pin, driven synchronously 1 ps after the edge
  logic throttle_level = 1'b1;
  always @(posedge clk) begin
    #1;
    throttle_n = throttle_level;
  end

  nvr_dpc_tb_trace #(
    .NUM_DOMAINS       (NUM_DOMAINS),
    .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN),
    .NUM_EVENTS        (NUM_EVENTS),
    .NUM_RAILS         (NUM_RAILS)
  ) u_trace (
    .i_clk            (clk),
    .i_cycle          (cycle),
    .i_rst_n          (rst_n),
    .i_psel           (psel),
    .i_penable        (penable),
    .i_pwrite         (pwrite),
    .i_paddr          (paddr),
    .i_pwdata         (pwdata),
    .i_pstrb          (pstrb),
    .i_pready         (pready),
    .i_pslverr        (pslverr),
    .i_prdata         (prdata),
    .i_domain_clk     (domain_clk),
    .i_sensor_valid   (sensor_valid),
    .i_sensor_code    (sensor_code),
    .i_event          (events),
    .i_telem_valid    (telem_valid),
    .i_telem_rail     (telem_rail),
    .i_telem_voltage  (telem_voltage),
    .i_telem_current  (telem_current),
    .i_throttle_n     (throttle_n),
    .i_droop_alert    (droop_alert),
    .i_irq            (irq),
    .i_ratio_valid    (trace_ratio_valid),
    .i_ratio          (trace_ratio),
    .i_window_valid   (trace_window_valid),
    .i_window_estimate(trace_window_estimate),
    .i_window_measured(trace_window_measured),
    .i_window_cap     (trace_window_cap)
  );

  int errors = 0;

  // Register mirror, APB master and common tasks
  `include "nvr_dpc_tb_tasks.svh"

  // Port monitors
  `include "nvr_dpc_tb_monitors.svh"

  // Tests
  `include "nvr_dpc_tests.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    test_name = name;
    $display("TEST %s start", name);
    #1;
    if (!test_started) begin
      check(0, $sformatf("unknown test '%s'", name));
      finish_test();
    end
  end

  // Watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 2000000;
    repeat (limit) @(posedge clk);
    check(0, $sformatf("watchdog: test still running after %0d cycles", limit));
    finish_test();
  end

endmodule
