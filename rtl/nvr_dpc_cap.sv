// Power-cap PI controller
//
// Each window's controlling margin goes through one pipelined multiplier twice, first with KP
// and then with KI, and the integrator update, the anti-windup hold and both clamps follow one
// step per cycle. The new integrator and cap ratio wait in staging registers and move at the
// publish edge. Whenever capping is off or the DPC is disabled we hold the integrator at
// 65536 x 2^16 and the ratio at 65536 instead.
module nvr_dpc_cap
  import nvr_dpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Active settings
    input logic                           i_enable,
    input logic                           i_cap_en,
    input logic                           i_limit_en,
    input logic signed [      GAIN_W-1:0] i_kp,
    input logic signed [      GAIN_W-1:0] i_ki,
    input logic        [GAIN_SHIFT_W-1:0] i_pi_shift,
    input logic        [     RATIO_W-1:0] i_ratio_min,

    // Controlling margin from the limit unit
    input logic                       i_margin_valid,
    input logic signed [MARGIN_W-1:0] i_margin,
    input logic                       i_publish,

    output logic [RATIO_W-1:0] o_cap_ratio,
    output logic               o_cap_status
);

  localparam int HALF_W = MARGIN_W / 2;
  localparam int PARTIAL_W = GAIN_W + HALF_W + 1;
  localparam int QUARTER_W = MARGIN_W / 4;
  localparam int QUARTER_PRODUCT_W = GAIN_W + QUARTER_W + 1;
  localparam int NUM_QUARTERS = 4;
  localparam int SUM_W = INTEGRATOR_W + 1;
  localparam int WHOLE_W = SUM_W - INTEGRATOR_FRAC;
  localparam logic signed [INTEGRATOR_W-1:0] INTEGRATOR_ONE =
      INTEGRATOR_W'(RATIO_ONE) << INTEGRATOR_FRAC;
  localparam logic signed [WHOLE_W-1:0] WHOLE_ONE = WHOLE_W'(RATIO_ONE);

  // Steps after the margin, named by the register that loads at the end of the step
  localparam int STEP_GAIN_I = 0;
  localparam int STEP_P = 3;
  localparam int STEP_Q = 4;
  localparam int STEP_SUM = 5;
  localparam int STEP_WINDUP = 6;
  localparam int STEP_CANDIDATE = 7;
  localparam int STEP_INTEGRATOR = 8;
  localparam int STEP_OUTPUT = 9;
  localparam int STEP_RATIO = 10;
  localparam int STEPS = 11;

  logic capping_off;

  assign capping_off = !i_enable || !i_cap_en || !i_limit_en;

  // Step sequence
  logic [STEPS-1:0] step_r;
  logic             ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || capping_off) begin
      step_r  <= '0;
      ready_r <= 1'b0;
    end else begin
      step_r <= {step_r[STEPS-2:0], i_margin_valid};
      if (step_r[STEP_RATIO]) begin
        ready_r <= 1'b1;
      end else if (i_publish) begin
        ready_r <= 1'b0;
      end
    end
  end

  // Multiplier registers carry no reset because the steps qualify them.
  logic signed [           GAIN_W-1:0] gain_r;
  logic signed [         MARGIN_W-1:0] operand_r;
  logic signed [QUARTER_PRODUCT_W-1:0] quarter_r      [NUM_QUARTERS];
  logic signed [        PARTIAL_W-1:0] partial_low_r;
  logic signed [        PARTIAL_W-1:0] partial_high_r;
  logic signed [        PRODUCT_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    if (i_margin_valid) begin
      gain_r    <= i_kp;
      operand_r <= i_margin;
    end else if (step_r[STEP_GAIN_I]) begin
      gain_r <= i_ki;
    end
  end

  // Partial products and their sums, free running on held operands. A 16 by 17 product does not
  // fit one cycle at the slow corner, so the margin is taken a byte at a time and the bytes are
  // paired in the next stage.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_QUARTERS - 1; i++) begin
      quarter_r[i] <= gain_r * $signed({1'b0, operand_r[i*QUARTER_W+:QUARTER_W]});
    end
    quarter_r[NUM_QUARTERS-1] <= gain_r * $signed(operand_r[MARGIN_W-1-:QUARTER_W]);

    partial_low_r <= PARTIAL_W'(quarter_r[0]) + (PARTIAL_W'(quarter_r[1]) <<< QUARTER_W);
    partial_high_r <= PARTIAL_W'(quarter_r[2]) + (PARTIAL_W'(quarter_r[3]) <<< QUARTER_W);
    product_r <= PRODUCT_W'(partial_low_r) + (PRODUCT_W'(partial_high_r) <<< HALF_W);
  end

  // Controller
  logic        [     RATIO_W-1:0] floor_r;
  logic signed [   PRODUCT_W-1:0] p_r;
  logic signed [   PRODUCT_W-1:0] q_r;
  logic signed [       SUM_W-1:0] sum_r;
  logic signed [       SUM_W-1:0] advance_r;
  logic                           windup_r;
  logic signed [       SUM_W-1:0] candidate_r;
  logic signed [INTEGRATOR_W-1:0] integrator_next_r;
  logic signed [       SUM_W-1:0] output_r;
  logic        [     RATIO_W-1:0] ratio_next_r;
  logic signed [INTEGRATOR_W-1:0] integrator_r;
  logic        [     RATIO_W-1:0] cap_ratio_r;

  logic signed [     WHOLE_W-1:0] whole;
  logic signed [     WHOLE_W-1:0] whole_floor;
  logic                           at_top;
  logic                           at_floor;
  logic signed [       SUM_W-1:0] integrator_low;
  logic signed [       SUM_W-1:0] integrator_high;
  logic signed [     WHOLE_W-1:0] output_whole;

  assign whole           = WHOLE_W'(sum_r >>> INTEGRATOR_FRAC);
  assign whole_floor     = WHOLE_W'(floor_r);
  assign at_top          = whole >= WHOLE_ONE;
  assign at_floor        = whole <= whole_floor;
  assign integrator_low  = SUM_W'({floor_r, INTEGRATOR_FRAC'(0)});
  assign integrator_high = SUM_W'(INTEGRATOR_ONE);
  assign output_whole    = WHOLE_W'(output_r >>> INTEGRATOR_FRAC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_r           <= RATIO_W'(RATIO_FLOOR);
      p_r               <= '0;
      q_r               <= '0;
      sum_r             <= '0;
      advance_r         <= '0;
      windup_r          <= 1'b0;
      candidate_r       <= '0;
      integrator_next_r <= INTEGRATOR_ONE;
      output_r          <= '0;
      ratio_next_r      <= RATIO_W'(RATIO_ONE);
    end else begin
      // N = clamp(RATIO_MIN, 1024, 65536)
      if (i_ratio_min < RATIO_W'(RATIO_FLOOR)) begin
        floor_r <= RATIO_W'(RATIO_FLOOR);
      end else if (i_ratio_min > RATIO_W'(RATIO_ONE)) begin
        floor_r <= RATIO_W'(RATIO_ONE);
      end else begin
        floor_r <= i_ratio_min;
      end

      // Scaled gain products
      if (step_r[STEP_P]) begin
        p_r <= product_r >>> i_pi_shift;
      end
      if (step_r[STEP_Q]) begin
        q_r <= product_r >>> i_pi_shift;
      end

      // I + p and I + q
      if (step_r[STEP_SUM]) begin
        sum_r     <= SUM_W'(integrator_r) + SUM_W'(p_r);
        advance_r <= SUM_W'(integrator_r) + SUM_W'(q_r);
      end

      // Hold the integrator against a clamp that the output already sits on
      if (step_r[STEP_WINDUP]) begin
        windup_r <= (at_top && (q_r > 0)) || (at_floor && (q_r < 0));
      end

      if (step_r[STEP_CANDIDATE]) begin
        candidate_r <= windup_r ? SUM_W'(integrator_r) : advance_r;
      end

      // Integrator clamp
      if (step_r[STEP_INTEGRATOR]) begin
        if (candidate_r < integrator_low) begin
          integrator_next_r <= INTEGRATOR_W'(integrator_low);
        end else if (candidate_r > integrator_high) begin
          integrator_next_r <= INTEGRATOR_ONE;
        end else begin
          integrator_next_r <= INTEGRATOR_W'(candidate_r);
        end
      end

      if (step_r[STEP_OUTPUT]) begin
        output_r <= SUM_W'(integrator_next_r) + SUM_W'(p_r);
      end

      // Output clamp
      if (step_r[STEP_RATIO]) begin
        if (output_whole < whole_floor) begin
          ratio_next_r <= floor_r;
        end else if (output_whole > WHOLE_ONE) begin
          ratio_next_r <= RATIO_W'(RATIO_ONE);
        end else begin
          ratio_next_r <= RATIO_W'(output_whole);
        end
      end
    end
  end

  // Published integrator and cap ratio
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || capping_off) begin
      integrator_r <= INTEGRATOR_ONE;
      cap_ratio_r  <= RATIO_W'(RATIO_ONE);
    end else if (i_publish && ready_r) begin
      integrator_r <= integrator_next_r;
      cap_ratio_r  <= ratio_next_r;
    end
  end

  assign o_cap_ratio = cap_ratio_r;
  assign o_cap_status = i_publish && !capping_off &&
      (ready_r ? (ratio_next_r < RATIO_W'(RATIO_ONE)) : (cap_ratio_r < RATIO_W'(RATIO_ONE)));

`ifndef SYNTHESIS
  // Edges since the last reset
  logic [2:0] since_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != '1) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // Window computation bound
  a_ready_at_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_publish && !capping_off |-> step_r == '0 && !i_margin_valid);

  a_one_computation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_margin_valid && !capping_off |-> step_r == '0 && !ready_r);

  // Clamps
  a_integrator_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      integrator_r >= (INTEGRATOR_W'(RATIO_FLOOR) << INTEGRATOR_FRAC) &&
      integrator_r <= INTEGRATOR_ONE);

  a_cap_ratio_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_ratio_r >= RATIO_W'(RATIO_FLOOR) && cap_ratio_r <= RATIO_W'(RATIO_ONE));

  a_staged_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r |-> integrator_next_r >= INTEGRATOR_W'({floor_r, INTEGRATOR_FRAC'(0)}) &&
      integrator_next_r <= INTEGRATOR_ONE && ratio_next_r >= floor_r &&
      ratio_next_r <= RATIO_W'(RATIO_ONE));

  a_held_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capping_off |=> integrator_r == INTEGRATOR_ONE && cap_ratio_r == RATIO_W'(RATIO_ONE));

  // The multiplier sees the margin and the gain of its step
  a_product_p :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (since_reset_r >= 3'd4) && step_r[STEP_P]
      |-> product_r == PRODUCT_W'(operand_r) * PRODUCT_W'($past(
      i_kp, 4
  )));
  a_product_q :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (since_reset_r >= 3'd4) && step_r[STEP_Q]
      |-> product_r == PRODUCT_W'(operand_r) * PRODUCT_W'($past(
      i_ki, 4
  )));

  // A published ratio and integrator respect the lower clamp of their computation
  logic signed [INTEGRATOR_W-1:0] floor_integrator;
  assign floor_integrator = INTEGRATOR_W'({floor_r, INTEGRATOR_FRAC'(0)});

  a_published_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_publish && ready_r && !capping_off |=>
      cap_ratio_r >= $past(
      floor_r
  ) && integrator_r >= $past(
      floor_integrator
  ));
`endif

endmodule
