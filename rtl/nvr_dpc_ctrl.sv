// Register file of the DPC behind its APB4 port.
// The front end decides each access in its first cycle and completes it in the second. The
// settings block holds the shadow and active copies with the commit, and the status block holds
// everything else that software sees. Their read words are ORed into the read data.
module nvr_dpc_ctrl
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter int SENSORS_PER_DOMAIN = 4,
    parameter int NUM_EVENTS = 8,
    parameter int NUM_RAILS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 port
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic [APB_DATA_W-1:0] o_prdata,

    // Throttle pin, asynchronous
    input logic i_throttle_n,

    // Active settings
    output global_cfg_t                                                    o_global,
    output domain_cfg_t [                   NUM_DOMAINS-1:0]               o_domain,
    output sensor_cfg_t [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0]               o_sensor,
    output logic        [        NUM_DOMAINS*NUM_EVENTS-1:0][WEIGHT_W-1:0] o_weight,
    output logic        [                     NUM_RAILS-1:0][ TELEM_W-1:0] o_icc_max,

    // Requests to the units
    output logic                                      o_window_change,
    output logic                                      o_throttle_active,
    output logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0] o_lowest_read,
    output logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0] o_lost_clear,

    // Meter timing
    input logic i_window_end,
    input logic i_publish,

    // Sense and droop
    input logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0][   CODE_W-1:0] i_lowest,
    input logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0]                i_lost_bits,
    input logic                                                     i_lost_set,
    input logic [                   NUM_DOMAINS-1:0]                i_all_masked,
    input logic [                   NUM_DOMAINS-1:0]                i_domain_lost,
    input logic [                   NUM_DOMAINS-1:0]                i_emerg_held,
    input logic [                   NUM_DOMAINS-1:0]                i_warn_held,
    input logic [                   NUM_DOMAINS-1:0][COUNTER_W-1:0] i_emerg_events,
    input logic [                   NUM_DOMAINS-1:0][COUNTER_W-1:0] i_warn_events,
    input logic                                                     i_emerg_status,
    input logic                                                     i_warn_status,

    // Clock
    input logic [NUM_DOMAINS-1:0][RATIO_W-1:0] i_ratio,
    input logic [NUM_DOMAINS-1:0][ WIDE_W-1:0] i_edges,

    // Meter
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

    // Limits and cap
    input logic        [ENERGY_W-1:0] i_average1,
    input logic        [ENERGY_W-1:0] i_average2,
    input logic signed [MARGIN_W-1:0] i_margin1,
    input logic signed [MARGIN_W-1:0] i_margin2,
    // A saturated margin has no status bit, because the reset limits saturate it in every window
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       i_margin_saturated,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       i_peak_active,
    input logic                       i_peak_status,
    input logic        [ RATIO_W-1:0] i_cap_ratio,
    input logic                       i_cap_status,

    // Interrupt and window trace
    output logic                o_irq,
    output logic                o_trace_window_valid,
    output logic [ENERGY_W-1:0] o_trace_window_estimate,
    output logic [ENERGY_W-1:0] o_trace_window_measured,
    output logic [ RATIO_W-1:0] o_trace_window_cap
);

  logic                  request_write_r;
  logic [APB_ADDR_W-1:0] request_addr_r;
  logic [APB_DATA_W-1:0] request_wdata_r;
  logic [           3:0] request_strb_r;
  logic                  peek;
  logic                  commit_pending;
  logic                  window_low;
  logic                  write;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_DATA_W-1:0] wmask;
  logic [APB_DATA_W-1:0] settings_rdata;
  logic [APB_DATA_W-1:0] status_rdata;

  // APB4 holds the address, direction, data and strobes from the setup phase to the end of the
  // transfer, so we sample them every cycle and the first access cycle decodes from flops. The
  // input delay then no longer sits in front of the read mux. No reset is needed, because a
  // transfer that waits through reset was also sampled in the last reset cycle.
  always_ff @(posedge i_clk) begin
    request_write_r <= i_pwrite;
    request_addr_r  <= i_paddr;
    request_wdata_r <= i_pwdata;
    request_strb_r  <= i_pstrb;
  end

  nvr_dpc_ctrl_apb #(
      .NUM_DOMAINS       (NUM_DOMAINS),
      .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN),
      .NUM_EVENTS        (NUM_EVENTS),
      .NUM_RAILS         (NUM_RAILS)
  ) u_apb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (request_write_r),
      .i_paddr         (request_addr_r),
      .i_pwdata        (request_wdata_r),
      .i_pstrb         (request_strb_r),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_prdata        (o_prdata),
      .i_commit_pending(commit_pending),
      .i_window_low    (window_low),
      .i_rdata         (settings_rdata | status_rdata),
      .o_peek          (peek),
      .o_lowest_read   (o_lowest_read),
      .o_write         (write),
      .o_addr          (addr),
      .o_wdata         (wdata),
      .o_wmask         (wmask)
  );

  nvr_dpc_ctrl_settings #(
      .NUM_DOMAINS       (NUM_DOMAINS),
      .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN),
      .NUM_EVENTS        (NUM_EVENTS),
      .NUM_RAILS         (NUM_RAILS)
  ) u_settings (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_read_addr     (request_addr_r),
      .i_check_wdata   (request_wdata_r[WINDOW_W-1:0]),
      .i_check_strb    (request_strb_r[1:0]),
      .o_rdata         (settings_rdata),
      .o_window_low    (window_low),
      .i_write         (write),
      .i_addr          (addr),
      .i_wdata         (wdata),
      .i_wmask         (wmask),
      .i_window_end    (i_window_end),
      .o_commit_pending(commit_pending),
      .o_window_change (o_window_change),
      .o_global        (o_global),
      .o_domain        (o_domain),
      .o_sensor        (o_sensor),
      .o_weight        (o_weight),
      .o_icc_max       (o_icc_max)
  );

  nvr_dpc_ctrl_status #(
      .NUM_DOMAINS       (NUM_DOMAINS),
      .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN),
      .NUM_EVENTS        (NUM_EVENTS),
      .NUM_RAILS         (NUM_RAILS)
  ) u_status (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_peek                 (peek),
      .i_read_addr            (request_addr_r),
      .o_rdata                (status_rdata),
      .i_write                (write),
      .i_addr                 (addr),
      .i_wdata                (wdata),
      .i_wmask                (wmask),
      .i_throttle_n           (i_throttle_n),
      .o_throttle_active      (o_throttle_active),
      .i_enable               (o_global.en),
      .i_commit_pending       (commit_pending),
      .i_lowest               (i_lowest),
      .i_lost_bits            (i_lost_bits),
      .i_lost_set             (i_lost_set),
      .o_lost_clear           (o_lost_clear),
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
      .i_publish              (i_publish),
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
      .i_peak_active          (i_peak_active),
      .i_peak_status          (i_peak_status),
      .i_cap_ratio            (i_cap_ratio),
      .i_cap_status           (i_cap_status),
      .o_irq                  (o_irq),
      .o_trace_window_valid   (o_trace_window_valid),
      .o_trace_window_estimate(o_trace_window_estimate),
      .o_trace_window_measured(o_trace_window_measured),
      .o_trace_window_cap     (o_trace_window_cap)
  );

`ifndef SYNTHESIS
  a_settings_status_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peek |-> ((settings_rdata & status_rdata) == '0)
      || (settings_rdata == '0) || (status_rdata == '0));
`endif

endmodule
