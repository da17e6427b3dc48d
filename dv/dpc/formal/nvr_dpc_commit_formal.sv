// Formal harness for DPC commits, driven from the APB4 port
module nvr_dpc_commit_formal
  import nvr_dpc_pkg::*;
#(
    parameter string CHECK = "all"
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 port
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,

    // Window timing and everything the register file only shows
    input logic                 i_window_end,
    input logic                 i_publish,
    input logic                 i_throttle_n,
    input logic [   CODE_W-1:0] i_lowest,
    input logic                 i_lost_bit,
    input logic                 i_lost_set,
    input logic                 i_all_masked,
    input logic                 i_domain_lost,
    input logic                 i_emerg_held,
    input logic                 i_warn_held,
    input logic [COUNTER_W-1:0] i_emerg_events,
    input logic [COUNTER_W-1:0] i_warn_events,
    input logic                 i_emerg_status,
    input logic                 i_warn_status,
    input logic [  RATIO_W-1:0] i_ratio,
    input logic [   WIDE_W-1:0] i_edges,
    input logic [COUNTER_W-1:0] i_telem_dropped,
    input logic                 i_dropped_status,
    input logic                 i_stale_now,
    input logic                 i_stale_status,
    input logic                 i_energy_saturated,
    input logic [ ENERGY_W-1:0] i_window_estimate,
    input logic [ ENERGY_W-1:0] i_window_measured,
    input logic [   WIDE_W-1:0] i_energy_estimate,
    input logic [   WIDE_W-1:0] i_energy_measured,
    input logic [   WIDE_W-1:0] i_window_count,
    input logic [ ENERGY_W-1:0] i_average1,
    input logic [ ENERGY_W-1:0] i_average2,
    input logic [ MARGIN_W-1:0] i_margin1,
    input logic [ MARGIN_W-1:0] i_margin2,
    input logic                 i_margin_saturated,
    input logic                 i_peak_active,
    input logic                 i_peak_status,
    input logic [  RATIO_W-1:0] i_cap_ratio,
    input logic                 i_cap_status
);

  localparam int COMMIT_GO_BIT = 0;

  // Outputs that these proofs do not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [APB_DATA_W-1:0] prdata;
  logic                         window_change;
  logic                         throttle_active;
  logic                         lowest_read;
  logic                         lost_clear;
  logic                         irq;
  logic                         trace_window_valid;
  logic        [  ENERGY_W-1:0] trace_window_estimate;
  logic        [  ENERGY_W-1:0] trace_window_measured;
  logic        [   RATIO_W-1:0] trace_window_cap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         pready;
  logic                         pslverr;
  global_cfg_t                  global_cfg;
  domain_cfg_t                  domain_cfg;
  sensor_cfg_t                  sensor_cfg;
  logic        [  WEIGHT_W-1:0] weight;
  logic        [   TELEM_W-1:0] icc_max;

  nvr_dpc_ctrl #(
      .NUM_DOMAINS       (1),
      .SENSORS_PER_DOMAIN(1),
      .NUM_EVENTS        (1),
      .NUM_RAILS         (1)
  ) u_ctrl (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_psel                 (i_psel),
      .i_penable              (i_penable),
      .i_pwrite               (i_pwrite),
      .i_paddr                (i_paddr),
      .i_pwdata               (i_pwdata),
      .i_pstrb                (i_pstrb),
      .o_pready               (pready),
      .o_pslverr              (pslverr),
      .o_prdata               (prdata),
      .i_throttle_n           (i_throttle_n),
      .o_global               (global_cfg),
      .o_domain               (domain_cfg),
      .o_sensor               (sensor_cfg),
      .o_weight               (weight),
      .o_icc_max              (icc_max),
      .o_window_change        (window_change),
      .o_throttle_active      (throttle_active),
      .o_lowest_read          (lowest_read),
      .o_lost_clear           (lost_clear),
      .i_window_end           (i_window_end),
      .i_publish              (i_publish),
      .i_lowest               (i_lowest),
      .i_lost_bits            (i_lost_bit),
      .i_lost_set             (i_lost_set),
      .i_all_masked           (i_all_masked),
      .i_domain_lost          (i_domain_lost),
      .i_emerg_held           (i_emerg_held),
      .i_warn_held            (i_warn_held),
      .i_emerg_events         (i_emerg_events),
      .i_warn_events          (i_warn_events),
      .i_emerg_status         (i_emerg_status),
      .i_warn_status          (i_warn_status),
      .i_ratio                (i_ratio),
      .i_edges                (i_edges),
      .i_telem_dropped        (i_telem_dropped),
      .i_dropped_status       (i_dropped_status),
      .i_stale_now            (i_stale_now),
      .i_stale_status         (i_stale_status),
      .i_energy_saturated     (i_energy_saturated),
      .i_window_estimate      (i_window_estimate),
      .i_window_measured      (i_window_measured),
      .i_energy_estimate      (i_energy_estimate),
      .i_energy_measured      (i_energy_measured),
      .i_window_count         (i_window_count),
      .i_average1             (i_average1),
      .i_average2             (i_average2),
      .i_margin1              (i_margin1),
      .i_margin2              (i_margin2),
      .i_margin_saturated     (i_margin_saturated),
      .i_peak_active          (i_peak_active),
      .i_peak_status          (i_peak_status),
      .i_cap_ratio            (i_cap_ratio),
      .i_cap_status           (i_cap_status),
      .o_irq                  (irq),
      .o_trace_window_valid   (trace_window_valid),
      .o_trace_window_estimate(trace_window_estimate),
      .o_trace_window_measured(trace_window_measured),
      .o_trace_window_cap     (trace_window_cap)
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

  // APB4 requester rules, free in the first cycle after a reset
  logic                  psel_q;
  logic                  penable_q;
  logic                  pready_q;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [           3:0] pstrb_q;
  logic                  reset_done_q;
  logic                  transfer_open;

  always_ff @(posedge i_clk) begin
    psel_q       <= i_psel;
    penable_q    <= i_penable;
    pready_q     <= pready;
    pwrite_q     <= i_pwrite;
    paddr_q      <= i_paddr;
    pwdata_q     <= i_pwdata;
    pstrb_q      <= i_pstrb;
    reset_done_q <= i_rst_n;
  end

  assign transfer_open = psel_q && !(penable_q && pready_q);

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (!first_r && reset_done_q) begin
      assume (!transfer_open || (i_psel && i_penable && i_pwrite == pwrite_q &&
                                 i_paddr == paddr_q && i_pwdata == pwdata_q &&
                                 i_pstrb == pstrb_q));
      assume (!(i_psel && i_penable) || transfer_open);
    end

    // The meter ends windows only while the DPC is enabled
    assume (!i_window_end || global_cfg.en);
  end

  // Commit edges as the specification places them
  logic go;
  logic commit;
  logic pending_r;

  assign go = i_psel && i_penable && pready && !pslverr && i_pwrite && (i_paddr == REG_COMMIT) &&
      i_pwdata[COMMIT_GO_BIT] && i_pstrb[0];
  assign commit = (go && !global_cfg.en) || (pending_r && i_window_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || commit) begin
      pending_r <= 1'b0;
    end else if (go) begin
      pending_r <= 1'b1;
    end
  end

  // Every active setting, and its shadow one cycle late
  localparam int ACTIVE_W = $bits(
      global_cfg_t
  ) + $bits(
      domain_cfg_t
  ) + $bits(
      sensor_cfg_t
  ) + WEIGHT_W + TELEM_W;

  logic [ACTIVE_W-1:0] active;
  logic [ACTIVE_W-1:0] shadow;
  logic [ACTIVE_W-1:0] active_q;
  logic [ACTIVE_W-1:0] shadow_q;
  logic                commit_q;
  /* verilator lint_off PROCASSINIT */
  logic                live_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  assign active = {global_cfg, domain_cfg, sensor_cfg, weight, icc_max};
  assign shadow = {
    u_ctrl.u_settings.global_shadow_r,
    u_ctrl.u_settings.domain_shadow_r,
    u_ctrl.u_settings.sensor_shadow_r,
    u_ctrl.u_settings.weight_shadow_r,
    u_ctrl.u_settings.icc_shadow_r
  };

  always_ff @(posedge i_clk) begin
    active_q <= active;
    shadow_q <= shadow;
    commit_q <= commit;
    live_q   <= checking_r && i_rst_n;
  end

  // The pending flag of the model is the register file's own
  a_model_pending :
  assert property (@(posedge i_clk) !checking_r || pending_r == u_ctrl.commit_pending);

  // Active settings change only at a commit edge
  if (CHECK == "all" || CHECK == "commit_edge") begin : g_commit_edge
    a_commit_edge :
    assert property (@(posedge i_clk) !live_q || commit_q || active == active_q);
  end

  // A commit edge moves every active setting to its shadow together
  if (CHECK == "all" || CHECK == "commit_copy") begin : g_commit_copy
    a_commit_copy :
    assert property (@(posedge i_clk) !live_q || !commit_q || active == shadow_q);
  end

endmodule
