// Formal harness for nvr_comp: slot ownership and the fixed update bound of each rail
//
// Every input is free, coefficients, samples and settings included, and may change in any
// cycle. We keep our own slot parity from reset and follow each rail's update from its start,
// counting its MAC issues and its duty strobe, and we check that every issued product comes
// back to its own rail exactly five cycles later unless the rail stops accepting.
module nvr_comp_formal
  import nvr_pkg::*;
  import nvr_comp_pkg::*;
#(
  parameter int NUM_RAILS = 2
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  rail_cfg_t   [NUM_RAILS-1:0]                 i_rail_cfg,
  input  coef_bank_t  [NUM_RAILS-1:0][1:0]            i_coef,
  input  logic        [NUM_RAILS-1:0]                 i_commit,
  input  rail_state_e [NUM_RAILS-1:0]                 i_rail_state,
  input  prot_state_e [NUM_RAILS-1:0]                 i_prot_state,
  input  logic        [NUM_RAILS-1:0][VCODE_W-1:0]    i_target,
  input  logic        [NUM_RAILS-1:0]                 i_boundary,
  input  logic        [NUM_RAILS-1:0]                 i_vsample_valid,
  input  logic        [NUM_RAILS-1:0][VCODE_W-1:0]    i_vsample,
  input  logic        [NUM_RAILS-1:0]                 i_rail_current_valid,
  input  logic signed [NUM_RAILS-1:0][RAIL_CUR_W-1:0] i_rail_current,
  input  logic        [NUM_RAILS-1:0]                 i_rail_valley,
  input  logic        [NUM_RAILS-1:0][nvr_pkg::COUNT_W-1:0] i_drive_count
);

  // The specification's worst case, an update that starts in an own cycle, traces its duty 15
  // cycles after the start and issues its last product 16 cycles after it
  localparam int DUTY_BOUND = 15;
  localparam int LAST_ISSUE_BOUND = 16;
  localparam int AGE_W = 5;
  localparam int COUNT_W = 4;

  logic [NUM_RAILS-1:0]                 duty_valid;
  logic [NUM_RAILS-1:0][DUTY_W-1:0]     duty;
  logic [NUM_RAILS-1:0][ONTIME_W-1:0]   ontime;
  logic [NUM_RAILS-1:0][1:0]            bank_in_use;
  logic [NUM_RAILS-1:0]                 swap_done;
  logic [NUM_RAILS-1:0][OVERRUN_W-1:0]  overrun_count;
  logic [NUM_RAILS-1:0]                 error_valid;
  logic [NUM_RAILS-1:0][ERR_W-1:0]      error;

  nvr_comp #(
    .NUM_RAILS(NUM_RAILS)
  ) u_dut (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_rail_cfg          (i_rail_cfg),
    .i_coef              (i_coef),
    .i_commit            (i_commit),
    .i_rail_state        (i_rail_state),
    .i_prot_state        (i_prot_state),
    .i_target            (i_target),
    .i_boundary          (i_boundary),
    .i_vsample_valid     (i_vsample_valid),
    .i_vsample           (i_vsample),
    .i_rail_current_valid(i_rail_current_valid),
    .i_rail_current      (i_rail_current),
    .i_rail_valley       (i_rail_valley),
    .i_drive_count       (i_drive_count),
    .o_error_valid       (error_valid),
    .o_error             (error),
    .o_duty_valid        (duty_valid),
    .o_duty              (duty),
    .o_ontime            (ontime),
    .o_bank_in_use       (bank_in_use),
    .o_swap_done         (swap_done),
    .o_overrun_count     (overrun_count)
  );

  // Reset in the first cycle, checks from the cycle after
  logic first_r = 1'b1;
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      checking_r <= 1'b1;
    end
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Own parity, rail 0 in the even cycles after reset
  logic parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= 1'b0;
    end else begin
      parity_r <= !parity_r;
    end
  end

  // MAC requests only from the slot owner
  a_mac_slot :
  assert property (@(posedge i_clk) !checking_r || !i_rst_n || !u_dut.mac_valid ||
                   (u_dut.u_mac.i_issue_rail == parity_r));

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    logic                     accept;
    logic                     start;
    logic                     issue;
    logic                     product;
    logic                     tracking_r;
    logic [AGE_W-1:0]         age_r;
    logic [COUNT_W-1:0]       issued_r;
    logic                     duty_seen_r;
    logic [MAC_LATENCY-1:0]   flight_r;

    assign accept  = ((i_rail_state[rail] == RAIL_SOFT_START) || (i_rail_state[rail] == RAIL_RUN))
                   && (i_prot_state[rail] == PROT_NORMAL);
    assign start   = u_dut.g_rail[rail].u_rail.start;
    assign issue   = u_dut.issue_valid[rail];
    assign product = u_dut.product_valid && (u_dut.product_rail == RAIL_IDX_W'(rail));

    // Follow one update from its start
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !accept) begin
        tracking_r  <= 1'b0;
        age_r       <= '0;
        issued_r    <= '0;
        duty_seen_r <= 1'b0;
      end else if (start) begin
        tracking_r  <= 1'b1;
        age_r       <= AGE_W'(1);
        issued_r    <= COUNT_W'(issue);
        duty_seen_r <= 1'b0;
      end else if (tracking_r) begin
        age_r       <= (age_r == '1) ? age_r : age_r + AGE_W'(1);
        issued_r    <= issued_r + COUNT_W'(issue);
        duty_seen_r <= duty_seen_r || duty_valid[rail];
      end
    end

    // Products in flight, dropped when the rail stops accepting
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flight_r <= '0;
      end else begin
        flight_r <= {flight_r[MAC_LATENCY-2:0], issue} & {MAC_LATENCY{accept}};
      end
    end

    // Products only in the rail's own parity
    a_own_parity :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n || !issue ||
                     (parity_r == 1'(rail)));

    // Every product returns to its rail exactly MAC_LATENCY cycles after the issue
    a_product_return :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n ||
                     (product == flight_r[MAC_LATENCY-1]));

    // No product and no duty outside an update
    a_issue_in_update :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n || !issue || start || tracking_r);
    a_duty_in_update :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n || !duty_valid[rail] ||
                     (tracking_r && !duty_seen_r));

    // The duty and all seven products within their bounds
    a_duty_bound :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n || !accept || !tracking_r ||
                     (age_r <= AGE_W'(DUTY_BOUND)) || duty_seen_r);
    a_issue_bound :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n || !accept || !tracking_r ||
                     (age_r <= AGE_W'(LAST_ISSUE_BOUND)) || (issued_r == COUNT_W'(NUM_COEFS)));
    a_issue_count :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n || !tracking_r ||
                     (issued_r <= COUNT_W'(NUM_COEFS)));

    // Swap done is registered against the bank of the cycle before, bank 0 after reset
    logic bank_q;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_q <= 1'b0;
      end else begin
        bank_q <= i_rail_cfg[rail].bank_select;
      end
    end

    // Swap done only when no partial and no output in flight uses the other bank
    a_swap_done_free :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n || !swap_done[rail] ||
                     (!bank_in_use[rail][!bank_q] &&
                      (u_dut.g_rail[rail].u_rail.pend_bank_r == bank_q) &&
                      (!u_dut.g_rail[rail].u_rail.inflight_r ||
                       (u_dut.g_rail[rail].u_rail.cur_bank_r == bank_q))));

    // The next update starts only after the last one issued everything
    a_start_after_update :
    assert property (@(posedge i_clk) !checking_r || !i_rst_n || !start || !tracking_r ||
                     ((issued_r == COUNT_W'(NUM_COEFS)) && duty_seen_r));
  end

endmodule
