// DPC droop sensors: input registers, trimmed compares, domain levels, timeouts, lowest margins
//
// We register every sensor code at the port and compare it with its domain's emergency and warn
// levels after the signed offset trim. The emergency level feeds the forced skip in the same
// cycle, so it is kept to that compare, the hold mux for missing strobes and an OR over the
// domain. Each sensor also counts its warn run, times out when its strobe stops, and keeps its
// lowest trimmed code until software reads it.
module nvr_dpc_sense
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter int SENSORS_PER_DOMAIN = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Active settings
    input logic                                                        i_enable,
    input logic                                                        i_droop_en,
    input logic [              SENSOR_TIMEOUT_W-1:0]                   i_sensor_timeout,
    input logic [                   NUM_DOMAINS-1:0][      CODE_W-1:0] i_emerg_level,
    input logic [                   NUM_DOMAINS-1:0][      CODE_W-1:0] i_warn_level,
    input logic [                   NUM_DOMAINS-1:0][WARN_COUNT_W-1:0] i_warn_count,
    input logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0][    OFFSET_W-1:0] i_offset,
    input logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0]                   i_mask,

    // Sensor port
    input logic [       NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0] i_sensor_valid,
    input logic [NUM_DOMAINS*SENSORS_PER_DOMAIN*CODE_W-1:0] i_sensor_code,

    // Register accesses
    input logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0] i_lowest_read,
    input logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0] i_lost_clear,

    // Levels and status
    output logic [                   NUM_DOMAINS-1:0]             o_emerg_level,
    output logic [                   NUM_DOMAINS-1:0]             o_warn_level,
    output logic [                   NUM_DOMAINS-1:0]             o_domain_lost,
    output logic [                   NUM_DOMAINS-1:0]             o_all_masked,
    output logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0]             o_lost_bits,
    output logic                                                  o_lost_set,
    output logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0][CODE_W-1:0] o_lowest
);

  localparam int NUM_SENSORS = NUM_DOMAINS * SENSORS_PER_DOMAIN;
  localparam int SUM_W = CODE_W + 2;
  localparam logic [CODE_W-1:0] CODE_TOP = CODE_W'(CODE_MAX);
  localparam logic [WARN_COUNT_W-1:0] RUN_TOP = WARN_COUNT_W'(WARN_RUN_MAX);
  localparam logic [SENSOR_TIMEOUT_W-1:0] SILENCE_TOP = '1;

  // Trimmed code below a level, from the sign of code + offset - level
  // The three terms meet in one carry-save row, so a single carry chain follows the input
  // register. We compare the unclamped sum because the clamp to 0..255 only matters for level 0,
  // which must never compare true.
  function automatic logic below_level(input logic [CODE_W-1:0] code,
                                       input logic [OFFSET_W-1:0] offset,
                                       input logic [CODE_W-1:0] level);
    logic [SUM_W-1:0] code_term;
    logic [SUM_W-1:0] offset_term;
    logic [SUM_W-1:0] level_term;
    logic [SUM_W-1:0] row_sum;
    logic [SUM_W-2:0] row_carry;
    logic [SUM_W-1:0] difference;
    code_term = SUM_W'(code);
    offset_term = {{(SUM_W - OFFSET_W) {offset[OFFSET_W-1]}}, offset};
    level_term = ~SUM_W'(level);
    row_sum = code_term ^ offset_term ^ level_term;
    row_carry = (code_term[SUM_W-2:0] & offset_term[SUM_W-2:0]) |
        (code_term[SUM_W-2:0] & level_term[SUM_W-2:0]) |
        (offset_term[SUM_W-2:0] & level_term[SUM_W-2:0]);
    difference = row_sum + {row_carry, 1'b1};
    return (level != '0) && difference[SUM_W-1];
  endfunction

  // Trimmed code clamped to 0..255
  function automatic logic [CODE_W-1:0] trim(input logic [CODE_W-1:0] code,
                                             input logic [OFFSET_W-1:0] offset);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(code) + {{(SUM_W - OFFSET_W) {offset[OFFSET_W-1]}}, offset};
    if (sum[SUM_W-1]) begin
      return '0;
    end
    if (sum[SUM_W-2]) begin
      return CODE_TOP;
    end
    return sum[CODE_W-1:0];
  endfunction

  // Input registers
  logic [NUM_SENSORS-1:0]                       valid_r;
  logic [NUM_SENSORS-1:0][          CODE_W-1:0] code_r;

  // Compares and per-sensor state
  logic [NUM_SENSORS-1:0][          CODE_W-1:0] sensor_emerg_level;
  logic [NUM_SENSORS-1:0][          CODE_W-1:0] sensor_warn_level;
  logic [NUM_SENSORS-1:0][    WARN_COUNT_W-1:0] sensor_warn_count;
  logic [NUM_SENSORS-1:0]                       live;
  logic [NUM_SENSORS-1:0]                       emerg_below;
  logic [NUM_SENSORS-1:0]                       warn_below;
  logic [NUM_SENSORS-1:0]                       emerg_state;
  logic [NUM_SENSORS-1:0]                       emerg_held_r;
  logic [NUM_SENSORS-1:0]                       emerg_held_nxt;
  logic [NUM_SENSORS-1:0][    WARN_COUNT_W-1:0] warn_run_r;
  logic [NUM_SENSORS-1:0][    WARN_COUNT_W-1:0] warn_run_nxt;
  logic [NUM_SENSORS-1:0]                       sensor_warn;

  // Timeout
  logic [NUM_SENSORS-1:0][SENSOR_TIMEOUT_W-1:0] silence_r;
  logic [NUM_SENSORS-1:0][SENSOR_TIMEOUT_W-1:0] silence_nxt;
  logic [NUM_SENSORS-1:0]                       timed_out;
  logic [NUM_SENSORS-1:0]                       lost_r;
  logic [NUM_SENSORS-1:0]                       lost_nxt;

  // Lowest margin
  logic [NUM_SENSORS-1:0]                       sampled;
  logic [NUM_SENSORS-1:0][          CODE_W-1:0] trimmed;
  logic [NUM_SENSORS-1:0][          CODE_W-1:0] lowest_r;
  logic [NUM_SENSORS-1:0][          CODE_W-1:0] lowest_nxt;

  // Port registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      code_r  <= '0;
    end else begin
      valid_r <= i_sensor_valid;
      code_r  <= i_sensor_code;
    end
  end

  // Domain settings seen by each sensor
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    for (genvar i = 0; i < SENSORS_PER_DOMAIN; i++) begin : g_sensor
      assign sensor_emerg_level[d*SENSORS_PER_DOMAIN+i] = i_emerg_level[d];
      assign sensor_warn_level[d*SENSORS_PER_DOMAIN+i]  = i_warn_level[d];
      assign sensor_warn_count[d*SENSORS_PER_DOMAIN+i]  = i_warn_count[d];
    end
  end

  // Per-sensor compares and runs
  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      live[s] = i_enable && !i_mask[s];
      emerg_below[s] = below_level(code_r[s], i_offset[s], sensor_emerg_level[s]);
      warn_below[s] = below_level(code_r[s], i_offset[s], sensor_warn_level[s]);

      // A missing strobe keeps the last state
      emerg_state[s] = valid_r[s] ? emerg_below[s] : emerg_held_r[s];
      emerg_held_nxt[s] = live[s] && emerg_state[s];

      warn_run_nxt[s] = warn_run_r[s];
      if (!live[s]) begin
        warn_run_nxt[s] = '0;
      end else if (valid_r[s]) begin
        if (!warn_below[s]) begin
          warn_run_nxt[s] = '0;
        end else if (warn_run_r[s] != RUN_TOP) begin
          warn_run_nxt[s] = warn_run_r[s] + WARN_COUNT_W'(1);
        end
      end

      // A warn count of 0 acts as 1
      sensor_warn[s] = (warn_run_r[s] != '0) && (warn_run_r[s] >= sensor_warn_count[s]);
    end
  end

  // Domain levels
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      o_emerg_level[d] = i_enable && i_droop_en &&
          |(emerg_state[d*SENSORS_PER_DOMAIN+:SENSORS_PER_DOMAIN] &
            ~i_mask[d*SENSORS_PER_DOMAIN+:SENSORS_PER_DOMAIN]);
      o_warn_level[d] = i_enable && i_droop_en && (i_warn_level[d] != '0) &&
          |(sensor_warn[d*SENSORS_PER_DOMAIN+:SENSORS_PER_DOMAIN] &
            ~i_mask[d*SENSORS_PER_DOMAIN+:SENSORS_PER_DOMAIN]);
      o_domain_lost[d] = |(lost_r[d*SENSORS_PER_DOMAIN+:SENSORS_PER_DOMAIN] &
                           ~i_mask[d*SENSORS_PER_DOMAIN+:SENSORS_PER_DOMAIN]);
      o_all_masked[d] = &i_mask[d*SENSORS_PER_DOMAIN+:SENSORS_PER_DOMAIN];
    end
  end

  // Silence counts and lost bits
  // The count already includes the current cycle, as if it had no code, so the timeout compare
  // reads a register and the increment stays off the path to the status bit.
  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (!live[s] || valid_r[s]) begin
        silence_nxt[s] = SENSOR_TIMEOUT_W'(1);
      end else if (silence_r[s] == SILENCE_TOP) begin
        silence_nxt[s] = silence_r[s];
      end else begin
        silence_nxt[s] = silence_r[s] + SENSOR_TIMEOUT_W'(1);
      end
      timed_out[s] = live[s] && !valid_r[s] && (i_sensor_timeout != '0) &&
          (silence_r[s] >= i_sensor_timeout);

      // A timeout at the edge of a clear wins
      lost_nxt[s] = timed_out[s] || (lost_r[s] && !i_lost_clear[s]);
    end
  end

  assign o_lost_bits = lost_r;
  assign o_lost_set  = |(timed_out & ~lost_r);

  // Lowest trimmed code, restarted by its read
  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      sampled[s] = valid_r[s] && !i_mask[s];
      trimmed[s] = trim(code_r[s], i_offset[s]);
      lowest_nxt[s] = lowest_r[s];
      if (i_lowest_read[s]) begin
        lowest_nxt[s] = sampled[s] ? trimmed[s] : CODE_TOP;
      end else if (sampled[s] && (trimmed[s] < lowest_r[s])) begin
        lowest_nxt[s] = trimmed[s];
      end
    end
  end

  assign o_lowest = lowest_r;

  // Sensor state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emerg_held_r <= '0;
      warn_run_r   <= '0;
      silence_r    <= {NUM_SENSORS{SENSOR_TIMEOUT_W'(1)}};
      lost_r       <= '0;
      lowest_r     <= {NUM_SENSORS{CODE_TOP}};
    end else begin
      emerg_held_r <= emerg_held_nxt;
      warn_run_r   <= warn_run_nxt;
      silence_r    <= silence_nxt;
      lost_r       <= lost_nxt;
      lowest_r     <= lowest_nxt;
    end
  end

`ifndef SYNTHESIS
  // Register accesses are single-cycle pulses, one lowest read at a time
  a_lowest_read_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_lowest_read));
  a_lowest_read_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_lowest_read |=> !(|i_lowest_read));
  a_lost_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_lost_clear |=> !(|i_lost_clear));

  // Levels only while the droop response is on
  a_emerg_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_emerg_level |-> i_enable && i_droop_en);
  a_warn_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_warn_level |-> i_enable && i_droop_en);
  a_masked_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_emerg_level & o_all_masked) == '0 && (o_warn_level & o_all_masked) == '0);

  // Held states and runs restart after a disabled cycle
  a_restart_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable |=> emerg_held_r == '0 && warn_run_r == '0);

  // A lost bit rises only on a timeout, and the pulse marks exactly those rises
  a_lost_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lost_set == ((lost_nxt & ~lost_r) != '0));
  a_lost_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lost_set |-> i_enable && (i_sensor_timeout != '0));

  // Set wins over a clear
  a_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (timed_out & ~lost_nxt) == '0);

  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_sensor_check
    // No timeout in the cycle after a code
    a_timeout_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[s] && (i_sensor_timeout > SENSOR_TIMEOUT_W'(1)) ##1 $stable(
        i_sensor_timeout
    ) |-> !timed_out[s]);

    // Lowest falls except at its read
    a_lowest_falls :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_lowest_read[s] |-> lowest_nxt[s] <= lowest_r[s]);

    // A read with no code restarts from 255
    a_lowest_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lowest_read[s] && !sampled[s] |=> lowest_r[s] == CODE_TOP);
  end

  // A registered code below the emergency level, trimmed and clamped, raises its domain level
  logic [NUM_SENSORS-1:0] trimmed_below;

  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      trimmed_below[s] = trim(code_r[s], i_offset[s]) < sensor_emerg_level[s];
    end
  end

  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_emerg_check
    a_emerg_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[s] && live[s] && i_droop_en && trimmed_below[s] |-> o_emerg_level[s/SENSORS_PER_DOMAIN]);
  end
`endif

endmodule
