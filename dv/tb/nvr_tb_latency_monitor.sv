// Sense-to-duty latency of one rail, every accepted sample against its duty
module nvr_tb_latency_monitor #(
  parameter int RAIL = 0,
  parameter int LIMIT = 40
) (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic       i_vadc_valid,
  input  logic [2:0] i_rail_state,
  input  logic       i_duty_valid,
  output int         o_errors,
  output int         o_worst
);

  localparam int DEPTH = 8;
  localparam int GRACE = 48;

  int errors = 0;
  int samples = 0;
  int duties = 0;
  int worst = 0;
  longint cycle = 0;

  longint accepted[DEPTH];
  int head = 0;
  int count = 0;
  int grace = 0;

  assign o_errors = errors;
  assign o_worst = worst;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR latency rail %0d cycle %0d: %s", RAIL, cycle, message);
  endfunction

  always @(posedge i_clk) begin
    logic regulating;
    regulating = (i_rail_state == 3'd1) || (i_rail_state == 3'd2);
    if (!i_rst_n) begin
      cycle = 0;
      count = 0;
      grace = GRACE;
    end else begin

      // Samples in flight are dropped when the rail stops regulating
      if (!regulating) begin
        count = 0;
        grace = GRACE;
      end else if (grace > 0) begin
        grace--;
      end

      if (i_duty_valid) begin
        duties++;
        if (count == 0) begin
          if (grace == 0) fail("duty without an accepted sample");
        end else begin
          int latency;
          latency = int'(cycle - accepted[head]);
          if (latency > worst) worst = latency;
          if (latency > LIMIT) fail($sformatf("latency %0d cycles", latency));
          head = (head + 1) % DEPTH;
          count--;
        end
      end

      if (count > 0 && cycle - accepted[head] > LIMIT) begin
        fail($sformatf("no duty within %0d cycles of the sample at cycle %0d", LIMIT, accepted[head]));
        head = (head + 1) % DEPTH;
        count--;
      end

      if (i_vadc_valid && regulating) begin
        samples++;
        if (count == DEPTH) fail("too many samples in flight");
        else begin
          accepted[(head + count) % DEPTH] = cycle;
          count++;
        end
      end
      cycle++;
    end
  end

endmodule
