// Gate-level reset check of the synthesized small build, run in Icarus from X
`timescale 1ns / 1ps

module nvr_gls_reset_tb;

  localparam int NUM_RAILS = 1;
  localparam int NUM_PHASES = 4;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;

  logic                      clk;
  logic                      rst_n;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [11:0]               paddr;
  logic [31:0]               pwdata;
  logic [3:0]                pstrb;
  logic                      pready;
  logic                      pslverr;
  logic [31:0]               prdata;
  logic [NUM_RAILS-1:0]      vadc_start;
  logic [NUM_RAILS-1:0]      duty_valid;
  logic [NUM_RAILS*16-1:0]   duty;
  logic [NUM_PHASES-1:0]     pwm_high;
  logic [NUM_PHASES-1:0]     pwm_low;
  logic [NUM_PHASES-1:0]     stage_en;
  logic                      irq;
  integer                    errors;
  integer                    cycle;

  nvr_top dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b000),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_prdata     (prdata),
      .o_vadc_start (vadc_start),
      .i_vadc_valid ({NUM_RAILS{1'b0}}),
      .i_vadc_data  ({NUM_RAILS * 12{1'b0}}),
      .i_iadc_valid ({NUM_PHASES{1'b0}}),
      .i_iadc_data  ({NUM_PHASES * 10{1'b0}}),
      .o_pwm_high   (pwm_high),
      .o_pwm_low    (pwm_low),
      .o_stage_en   (stage_en),
      .i_stage_fault({NUM_PHASES{1'b0}}),
      .o_irq        (irq),
      .o_duty_valid (duty_valid),
      .o_duty       (duty)
  );

  // 600 MHz
  initial clk = 1'b0;
  always #0.8333 clk = ~clk;

  // Control outputs known
  task automatic check_known(input string phase);
    if ($isunknown({pwm_high, pwm_low, stage_en, vadc_start, duty_valid, irq, pready, pslverr})) begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("ERROR cycle %0d (%s): unknown control output high=%b low=%b en=%b start=%b",
                 cycle, phase, pwm_high, pwm_low, stage_en, vadc_start);
        $display("      duty_valid=%b irq=%b pready=%b pslverr=%b", duty_valid, irq, pready, pslverr);
      end
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;

    // Outputs start unknown, so the check below starts from X
    #0.1;
    if (!$isunknown({pwm_high, pwm_low, stage_en, vadc_start, duty_valid, irq, pready, pslverr})) begin
      errors = errors + 1;
      $display("ERROR control outputs known before the first clock edge, the run did not start from X");
    end

    // Reset from X, outputs registered so they are known after the first edge
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.1;
      if (cycle >= 1) check_known("reset");
    end

    // ID read in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    paddr = 12'h000;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check_known("first access");
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== 32'h4E565200) begin
      errors = errors + 1;
      $display("ERROR first read after reset: pready=%b pslverr=%b prdata=%h", pready, pslverr, prdata);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // Idle after reset
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.1;
      check_known("idle");
    end

    if (errors == 0) $display("TEST gls_reset PASSED");
    else $display("TEST gls_reset FAILED with %0d errors", errors);
    $finish;
  end

endmodule
