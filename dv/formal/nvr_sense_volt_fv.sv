// Proof harness for voltage ADC requests tracked through the OV crowbar
module nvr_sense_volt_fv
  import nvr_pkg::*;
#(
    parameter int TIMEOUT_MAX = 8
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic signed [     VOFFSET_W-1:0] i_voffset,
    input logic        [       VGAIN_W-1:0] i_vgain,
    input logic        [VADC_TIMEOUT_W-1:0] i_timeout,
    input rail_state_e                      i_rail_state,
    input logic                             i_crowbar,
    input logic        [      PERIOD_W-1:0] i_master_count,
    input logic        [      PERIOD_W-1:0] i_sample_step,
    input logic        [       COUNT_W-1:0] i_assigned_count,
    input logic                             i_vadc_valid,
    input logic        [       VCODE_W-1:0] i_vadc_data
);

  localparam int SINCE_W = 5;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  logic               vadc_start;
  logic               vadc_timeout;
  logic               in_crowbar;

  // The proof watches requests and timeouts only
  // verilator lint_off UNUSEDSIGNAL
  logic               vsample_valid;
  logic [VCODE_W-1:0] vsample;
  // verilator lint_on UNUSEDSIGNAL

  nvr_sense_volt dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_voffset       (i_voffset),
      .i_vgain         (i_vgain),
      .i_timeout       (i_timeout),
      .i_rail_state    (i_rail_state),
      .i_crowbar       (i_crowbar),
      .i_master_count  (i_master_count),
      .i_sample_step   (i_sample_step),
      .i_assigned_count(i_assigned_count),
      .o_vadc_start    (vadc_start),
      .i_vadc_valid    (i_vadc_valid),
      .i_vadc_data     (i_vadc_data),
      .o_vsample_valid (vsample_valid),
      .o_vsample       (vsample),
      .o_vadc_timeout  (vadc_timeout)
  );

  // Cycles since the first request after reset
  // The solver starts from this initial value, nothing else relies on one
  // verilator lint_off PROCASSINIT
  logic                      past_valid = 1'b0;
  // verilator lint_on PROCASSINIT
  logic                      reset_done;
  logic                      seen_r;
  logic [       SINCE_W-1:0] since_r;
  logic [VADC_TIMEOUT_W-1:0] timeout_r;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    reset_done <= i_rst_n;
    timeout_r  <= i_timeout;
    if (!i_rst_n) begin
      seen_r  <= 1'b0;
      since_r <= '0;
    end else if (!seen_r && vadc_start) begin
      seen_r  <= 1'b1;
      since_r <= SINCE_W'(1);
    end else if (seen_r && (since_r != SINCE_MAX)) begin
      since_r <= since_r + SINCE_W'(1);
    end
  end

  // A silent ADC, a timeout fixed between resets, and a rail in soft start or run or in the crowbar of a fault
  assign in_crowbar = (i_rail_state == RAIL_FAULT) && i_crowbar;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    assume (!i_vadc_valid);
    assume ((i_timeout != '0) && (i_timeout <= VADC_TIMEOUT_W'(TIMEOUT_MAX)));
    if (past_valid && reset_done) assume (i_timeout == timeout_r);
    assume ((i_rail_state == RAIL_SOFT_START) || (i_rail_state == RAIL_RUN) || in_crowbar);
  end

  // The first request times out exactly T + 1 cycles after it was made, whatever the state
  always_comb begin
    if (past_valid && i_rst_n && seen_r) begin
      if (since_r == SINCE_W'(i_timeout) + SINCE_W'(1)) begin
        assert (vadc_timeout);
      end
      if (since_r <= SINCE_W'(i_timeout)) begin
        assert (!vadc_timeout);
      end
    end
  end

  // The timeout can come while the rail is in the crowbar
  always_comb begin
    if (past_valid && i_rst_n && seen_r) begin
      cover (vadc_timeout && in_crowbar);
    end
  end

endmodule
