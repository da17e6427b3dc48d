// Sense-to-duty latency of one rail, every duty against the oldest open sample
module nvr_tb_latency_monitor #(
  parameter int RAIL = 0,
  parameter int LIMIT = 40
) (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic       i_vadc_valid,
  input  logic       i_rail_on,
  input  logic       i_duty_valid,
  output int         o_errors,
  output int         o_unanswered,
  output int         o_worst
);

  localparam int DEPTH = 8;
  localparam int GRACE = 48;

  int errors = 0;
  int unanswered = 0;
  int samples = 0;
  int duties = 0;
  int worst = 0;
  longint cycle = 0;

  longint accepted[DEPTH];
  int head = 0;
  int count = 0;
  int grace = 0;

  assign o_errors = errors;
  assign o_unanswered = unanswered;
  assign o_worst = worst;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR latency rail %0d cycle %0d: %s", RAIL, cycle, message);
  endfunction

  // Whether a sample must produce a duty depends on the rail state, which only the model
  // predicts, so a sample left without a duty is counted here and judged there. A duty must
  // always find its sample within the limit.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle = 0;
      count = 0;
      grace = GRACE;
    end else begin

      // Nothing is in flight while the rail is off
      if (!i_rail_on) begin
        count = 0;
        grace = GRACE;
      end else if (grace > 0) begin
        grace--;
      end

      // Samples past the limit can no longer be answered in time
      while (count > 0 && cycle - accepted[head] > LIMIT) begin
        unanswered++;
        head = (head + 1) % DEPTH;
        count--;
      end

      if (i_duty_valid) begin
        duties++;
        if (count == 0) begin
          if (grace == 0) fail($sformatf("duty without a sample in the last %0d cycles", LIMIT));
        end else begin
          int latency;
          latency = int'(cycle - accepted[head]);
          if (latency > worst) worst = latency;
          head = (head + 1) % DEPTH;
          count--;
        end
      end

      if (i_vadc_valid && i_rail_on) begin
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
