// Free-running current-sense ADC model for one phase
module nvr_tb_iadc
  import nvr_tb_pkg::*;
#(
  parameter int PHASE = 0
) (
  input  logic       i_clk,
  input  real        i_amps,
  input  int         i_interval,
  input  int         i_latency,
  input  int         i_forced,
  input  int         i_zero,
  input  logic       i_silent,
  output logic       o_valid,
  output logic [9:0] o_data
);

  localparam int DEPTH = 16;

  int count = (PHASE * 5) % 16;

  logic pipe_valid[DEPTH];
  logic [9:0] pipe_code[DEPTH];

  initial begin
    for (int k = 0; k < DEPTH; k++) pipe_valid[k] = 1'b0;
    o_valid = 1'b0;
    o_data = '0;
  end

  function automatic logic [9:0] quantize(input real amps);
    int code;
    if (i_forced >= 0) return 10'(i_forced);
    code = i_zero + int'(amps / AMP_PER_CODE);
    if (code < 0) code = 0;
    if (code > 1023) code = 1023;
    return 10'(code);
  endfunction

  // Sample taken at t is strobed at t + latency
  always @(posedge i_clk) begin
    for (int k = DEPTH - 1; k > 0; k--) begin
      pipe_valid[k] = pipe_valid[k-1];
      pipe_code[k] = pipe_code[k-1];
    end
    count++;
    pipe_valid[0] = 1'b0;
    if (count >= i_interval) begin
      count = 0;
      pipe_valid[0] = 1'b1;
      pipe_code[0] = quantize(i_amps);
    end
    o_valid <= pipe_valid[i_latency] && !i_silent;
    o_data <= pipe_valid[i_latency] ? pipe_code[i_latency] : o_data;
  end

endmodule
