// Rail sum of weighted currents and the reciprocal of their count, a registered adder tree
module nvr_share_sum
  import nvr_pkg::*;
#(
    parameter int NUM_PHASES = 12,
    parameter int VALUE_W = 18,
    parameter int SUM_W = 22
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic        [NUM_PHASES-1:0]              i_mask,
    input  logic signed [NUM_PHASES-1:0][VALUE_W-1:0] i_value,
    output logic signed [     SUM_W-1:0]              o_sum,
    output logic        [   RECIP_W-1:0]              o_recip
);

  localparam int LEVELS = (NUM_PHASES > 1) ? $clog2(NUM_PHASES) : 1;
  localparam int LEAVES = 1 << LEVELS;

  // Balanced adder tree
  function automatic logic [COUNT_W-1:0] count_mask(input logic [NUM_PHASES-1:0] mask);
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
    count_mask = node[0];
  endfunction

  // One adder level per stage, so every stage is one add of at most SUM_W bits
  logic signed [LEVELS:0][LEAVES-1:0][SUM_W-1:0] level;
  logic [LEVELS-1:0][RECIP_W-1:0] recip_r;

  always_comb begin
    level[0] = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      level[0][p] = i_mask[p] ? SUM_W'($signed(i_value[p])) : '0;
    end
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int WIDTH = LEAVES >> (l + 1);
    logic signed [WIDTH-1:0][SUM_W-1:0] pair_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pair_r <= '0;
      end else begin
        for (int k = 0; k < WIDTH; k++) begin
          pair_r[k] <= $signed(level[l][2*k]) + $signed(level[l][2*k+1]);
        end
      end
    end

    always_comb begin
      level[l+1] = '0;
      for (int k = 0; k < WIDTH; k++) begin
        level[l+1][k] = pair_r[k];
      end
    end
  end

  // Reciprocal of the contributing count, kept in step with the sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_r <= '0;
    end else begin
      recip_r[0] <= recip(count_mask(i_mask));
      for (int l = 1; l < LEVELS; l++) begin
        recip_r[l] <= recip_r[l-1];
      end
    end
  end

  assign o_sum   = $signed(level[LEVELS][0]);
  assign o_recip = recip_r[LEVELS-1];

endmodule
