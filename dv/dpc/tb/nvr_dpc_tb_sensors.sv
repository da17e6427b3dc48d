// Droop sensors: local voltage to margin code with a per-sensor offset and noise stream
module nvr_dpc_tb_sensors
  import nvr_dpc_tb_pkg::*;
#(
  parameter int NUM_DOMAINS = 4,
  parameter int SENSORS_PER_DOMAIN = 4,
  localparam int NUM_SENSORS = NUM_DOMAINS * SENSORS_PER_DOMAIN
) (
  input  logic                     i_clk,
  input  longint                   i_cycle,
  input  real                      i_volts[NUM_DOMAINS],
  output logic [  NUM_SENSORS-1:0] o_valid,
  output logic [NUM_SENSORS*8-1:0] o_code
);

  typedef struct {
    longint cycle;
    int sensor;
    logic valid;
    int code;
  } sample_t;

  // Settings from the tests. A forced code of -1 follows the voltage.
  int offset[NUM_SENSORS];
  int noise[NUM_SENSORS];
  int forced[NUM_SENSORS];
  logic silent[NUM_SENSORS];
  real drop_rate[NUM_SENSORS];
  int unsigned noise_stream[NUM_SENSORS];
  int unsigned drop_stream[NUM_SENSORS];

  // Domain 0 codes, recorded or replayed by cycle
  logic record_on;
  logic replay_on;
  sample_t recorded[$];
  sample_t replayed[$];
  int replay_index;
  logic replay_valid[NUM_SENSORS];
  int replay_code[NUM_SENSORS];

  logic last_valid[NUM_SENSORS];
  int last_code[NUM_SENSORS];

  initial begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      offset[s] = 0;
      noise[s] = 0;
      forced[s] = -1;
      silent[s] = 1'b0;
      drop_rate[s] = 0.0;
      replay_valid[s] = 1'b0;
      replay_code[s] = 0;
      last_valid[s] = 1'b0;
      last_code[s] = -1;
    end
    reseed(1);
    record_on = 1'b0;
    replay_on = 1'b0;
    replay_index = 0;
    o_valid = '0;
    o_code = '0;
  end

  function automatic void reseed(input int seed);
    for (int s = 0; s < NUM_SENSORS; s++) begin
      noise_stream[s] = stream_seed(seed, s);
      drop_stream[s] = stream_seed(seed, 1000 + s);
    end
  endfunction

  function automatic void force_domain(input int domain, input int code);
    for (int k = 0; k < SENSORS_PER_DOMAIN; k++) forced[domain*SENSORS_PER_DOMAIN+k] = code;
  endfunction

  function automatic void silence_domain(input int domain, input logic quiet);
    for (int k = 0; k < SENSORS_PER_DOMAIN; k++) silent[domain*SENSORS_PER_DOMAIN+k] = quiet;
  endfunction

  function automatic void add_replay(input longint when, input int sensor, input logic valid, input int code);
    replayed.push_back('{cycle: when, sensor: sensor, valid: valid, code: code});
  endfunction

  function automatic void set_noise(input int amplitude);
    for (int s = 0; s < NUM_SENSORS; s++) noise[s] = amplitude;
  endfunction

  function automatic int live_code(input int sensor);
    real spread;
    spread = random_fraction(noise_stream[sensor]) + random_fraction(noise_stream[sensor]) - 1.0;
    return clamp_int(volts_to_sensor_code(i_volts[sensor/SENSORS_PER_DOMAIN]) + offset[sensor] +
                     int'(spread * real'(noise[sensor])), 0, 255);
  endfunction

  // Inputs change 1 ps after the root edge, so the DUT samples them at the next edge
  always @(posedge i_clk) begin
    #1;
    while (replay_on && replay_index < replayed.size() && replayed[replay_index].cycle <= i_cycle) begin
      replay_valid[replayed[replay_index].sensor] = replayed[replay_index].valid;
      replay_code[replayed[replay_index].sensor] = replayed[replay_index].code;
      replay_index++;
    end

    for (int s = 0; s < NUM_SENSORS; s++) begin
      logic valid;
      int code;

      // Every stream draws each cycle whatever the sensor does
      code = live_code(s);
      valid = random_fraction(drop_stream[s]) >= drop_rate[s];
      if (forced[s] >= 0) code = forced[s];
      if (silent[s]) valid = 1'b0;
      if (replay_on && s < SENSORS_PER_DOMAIN) begin
        valid = replay_valid[s];
        code = replay_code[s];
      end

      if (record_on && s < SENSORS_PER_DOMAIN && (valid != last_valid[s] || code != last_code[s]))
        recorded.push_back('{cycle: i_cycle, sensor: s, valid: valid, code: code});
      last_valid[s] = valid;
      last_code[s] = code;
      o_valid[s] = valid;
      o_code[s*8+:8] = 8'(code);
    end
  end

endmodule
