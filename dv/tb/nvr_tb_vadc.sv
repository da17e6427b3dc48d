// Voltage-sense ADC model for one rail
module nvr_tb_vadc
  import nvr_tb_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_start,
  input  real         i_volts,
  input  int          i_latency,
  input  logic        i_answer,
  input  logic        i_external,
  input  logic        i_inject_valid,
  input  logic [11:0] i_inject_code,
  output logic        o_valid,
  output logic [11:0] o_data,
  output logic        o_idle
);

  localparam int DEPTH = 8;

  int due[DEPTH];
  logic [11:0] held[DEPTH];
  logic busy[DEPTH];
  longint unsigned now = 0;

  initial begin
    for (int k = 0; k < DEPTH; k++) busy[k] = 1'b0;
    o_valid = 1'b0;
    o_data = '0;
  end

  always_comb begin
    o_idle = 1'b1;
    for (int k = 0; k < DEPTH; k++) if (busy[k]) o_idle = 1'b0;
  end

  function automatic logic [11:0] quantize(input real volts);
    int code;
    code = int'(volts / VOLT_PER_CODE);
    if (code < 0) code = 0;
    if (code > 4095) code = 4095;
    return 12'(code);
  endfunction

  always @(posedge i_clk) begin
    logic fire;
    logic [11:0] code;
    fire = 1'b0;
    code = '0;
    now++;

    // Conversions in flight
    for (int k = 0; k < DEPTH; k++) begin
      if (busy[k] && due[k] == int'(now)) begin
        busy[k] = 1'b0;
        fire = 1'b1;
        code = held[k];
      end
    end

    // New request, sampled now
    if (i_start && i_answer && !i_external) begin
      int slot;
      slot = -1;
      for (int k = 0; k < DEPTH; k++) if (!busy[k] && slot < 0) slot = k;
      if (slot >= 0) begin
        busy[slot] = 1'b1;
        held[slot] = quantize(i_volts);
        due[slot] = int'(now) + i_latency;
      end else begin
        $display("ERROR vadc: more than %0d conversions in flight", DEPTH);
      end
    end

    if (i_external) begin
      fire = i_inject_valid;
      code = i_inject_code;
    end

    o_valid <= fire;
    o_data <= fire ? code : o_data;
  end

endmodule
