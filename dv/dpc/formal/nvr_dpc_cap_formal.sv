// Formal harness for the DPC cap controller and its clamps
module nvr_dpc_cap_formal
  import nvr_dpc_pkg::*;
#(
    parameter string CHECK = "all"
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings, moving only at a window end or while disabled
    input logic                           i_enable,
    input logic                           i_cap_en,
    input logic                           i_limit_en,
    input logic signed [      GAIN_W-1:0] i_kp,
    input logic signed [      GAIN_W-1:0] i_ki,
    input logic        [GAIN_SHIFT_W-1:0] i_pi_shift,
    input logic        [     RATIO_W-1:0] i_ratio_min,

    // Window end and the controlling margin of the limit unit
    input logic                       i_window_end,
    input logic                       i_margin_valid,
    input logic signed [MARGIN_W-1:0] i_margin
);

  localparam int AGE_W = 8;
  localparam logic [AGE_W-1:0] PUBLISH_AGE = AGE_W'(PUBLISH_DELAY);
  localparam logic [AGE_W-1:0] MARGIN_AGE = AGE_W'(96);
  localparam logic [RATIO_W-1:0] ONE = RATIO_W'(RATIO_ONE);
  localparam logic [RATIO_W-1:0] FLOOR = RATIO_W'(RATIO_FLOOR);

  // Unit outputs that these proofs do not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic               cap_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               publish;
  logic [RATIO_W-1:0] cap_ratio;

  nvr_dpc_cap u_cap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_cap_en      (i_cap_en),
      .i_limit_en    (i_limit_en),
      .i_kp          (i_kp),
      .i_ki          (i_ki),
      .i_pi_shift    (i_pi_shift),
      .i_ratio_min   (i_ratio_min),
      .i_margin_valid(i_margin_valid),
      .i_margin      (i_margin),
      .i_publish     (publish),
      .o_cap_ratio   (cap_ratio),
      .o_cap_status  (cap_status)
  );

  // Reset in the first cycle, checks from the cycle after. The solver starts from any state, so
  // these two harness flags need initial values.
  /* verilator lint_off PROCASSINIT */
  logic first_r = 1'b1;
  logic checking_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      checking_r <= 1'b1;
    end
  end

  // Window computation timing, as proved for the meter and limit units
  logic [AGE_W-1:0] age_r;
  logic             margin_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      age_r         <= '0;
      margin_done_r <= 1'b0;
    end else if (i_window_end) begin
      age_r         <= AGE_W'(1);
      margin_done_r <= 1'b0;
    end else begin
      age_r         <= (age_r == '0 || age_r == PUBLISH_AGE) ? '0 : age_r + 1'b1;
      margin_done_r <= margin_done_r || i_margin_valid;
    end
  end

  assign publish = age_r == PUBLISH_AGE;

  // Settings move only with a commit, at a window end or while disabled
  localparam int SETTINGS_W = 3 + 2 * GAIN_W + GAIN_SHIFT_W + RATIO_W;

  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_q;
  logic                  settings_free_q;

  assign settings = {i_enable, i_cap_en, i_limit_en, i_kp, i_ki, i_pi_shift, i_ratio_min};

  always_ff @(posedge i_clk) begin
    settings_q      <= settings;
    settings_free_q <= !i_rst_n || !i_enable || i_window_end;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (!first_r) begin
      assume (settings_free_q || settings == settings_q);
    end
    assume (!i_window_end || (i_enable && age_r == '0));
    assume (!i_margin_valid || (i_enable && age_r != '0 && age_r <= MARGIN_AGE && !margin_done_r));
  end

  // Floor N of the computation behind the published cap ratio
  logic [RATIO_W-1:0] floor_now;
  logic [RATIO_W-1:0] floor_r;
  logic               capping;

  assign floor_now = (i_ratio_min < FLOOR) ? FLOOR : (i_ratio_min > ONE) ? ONE : i_ratio_min;
  assign capping   = i_enable && i_cap_en && i_limit_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !capping) begin
      floor_r <= FLOOR;
    end else if (publish && margin_done_r) begin
      floor_r <= floor_now;
    end
  end

  // Cap ratio within [N, 65536]
  if (CHECK == "all" || CHECK == "cap_range") begin : g_cap_range
    a_cap_range :
    assert property (@(posedge i_clk) !checking_r || (cap_ratio >= floor_r && cap_ratio <= ONE));
  end

  // Integrator within [N, 65536] x 2^16
  if (CHECK == "all" || CHECK == "integrator_range") begin : g_integrator_range
    a_integrator_range :
    assert property (@(posedge i_clk) !checking_r || (u_cap.integrator_r >= $signed(
        {1'b0, floor_r, INTEGRATOR_FRAC'(0)}
    ) && u_cap.integrator_r <= $signed(
        {1'b0, ONE, INTEGRATOR_FRAC'(0)}
    )));
  end

  // Lemmas, proved in every task. They place the steps, the staged result and the unit's own
  // floor in the window, so that k-induction starts from states that agree with the timing.
  // Steps of nvr_dpc_cap from the margin to the staged ratio. This must follow the unit, because
  // a hierarchical reference cannot size a parameter.
  localparam int CAP_STEPS = 11;
  localparam logic [AGE_W-1:0] STEPS_DONE_AGE = MARGIN_AGE + AGE_W'(CAP_STEPS + 1);
  localparam logic signed [INTEGRATOR_W-1:0] INTEGRATOR_ONE = INTEGRATOR_W'(RATIO_ONE) << 16;
  localparam logic signed [INTEGRATOR_W-1:0] INTEGRATOR_FLOOR = INTEGRATOR_W'(RATIO_FLOOR) << 16;

  logic signed [INTEGRATOR_W-1:0] unit_floor;

  assign unit_floor = $signed({1'b0, u_cap.floor_r, INTEGRATOR_FRAC'(0)});

  a_model_age :
  assert property (@(posedge i_clk) !checking_r || age_r <= PUBLISH_AGE);
  a_model_steps :
  assert property (@(posedge i_clk) !checking_r || u_cap.step_r == '0 ||
                   (capping && margin_done_r && age_r >= AGE_W'(2) && age_r < STEPS_DONE_AGE &&
                    ((u_cap.step_r & (u_cap.step_r - 1'b1)) == '0)));
  for (genvar step = 0; step < CAP_STEPS; step++) begin : g_model_step
    a_model_step_age :
    assert property (@(posedge i_clk) !checking_r || !u_cap.step_r[step] ||
                     age_r <= MARGIN_AGE + AGE_W'(step + 1));
  end
  a_model_ready :
  assert property (@(posedge i_clk) !checking_r || !u_cap.ready_r ||
                   (capping && margin_done_r && age_r >= AGE_W'(2) && u_cap.step_r == '0));
  a_model_progress :
  assert property (@(posedge i_clk) !checking_r || !capping || !margin_done_r || age_r == '0 ||
                   u_cap.step_r != '0 || u_cap.ready_r);
  a_model_floor :
  assert property (@(posedge i_clk) !checking_r || (u_cap.floor_r >= FLOOR && u_cap.floor_r <= ONE &&
                   (age_r < AGE_W'(2) || u_cap.floor_r == floor_now) &&
                   floor_r >= FLOOR && floor_r <= ONE));
  a_model_staged :
  assert property (@(posedge i_clk) !checking_r ||
                   (u_cap.integrator_next_r >= INTEGRATOR_FLOOR &&
                    u_cap.integrator_next_r <= INTEGRATOR_ONE &&
                    u_cap.ratio_next_r >= FLOOR && u_cap.ratio_next_r <= ONE &&
                    (!(u_cap.ready_r || u_cap.step_r[CAP_STEPS-1] || u_cap.step_r[CAP_STEPS-2]) ||
                     u_cap.integrator_next_r >= unit_floor) &&
                    (!u_cap.ready_r || u_cap.ratio_next_r >= u_cap.floor_r)));
  a_model_published :
  assert property (@(posedge i_clk) !checking_r ||
                   (cap_ratio >= floor_r && cap_ratio <= ONE &&
                    u_cap.integrator_r >= $signed(
      {1'b0, floor_r, INTEGRATOR_FRAC'(0)}
  ) && u_cap.integrator_r <= INTEGRATOR_ONE));

endmodule
