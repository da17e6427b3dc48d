// Compensator of every rail around one shared MAC
//
// A free-running slot bit gives rail 0 the even cycles and rail 1 the odd cycles of the MAC,
// whether the other rail is running or not, so no rail ever waits for the other. Each rail
// sequences its own seven products, and the MAC returns every product five cycles after its
// issue with the rail and operation as a tag.
module nvr_comp
  import nvr_pkg::*;
  import nvr_comp_pkg::*;
#(
    parameter int NUM_RAILS = 2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  rail_cfg_t   [NUM_RAILS-1:0]                 i_rail_cfg,
    input  coef_bank_t  [NUM_RAILS-1:0][           1:0] i_coef,
    input  logic        [NUM_RAILS-1:0]                 i_commit,
    input  rail_state_e [NUM_RAILS-1:0]                 i_rail_state,
    input  prot_state_e [NUM_RAILS-1:0]                 i_prot_state,
    input  logic        [NUM_RAILS-1:0][   VCODE_W-1:0] i_target,
    input  logic        [NUM_RAILS-1:0]                 i_boundary,
    input  logic        [NUM_RAILS-1:0]                 i_vsample_valid,
    input  logic        [NUM_RAILS-1:0][   VCODE_W-1:0] i_vsample,
    input  logic        [NUM_RAILS-1:0]                 i_rail_current_valid,
    input  logic signed [NUM_RAILS-1:0][RAIL_CUR_W-1:0] i_rail_current,
    input  logic        [NUM_RAILS-1:0]                 i_rail_valley,
    input  logic        [NUM_RAILS-1:0][   COUNT_W-1:0] i_drive_count,
    output logic        [NUM_RAILS-1:0]                 o_error_valid,
    output logic signed [NUM_RAILS-1:0][     ERR_W-1:0] o_error,
    output logic        [NUM_RAILS-1:0]                 o_duty_valid,
    output logic        [NUM_RAILS-1:0][    DUTY_W-1:0] o_duty,
    output logic        [NUM_RAILS-1:0][  ONTIME_W-1:0] o_ontime,
    output logic        [NUM_RAILS-1:0][           1:0] o_bank_in_use,
    output logic        [NUM_RAILS-1:0]                 o_swap_done,
    output logic        [NUM_RAILS-1:0][ OVERRUN_W-1:0] o_overrun_count
);

  // Slot owner, rail 0 in even cycles
  logic [RAIL_IDX_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + RAIL_IDX_W'(1);
    end
  end

  // Rails
  logic        [ NUM_RAILS-1:0]            issue_valid;
  mac_op_e     [ NUM_RAILS-1:0]            issue_op;
  coef_t       [ NUM_RAILS-1:0]            issue_coef;
  logic        [ NUM_RAILS-1:0][ACC_W-1:0] issue_operand;
  logic        [ MAX_RAILS-1:0]            flush;
  logic                                    product_valid;
  logic        [RAIL_IDX_W-1:0]            product_rail;
  mac_op_e                                 product_op;
  logic signed [     ACC_W-1:0]            product;

  logic        [ NUM_RAILS-1:0]            rail_flush;

  // Rails that the build lacks keep their MAC tags flushed
  always_comb begin
    flush = '1;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      flush[rail] = rail_flush[rail];
    end
  end

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    logic signed [ACC_W-1:0] rail_operand;

    nvr_comp_rail u_rail (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_own_slot          (slot_r == RAIL_IDX_W'(rail)),
        .i_rail_cfg          (i_rail_cfg[rail]),
        .i_coef              (i_coef[rail]),
        .i_rail_state        (i_rail_state[rail]),
        .i_prot_state        (i_prot_state[rail]),
        .i_target            (i_target[rail]),
        .i_vsample_valid     (i_vsample_valid[rail]),
        .i_vsample           (i_vsample[rail]),
        .i_rail_current_valid(i_rail_current_valid[rail]),
        .i_rail_current      (i_rail_current[rail]),
        .i_rail_valley       (i_rail_valley[rail]),
        .i_drive_count       (i_drive_count[rail]),
        .o_issue_valid       (issue_valid[rail]),
        .o_issue_op          (issue_op[rail]),
        .o_issue_coef        (issue_coef[rail]),
        .o_issue_operand     (rail_operand),
        .o_flush             (rail_flush[rail]),
        .i_product_valid     (product_valid && (product_rail == RAIL_IDX_W'(rail))),
        .i_product_op        (product_op),
        .i_product           (product),
        .o_error_valid       (o_error_valid[rail]),
        .o_error             (o_error[rail]),
        .o_duty_valid        (o_duty_valid[rail]),
        .o_duty              (o_duty[rail]),
        .o_ontime            (o_ontime[rail]),
        .o_bank_in_use       (o_bank_in_use[rail]),
        .o_swap_done         (o_swap_done[rail]),
        .o_overrun_count     (o_overrun_count[rail])
    );

    assign issue_operand[rail] = rail_operand;
  end

  // The slot owner's request goes to the MAC
  logic                    mac_valid;
  mac_op_e                 mac_op;
  coef_t                   mac_coef;
  logic signed [ACC_W-1:0] mac_operand;

  always_comb begin
    mac_valid   = 1'b0;
    mac_op      = OP_B0;
    mac_coef    = '0;
    mac_operand = '0;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      if (slot_r == RAIL_IDX_W'(rail)) begin
        mac_valid   = issue_valid[rail];
        mac_op      = issue_op[rail];
        mac_coef    = issue_coef[rail];
        mac_operand = issue_operand[rail];
      end
    end
  end

  nvr_comp_mac u_mac (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue_valid  (mac_valid),
      .i_issue_rail   (slot_r),
      .i_issue_op     (mac_op),
      .i_issue_coef   (mac_coef),
      .i_issue_operand(mac_operand),
      .i_flush        (flush),
      .o_product_valid(product_valid),
      .o_product_rail (product_rail),
      .o_product_op   (product_op),
      .o_product      (product)
  );

`ifndef SYNTHESIS
  // Every rail request falls in its own slot and reaches the MAC
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_check
    property p_slot_owner;
      @(posedge i_clk) disable iff (!i_rst_n)
      issue_valid[rail] |-> (slot_r == RAIL_IDX_W'(rail)) && mac_valid;
    endproperty
    a_slot_owner :
    assert property (p_slot_owner);

    // Every product returns to its own rail after the MAC latency
    property p_product_return;
      @(posedge i_clk) disable iff (!i_rst_n || rail_flush[rail])
      issue_valid[rail] |-> ##MAC_LATENCY (product_valid && (product_rail == RAIL_IDX_W'(rail)));
    endproperty
    a_product_return :
    assert property (p_product_return);

    // A period commit reaches the on-time within the two multiply stages. The expected on-time
    // is carried in registers cleared by reset and flush, so no check compares with a value from
    // before either.
    logic [1:0]               commit_seen_r;
    logic [1:0][ONTIME_W-1:0] commit_ontime_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || rail_flush[rail]) begin
        commit_seen_r   <= '0;
        commit_ontime_r <= '0;
      end else begin
        commit_seen_r <= {commit_seen_r[0], i_commit[rail]};
        commit_ontime_r <= {
          commit_ontime_r[0],
          ONTIME_W'(((DUTY_W + PERIOD_W)'(g_rail[rail].u_rail.duty_r)
              * (DUTY_W + PERIOD_W)'(i_rail_cfg[rail].period)) >> (DUTY_W - DITHER_W))
        };
      end
    end

    property p_commit_ontime;
      @(posedge i_clk) disable iff (!i_rst_n || rail_flush[rail])
      commit_seen_r[1] |-> o_ontime[rail] == commit_ontime_r[1];
    endproperty
    a_commit_ontime :
    assert property (p_commit_ontime);
  end

  // Products come back in the parity opposite to their issue
  property p_product_parity;
    @(posedge i_clk) disable iff (!i_rst_n) product_valid |-> product_rail != slot_r;
  endproperty
  a_product_parity :
  assert property (p_product_parity);
`endif

  // The boundary is not needed because the on-time multiply follows the period every cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_RAILS-1:0] unused_boundary;
  assign unused_boundary = i_boundary;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
