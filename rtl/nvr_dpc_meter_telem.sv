// Telemetry samples, rail power sums and staleness
//
// We register every sample at the port, accept it when its rail exists and count it as dropped
// otherwise. The power of each accepted sample replaces its rail's latest power, and every cycle
// of a window adds that latest power into the rail's 40-bit sum, which is copied out when the
// window's last cycle has gone through. Each window end also updates the rail's miss count.
module nvr_dpc_meter_telem
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_RAILS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_enable,
    input logic [TELEM_TIMEOUT_W-1:0] i_telem_timeout,
    input logic                       i_window_end,

    input logic                    i_telem_valid,
    input logic [RAIL_INDEX_W-1:0] i_telem_rail,
    input logic [     TELEM_W-1:0] i_telem_voltage,
    input logic [     TELEM_W-1:0] i_telem_current,

    output logic                    o_sample_valid,
    output logic [RAIL_INDEX_W-1:0] o_sample_rail,
    output logic [     TELEM_W-1:0] o_sample_current,
    output logic [   COUNTER_W-1:0] o_telem_dropped,
    output logic                    o_dropped_status,

    output logic [NUM_RAILS-1:0][POWER_SUM_W-1:0] o_power_sum,
    output logic [NUM_RAILS-1:0]                  o_stale
);

  localparam int VOLTAGE_HALF_W = TELEM_W / 2;
  localparam int PARTIAL_W = TELEM_W + VOLTAGE_HALF_W;
  localparam int HIGH_W = POWER_SUM_W - POWER_W;
  localparam int MISS_W = TELEM_TIMEOUT_W;
  localparam int ALIGN_DEPTH = 4;

  // Input register
  logic                    in_range;
  logic                    accepted_r;
  logic                    dropped_r;
  logic [RAIL_INDEX_W-1:0] rail_r;
  logic [     TELEM_W-1:0] voltage_r;
  logic [     TELEM_W-1:0] current_r;

  assign in_range = (32'(i_telem_rail) < NUM_RAILS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= 1'b0;
      dropped_r  <= 1'b0;
      rail_r     <= '0;
      voltage_r  <= '0;
      current_r  <= '0;
    end else begin
      accepted_r <= i_telem_valid && in_range;
      dropped_r  <= i_telem_valid && !in_range;
      rail_r     <= i_telem_rail;
      voltage_r  <= i_telem_voltage;
      current_r  <= i_telem_current;
    end
  end

  assign o_sample_valid   = accepted_r;
  assign o_sample_rail    = rail_r;
  assign o_sample_current = current_r;

  // Dropped samples
  logic [COUNTER_W-1:0] dropped_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_count_r <= '0;
    end else if (dropped_r) begin
      dropped_count_r <= dropped_count_r + 1'b1;
    end
  end

  assign o_telem_dropped  = dropped_count_r;
  assign o_dropped_status = dropped_r;

  // Power partial products, weights 1 and 2^6
  logic                    power_valid_r;
  logic [RAIL_INDEX_W-1:0] power_rail_r;
  logic [   PARTIAL_W-1:0] power_low_r;
  logic [   PARTIAL_W-1:0] power_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_valid_r <= 1'b0;
      power_rail_r  <= '0;
      power_low_r   <= '0;
      power_high_r  <= '0;
    end else begin
      power_valid_r <= accepted_r;
      power_rail_r  <= rail_r;
      power_low_r   <= PARTIAL_W'(current_r) * PARTIAL_W'(voltage_r[VOLTAGE_HALF_W-1:0]);
      power_high_r  <= PARTIAL_W'(current_r) * PARTIAL_W'(voltage_r[TELEM_W-1:VOLTAGE_HALF_W]);
    end
  end

  // Latest power of each rail
  // A sample at the port in cycle k reaches the latest power in cycle k + 3, so the power of
  // cycle k is added at edge k + 4 and the sums follow the window end delayed by four cycles.
  logic [NUM_RAILS-1:0][POWER_W-1:0] latest_r;
  logic [  POWER_W-1:0]              power;

  assign power = POWER_W'(power_low_r) + (POWER_W'(power_high_r) << VOLTAGE_HALF_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (power_valid_r && (power_rail_r == RAIL_INDEX_W'(r))) begin
          latest_r[r] <= power;
        end
      end
    end
  end

  // Window alignment
  logic [ALIGN_DEPTH:1] window_end_d_r;
  logic [ALIGN_DEPTH:1] enable_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_end_d_r <= '0;
      enable_d_r     <= '0;
    end else begin
      window_end_d_r <= {window_end_d_r[ALIGN_DEPTH-1:1], i_window_end};
      enable_d_r     <= {enable_d_r[ALIGN_DEPTH-1:1], i_enable};
    end
  end

  // Power sums
  // The low 24 bits add the latest power and the high bits take the carry a cycle later, so
  // the sum of a rail is {high + carry, low}.
  logic                                  sum_first;
  logic [NUM_RAILS-1:0][    POWER_W-1:0] sum_low_r;
  logic [NUM_RAILS-1:0]                  sum_carry_r;
  logic [NUM_RAILS-1:0][     HIGH_W-1:0] sum_high_r;
  logic [NUM_RAILS-1:0][POWER_SUM_W-1:0] power_sum_r;
  logic [NUM_RAILS-1:0][    POWER_W-1:0] sum_low_base;
  logic [NUM_RAILS-1:0][      POWER_W:0] sum_low_nxt;
  logic [NUM_RAILS-1:0][     HIGH_W-1:0] sum_high_total;

  assign sum_first = window_end_d_r[ALIGN_DEPTH] || !enable_d_r[ALIGN_DEPTH];

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      sum_low_base[r]   = sum_first ? '0 : sum_low_r[r];
      sum_low_nxt[r]    = {1'b0, sum_low_base[r]} + {1'b0, latest_r[r]};
      sum_high_total[r] = sum_high_r[r] + HIGH_W'(sum_carry_r[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_low_r   <= '0;
      sum_carry_r <= '0;
      sum_high_r  <= '0;
      power_sum_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        sum_low_r[r]   <= sum_low_nxt[r][POWER_W-1:0];
        sum_carry_r[r] <= sum_low_nxt[r][POWER_W];
        sum_high_r[r]  <= sum_first ? '0 : sum_high_total[r];
        if (window_end_d_r[ALIGN_DEPTH]) begin
          power_sum_r[r] <= {sum_high_total[r], sum_low_r[r]};
        end
      end
    end
  end

  assign o_power_sum = power_sum_r;

  // Samples seen in the window and miss counts
  logic [NUM_RAILS-1:0]             seen_r;
  logic [NUM_RAILS-1:0]             seen_nxt;
  logic [NUM_RAILS-1:0][MISS_W-1:0] miss_r;
  logic [NUM_RAILS-1:0]             stale_r;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      seen_nxt[r] = seen_r[r] || (accepted_r && (rail_r == RAIL_INDEX_W'(r)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      miss_r <= '0;
    end else if (!enable_d_r[1]) begin
      seen_r <= '0;
      miss_r <= '0;
    end else if (window_end_d_r[1]) begin
      seen_r <= '0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (seen_nxt[r]) begin
          miss_r[r] <= '0;
        end else if (!(&miss_r[r])) begin
          miss_r[r] <= miss_r[r] + 1'b1;
        end
      end
    end else begin
      seen_r <= seen_nxt;
    end
  end

  // Stale flags of the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else if (!enable_d_r[2]) begin
      stale_r <= '0;
    end else if (window_end_d_r[2]) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        stale_r[r] <= (i_telem_timeout != '0) && (miss_r[r] >= i_telem_timeout);
      end
    end
  end

  assign o_stale = stale_r;

`ifndef SYNTHESIS
  property p_accept_or_drop;
    @(posedge i_clk) disable iff (!i_rst_n) !(accepted_r && dropped_r);
  endproperty
  a_accept_or_drop :
  assert property (p_accept_or_drop);

  // A window of at most 65535 cycles keeps every power sum inside 40 bits
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_sum_check
    property p_sum_fits;
      @(posedge i_clk) disable iff (!i_rst_n) sum_carry_r[r] |-> !(&sum_high_r[r]);
    endproperty
    a_sum_fits :
    assert property (p_sum_fits);
  end
`endif

endmodule
