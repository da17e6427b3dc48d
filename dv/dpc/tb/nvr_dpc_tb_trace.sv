// Port trace for the reference model
module nvr_dpc_tb_trace
  import nvr_dpc_pkg::*;
#(
  parameter int NUM_DOMAINS = 4,
  parameter int SENSORS_PER_DOMAIN = 4,
  parameter int NUM_EVENTS = 8,
  parameter int NUM_RAILS = 2,
  localparam int NUM_SENSORS = NUM_DOMAINS * SENSORS_PER_DOMAIN
) (
  input logic                                i_clk,
  input longint                              i_cycle,
  input logic                                i_rst_n,
  input logic                                i_psel,
  input logic                                i_penable,
  input logic                                i_pwrite,
  input logic [                        11:0] i_paddr,
  input logic [                        31:0] i_pwdata,
  input logic [                         3:0] i_pstrb,
  input logic                                i_pready,
  input logic                                i_pslverr,
  input logic [                        31:0] i_prdata,
  input logic [             NUM_DOMAINS-1:0] i_domain_clk,
  input logic [             NUM_SENSORS-1:0] i_sensor_valid,
  input logic [           NUM_SENSORS*8-1:0] i_sensor_code,
  input logic [  NUM_DOMAINS*NUM_EVENTS-1:0] i_event,
  input logic                                i_telem_valid,
  input logic [                         1:0] i_telem_rail,
  input logic [                        11:0] i_telem_voltage,
  input logic [                        11:0] i_telem_current,
  input logic                                i_throttle_n,
  input logic                                i_droop_alert,
  input logic                                i_irq,
  input logic [             NUM_DOMAINS-1:0] i_ratio_valid,
  input logic [     NUM_DOMAINS*RATIO_W-1:0] i_ratio,
  input logic                                i_window_valid,
  input logic [                ENERGY_W-1:0] i_window_estimate,
  input logic [                ENERGY_W-1:0] i_window_measured,
  input logic [                 RATIO_W-1:0] i_window_cap
);

  int fd = 0;
  logic first = 1'b1;
  logic in_access = 1'b0;

  // Values of the previous cycle
  logic rst_q;
  logic [NUM_SENSORS-1:0] valid_q;
  logic [NUM_SENSORS*8-1:0] code_q;
  logic [NUM_DOMAINS*NUM_EVENTS-1:0] event_q;
  logic throttle_q;
  logic irq_q;
  logic alert_q;
  logic [NUM_DOMAINS-1:0] enable_q;
  logic enable_first = 1'b1;

  // A domain clock that rose at root edge k + 1 had E(k) = 1
  logic [NUM_DOMAINS-1:0] rose = '0;
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_rose
    always @(posedge i_domain_clk[d]) rose[d] = 1'b1;
  end

  initial begin
    string path;
    if ($value$plusargs("TRACE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $display("ERROR trace: cannot open %s", path);
    end
  end

  // Called at least 1 ps after a root edge, once the enables of the cycle before it are written
  task automatic close();
    if (fd != 0) begin
      $fdisplay(fd, "end %0d", i_cycle - 1);
      $fclose(fd);
    end
    fd = 0;
  endtask

  always @(posedge i_clk) begin
    #1;
    if (fd != 0 && i_cycle > 0) begin
      for (int d = 0; d < NUM_DOMAINS; d++)
        if (enable_first || rose[d] != enable_q[d]) $fdisplay(fd, "enable %0d %0d %0d", i_cycle - 1, d, rose[d]);
      enable_first = 1'b0;
    end
    enable_q = rose;
    rose = '0;
  end

  always @(negedge i_clk) begin
    if (fd != 0) begin
      longint k;
      k = i_cycle;
      if (first) $fdisplay(fd, "build %0d %0d %0d %0d", NUM_DOMAINS, SENSORS_PER_DOMAIN, NUM_EVENTS, NUM_RAILS);

      // Inputs
      if (first || i_rst_n != rst_q) $fdisplay(fd, "reset %0d %0d", k, i_rst_n);
      for (int s = 0; s < NUM_SENSORS; s++)
        if (first || i_sensor_valid[s] != valid_q[s] || i_sensor_code[s*8+:8] != code_q[s*8+:8])
          $fdisplay(fd, "sensor %0d %0d %0d %0d", k, s, i_sensor_valid[s], i_sensor_code[s*8+:8]);
      if (first || i_event != event_q) $fdisplay(fd, "event %0d %0h", k, i_event);
      if (i_telem_valid) $fdisplay(fd, "telem %0d %0d %0d %0d", k, i_telem_rail, i_telem_voltage, i_telem_current);
      if (first || i_throttle_n != throttle_q) $fdisplay(fd, "throttle %0d %0d", k, i_throttle_n);
      if (i_psel && i_penable && !in_access && i_rst_n)
        $fdisplay(fd, "apb %0d %0d %03h %08h %0d", k, i_pwrite, i_paddr, i_pwdata, i_pstrb);

      // Outputs
      for (int d = 0; d < NUM_DOMAINS; d++)
        if (i_ratio_valid[d]) $fdisplay(fd, "ratio %0d %0d %0d", k, d, i_ratio[d*RATIO_W+:RATIO_W]);
      if (i_window_valid)
        $fdisplay(fd, "window %0d %0d %0d %0d", k, i_window_estimate, i_window_measured, i_window_cap);
      if (first || i_irq != irq_q) $fdisplay(fd, "irq %0d %0d", k, i_irq);
      if (first || i_droop_alert != alert_q) $fdisplay(fd, "alert %0d %0d", k, i_droop_alert);
      if (i_pready) $fdisplay(fd, "resp %0d %08h %0d", k, i_prdata, i_pslverr);
      first = 1'b0;
    end

    // A transfer waiting for PREADY is still in its access phase. One that waits through reset
    // starts its access phase again in the first cycle after it.
    in_access = i_psel && i_penable && !i_pready && i_rst_n;
    rst_q = i_rst_n;
    valid_q = i_sensor_valid;
    code_q = i_sensor_code;
    event_q = i_event;
    throttle_q = i_throttle_n;
    irq_q = i_irq;
    alert_q = i_droop_alert;
  end

endmodule
