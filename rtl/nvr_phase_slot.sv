// Interleave offsets and sample steps.
// Each rail turns its period and phase counts into slot steps with two small pipelined
// multipliers, one for the active count N and one for the assigned count S. A phase's slot is
// its rank among the waking and active phases of its rail, and its offset is slot times step(N),
// or 0 for a phase that is neither. Offsets follow the states and the period five cycles later.
module nvr_phase_slot
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [ NUM_RAILS-1:0][PERIOD_W-1:0] i_period,
    input  logic [ NUM_RAILS-1:0][ COUNT_W-1:0] i_active_count,
    input  logic [ NUM_RAILS-1:0][ COUNT_W-1:0] i_assigned_count,
    input  logic [NUM_PHASES-1:0]               i_present,
    input  logic [NUM_PHASES-1:0]               i_phase_rail,
    output logic [NUM_PHASES-1:0][PERIOD_W-1:0] o_phase_offset,
    output logic [ NUM_RAILS-1:0][PERIOD_W-1:0] o_sample_step
);

  localparam int STEP_LATENCY = 3;
  localparam int OFFSET_W = PERIOD_W + COUNT_W;

  // Balanced adder tree
  function automatic logic [COUNT_W-1:0] count_ones(input logic [NUM_PHASES-1:0] mask);
    logic [(1 << $clog2(NUM_PHASES + 1))-1:0][COUNT_W-1:0] node;
    node = '0;
    for (int i = 0; i < NUM_PHASES; i++) begin
      node[i] = COUNT_W'(mask[i]);
    end
    for (int span = 1; span < $size(node); span = span * 2) begin
      for (int i = 0; i < $size(node); i = i + 2 * span) begin
        node[i] = node[i] + node[i+span];
      end
    end
    count_ones = node[0];
  endfunction

  // Rail of each phase, always rail 0 in a one-rail build
  logic [NUM_PHASES-1:0] rail_map;

  assign rail_map = (NUM_RAILS > 1) ? i_phase_rail : '0;

  // Steps per rail
  logic [NUM_RAILS-1:0][PERIOD_W-1:0] active_step;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    nvr_phase_step u_active_step (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_period(i_period[r]),
        .i_count (i_active_count[r]),
        .o_step  (active_step[r])
    );

    nvr_phase_step u_sample_step (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_period(i_period[r]),
        .i_count (i_assigned_count[r]),
        .o_step  (o_sample_step[r])
    );
  end

  // Present set, delayed to meet its step
  logic [STEP_LATENCY-2:0][NUM_PHASES-1:0] present_delay_r;
  logic [  NUM_PHASES-1:0][   COUNT_W-1:0] slot_r;
  logic [  NUM_PHASES-1:0]                 slot_rail_r;
  logic [  NUM_PHASES-1:0]                 slot_present_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_delay_r <= '0;
    end else begin
      present_delay_r[0] <= i_present;
      for (int k = 1; k < STEP_LATENCY - 1; k++) begin
        present_delay_r[k] <= present_delay_r[k-1];
      end
    end
  end

  // Slot ranks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r         <= '0;
      slot_rail_r    <= '0;
      slot_present_r <= '0;
    end else begin
      slot_present_r <= present_delay_r[STEP_LATENCY-2];
      for (int p = 0; p < NUM_PHASES; p++) begin
        logic [NUM_PHASES-1:0] ahead;
        for (int q = 0; q < NUM_PHASES; q++) begin
          ahead[q] = (q < p) && present_delay_r[STEP_LATENCY-2][q] && (rail_map[q] == rail_map[p]);
        end
        slot_r[p]      <= count_ones(ahead);
        slot_rail_r[p] <= rail_map[p];
      end
    end
  end

  // Slot times step, two partial sums and then the offset
  logic [NUM_PHASES-1:0][OFFSET_W-1:0] low_pair_r;
  logic [NUM_PHASES-1:0][OFFSET_W-1:0] high_pair_r;
  logic [NUM_PHASES-1:0]               pair_present_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_pair_r     <= '0;
      high_pair_r    <= '0;
      pair_present_r <= '0;
    end else begin
      pair_present_r <= slot_present_r;
      for (int p = 0; p < NUM_PHASES; p++) begin
        logic [OFFSET_W-1:0] step;
        step = OFFSET_W'(active_step[slot_rail_r[p]]);
        low_pair_r[p]  <= (slot_r[p][0] ? step : '0) + (slot_r[p][1] ? step << 1 : '0);
        high_pair_r[p] <= (slot_r[p][2] ? step << 2 : '0) + (slot_r[p][3] ? step << 3 : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_phase_offset <= '0;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        o_phase_offset[p] <= pair_present_r[p] ? PERIOD_W'(low_pair_r[p] + high_pair_r[p]) : '0;
      end
    end
  end

endmodule
