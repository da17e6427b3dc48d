// Domain workloads: current and activity events, both driven by each domain's own gated clock
module nvr_dpc_tb_load
  import nvr_dpc_tb_pkg::*;
#(
  parameter int NUM_DOMAINS = 4,
  parameter int NUM_EVENTS = 8
) (
  input  logic                              i_clk,
  input  logic [NUM_DOMAINS-1:0]            i_domain_clk,
  output logic [NUM_DOMAINS*NUM_EVENTS-1:0] o_event,
  output real                               o_current[NUM_DOMAINS]
);

  // Settings from the tests
  real activity[NUM_DOMAINS];
  real event_rate[NUM_DOMAINS][NUM_EVENTS];
  real idle_scale[NUM_DOMAINS];
  int unsigned stream[NUM_DOMAINS];

  // Paced events fire from an accumulator per event instead of the random stream
  logic paced[NUM_DOMAINS];
  real pace[NUM_DOMAINS][NUM_EVENTS];

  // Enabled edges seen per domain, the index into a recording
  longint edges[NUM_DOMAINS];

  // Domain 0 events, recorded per enabled edge or replayed from a recording
  logic record_on;
  logic replay_on;
  logic [NUM_EVENTS-1:0] recorded[$];
  logic [NUM_EVENTS-1:0] replayed[$];


  initial begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      activity[d] = 0.0;
      idle_scale[d] = 1.0;
      edges[d] = 0;
      o_current[d] = IDLE_CURRENT;
      stream[d] = stream_seed(1, 100 + d);
      paced[d] = 1'b0;
      for (int e = 0; e < NUM_EVENTS; e++) begin
        event_rate[d][e] = 0.5;
        pace[d][e] = 0.0;
      end
    end
    record_on = 1'b0;
    replay_on = 1'b0;
  end

  function automatic void reseed(input int seed);
    for (int d = 0; d < NUM_DOMAINS; d++) stream[d] = stream_seed(seed, 100 + d);
  endfunction

  function automatic void add_replay(input logic [NUM_EVENTS-1:0] value);
    replayed.push_back(value);
  endfunction

  function automatic void set_activity(input int domain, input real level);
    activity[domain] = level;
  endfunction

  function automatic void set_rates(input int domain, input real rate);
    for (int e = 0; e < NUM_EVENTS; e++) event_rate[domain][e] = rate;
  endfunction

  function automatic logic [NUM_EVENTS-1:0] draw(input int domain);
    logic [NUM_EVENTS-1:0] value;
    value = '0;
    if (domain == 0 && replay_on) begin
      int size;
      int index;
      size = replayed.size();
      index = int'(edges[0]);
      if (index < size) value = replayed[index];
      return value;
    end
    for (int e = 0; e < NUM_EVENTS; e++) begin
      if (paced[domain]) begin
        pace[domain][e] += activity[domain] * event_rate[domain][e];
        value[e] = pace[domain][e] >= 1.0;
        if (value[e]) pace[domain][e] -= 1.0;
      end else begin
        value[e] = random_fraction(stream[domain]) < activity[domain] * event_rate[domain][e];
      end
    end
    return value;
  endfunction

  // Flops on the gated clocks launch the events and hold them until the next enabled edge
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    logic [NUM_EVENTS-1:0] launched = '0;
    always @(posedge i_domain_clk[d]) begin
      logic [NUM_EVENTS-1:0] value;
      value = draw(d);
      if (d == 0 && record_on) recorded.push_back(value);
      edges[d]++;
      launched <= value;
    end
    assign o_event[d*NUM_EVENTS+:NUM_EVENTS] = launched;
  end

  // An enabled edge draws its charge in the cycle it starts. The gated clocks are settled 1 ps
  // after the root edge.
  always @(posedge i_clk) begin
    #1;
    for (int d = 0; d < NUM_DOMAINS; d++)
      o_current[d] = IDLE_CURRENT * idle_scale[d] + (i_domain_clk[d] ? activity[d] * EDGE_CURRENT : 0.0);
  end

endmodule
