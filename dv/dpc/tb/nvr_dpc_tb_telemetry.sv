// Rail telemetry source with a programmable sample interval and delay
module nvr_dpc_tb_telemetry
  import nvr_dpc_tb_pkg::*;
#(
  parameter int NUM_RAILS = 2
) (
  input  logic        i_clk,
  input  longint      i_cycle,
  input  real         i_core_volts,
  input  real         i_core_amps,
  output logic        o_valid,
  output logic [ 1:0] o_rail,
  output logic [11:0] o_voltage,
  output logic [11:0] o_current
);

  typedef struct {
    longint due;
    int rail;
    int voltage;
    int current;
  } sample_t;

  // Rail 0 is the core supply of the power model, rail 1 a second rail set by the tests
  int interval;
  int delay;
  real aux_volts;
  real aux_amps;
  int bad_rail;
  logic bad_on;
  logic rail_on[4];
  int countdown;
  sample_t queue[$];
  int sent[4];

  // Fixed codes for a rail, -1 follows its source
  int fixed_voltage[4];
  int fixed_current[4];

  initial begin
    interval = 0;
    delay = 0;
    aux_volts = 1.1;
    aux_amps = 5.0;
    bad_rail = NUM_RAILS;
    bad_on = 1'b0;
    for (int r = 0; r < 4; r++) begin
      rail_on[r] = 1'b1;
      sent[r] = 0;
      fixed_voltage[r] = -1;
      fixed_current[r] = -1;
    end
    countdown = 0;
    o_valid = 1'b0;
    o_rail = '0;
    o_voltage = '0;
    o_current = '0;
  end

  function automatic int volts_code(input real volts);
    return clamp_int(int'(volts / TELEM_VOLTS_PER_CODE), 0, 4095);
  endfunction

  function automatic int amps_code(input real amps);
    return clamp_int(int'(amps / TELEM_AMPS_PER_CODE), 0, 4095);
  endfunction

  function automatic void start(input int every, input int latency);
    interval = every;
    delay = latency;
    countdown = 0;
  endfunction

  // One sample ahead of the queue, at the port in the cycle of a call made at its edge
  function automatic void inject(input int rail, input int voltage, input int current);
    queue.push_front('{due: i_cycle, rail: rail, voltage: voltage, current: current});
  endfunction

  function automatic sample_t take(input int rail, input real volts, input real amps);
    sample_t sample;
    sample.due = i_cycle + delay;
    sample.rail = rail;
    sample.voltage = fixed_voltage[rail&3] >= 0 ? fixed_voltage[rail&3] : volts_code(volts);
    sample.current = fixed_current[rail&3] >= 0 ? fixed_current[rail&3] : amps_code(amps);
    return sample;
  endfunction

  function automatic void flush();
    queue.delete();
  endfunction

  always @(posedge i_clk) begin
    #1;
    if (interval > 0) begin
      if (countdown <= 0) begin
        countdown = interval;
        for (int r = 0; r < NUM_RAILS; r++) begin
          if (!rail_on[r]) continue;
          if (r == 0) queue.push_back(take(0, i_core_volts, i_core_amps));
          else queue.push_back(take(r, aux_volts, aux_amps));
        end
        if (bad_on) queue.push_back(take(bad_rail, i_core_volts, i_core_amps));
      end
      countdown--;
    end

    // One strobe a cycle, samples due together go out back to back
    if (queue.size() > 0 && queue[0].due <= i_cycle) begin
      o_valid = 1'b1;
      o_rail = 2'(queue[0].rail);
      o_voltage = 12'(queue[0].voltage);
      o_current = 12'(queue[0].current);
      sent[queue[0].rail & 3]++;
      void'(queue.pop_front());
    end else begin
      o_valid = 1'b0;
    end
  end

endmodule
