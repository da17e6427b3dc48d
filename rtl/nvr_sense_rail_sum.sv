// Neckar-VR rail current: adder tree over the phase averages at a boundary
//
// At the boundary we mask the latest average of every phase that is not active or shedding on
// this rail and add the sixteen leaves pairwise, one tree level per cycle. The sum is valid
// exactly four cycles after the boundary in both builds, because the tree is always sized for
// sixteen leaves and missing phases are constant zeros. The rail's valley flag of the boundary
// travels beside the sum.
module nvr_sense_rail_sum
  import nvr_pkg::*;
#(
    parameter int NUM_PHASES = 12
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_boundary,
    input  logic        [NUM_PHASES-1:0]            i_include,
    input  logic signed [NUM_PHASES-1:0][CUR_W-1:0] i_phase_avg,
    input  logic                                    i_valley,
    output logic                                    o_rail_current_valid,
    output logic signed [RAIL_CUR_W-1:0]            o_rail_current,
    output logic                                    o_rail_valley
);

  localparam int LEAVES = 1 << PHASE_IDX_W;
  localparam int SUM_LEVELS = PHASE_IDX_W;

  logic signed [RAIL_CUR_W-1:0] leaf     [  LEAVES];
  logic signed [RAIL_CUR_W-1:0] level1_r [LEAVES/2];
  logic signed [RAIL_CUR_W-1:0] level2_r [LEAVES/4];
  logic signed [RAIL_CUR_W-1:0] level3_r [LEAVES/8];
  logic signed [RAIL_CUR_W-1:0] total_r;
  logic        [SUM_LEVELS-1:0] valid_r;
  logic        [SUM_LEVELS-1:0] valley_r;

  // Masked leaves
  for (genvar leaf_index = 0; leaf_index < LEAVES; leaf_index++) begin : g_leaf
    if (leaf_index < NUM_PHASES) begin : g_phase
      assign leaf[leaf_index] = i_include[leaf_index] ? RAIL_CUR_W'($signed(
          i_phase_avg[leaf_index]
      )) : '0;
    end else begin : g_empty
      assign leaf[leaf_index] = '0;
    end
  end

  // One tree level per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      valley_r <= '0;
      total_r  <= '0;
      for (int index = 0; index < LEAVES / 2; index++) begin
        level1_r[index] <= '0;
      end
      for (int index = 0; index < LEAVES / 4; index++) begin
        level2_r[index] <= '0;
      end
      for (int index = 0; index < LEAVES / 8; index++) begin
        level3_r[index] <= '0;
      end
    end else begin
      valid_r  <= {valid_r[SUM_LEVELS-2:0], i_boundary};
      valley_r <= {valley_r[SUM_LEVELS-2:0], i_boundary && i_valley};
      if (i_boundary) begin
        for (int index = 0; index < LEAVES / 2; index++) begin
          level1_r[index] <= leaf[2*index] + leaf[2*index+1];
        end
      end
      if (valid_r[0]) begin
        for (int index = 0; index < LEAVES / 4; index++) begin
          level2_r[index] <= level1_r[2*index] + level1_r[2*index+1];
        end
      end
      if (valid_r[1]) begin
        for (int index = 0; index < LEAVES / 8; index++) begin
          level3_r[index] <= level2_r[2*index] + level2_r[2*index+1];
        end
      end
      if (valid_r[2]) begin
        total_r <= level3_r[0] + level3_r[1];
      end
    end
  end

  assign o_rail_current_valid = valid_r[SUM_LEVELS-1];
  assign o_rail_current = total_r;
  assign o_rail_valley = valley_r[SUM_LEVELS-1];

`ifndef SYNTHESIS
  // Sum exactly four cycles after the boundary
  a_sum_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_boundary |-> ##(SUM_LEVELS) o_rail_current_valid);

  // Valley flag of the same boundary, and only with a sum
  a_valley_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rail_current_valid |-> o_rail_valley == $past(
      i_valley, SUM_LEVELS
  ));

  a_valley_with_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rail_valley |-> o_rail_current_valid);
`endif

endmodule
