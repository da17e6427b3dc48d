// Ratio, edge generator, clock gate and edge counter of every domain
module nvr_dpc_clock
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic                                    i_enable,
    input logic [    NUM_DOMAINS-1:0][RATIO_W-1:0] i_sw_ratio,
    input logic [    NUM_DOMAINS-1:0][RATIO_W-1:0] i_emerg_ratio,
    input logic [    NUM_DOMAINS-1:0][RATIO_W-1:0] i_warn_ratio,
    input logic [        RATIO_W-1:0]              i_ramp_step,
    input logic [RAMP_INTERVAL_W-1:0]              i_ramp_interval,
    input logic [        RATIO_W-1:0]              i_throttle_ratio,
    input logic [        RATIO_W-1:0]              i_peak_ratio,

    // Ceilings and entries
    input logic [    RATIO_W-1:0]              i_cap_ratio,
    input logic [NUM_DOMAINS-1:0]              i_emerg_held,
    input logic [NUM_DOMAINS-1:0]              i_warn_held,
    input logic [NUM_DOMAINS-1:0][RATIO_W-1:0] i_safe_ceiling,
    input logic                                i_throttle_active,
    input logic                                i_peak_active,
    input logic [NUM_DOMAINS-1:0]              i_emerg_entry,

    // Domain clocks and state
    output logic [NUM_DOMAINS-1:0]              o_domain_clk,
    output logic [NUM_DOMAINS-1:0]              o_edge_enable,
    output logic [NUM_DOMAINS-1:0][RATIO_W-1:0] o_ratio,
    output logic [NUM_DOMAINS-1:0][ WIDE_W-1:0] o_edges,

    // Ratio trace
    output logic [        NUM_DOMAINS-1:0] o_trace_ratio_valid,
    output logic [NUM_DOMAINS*RATIO_W-1:0] o_trace_ratio
);

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    nvr_dpc_clock_domain u_domain (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_enable         (i_enable),
        .i_sw_ratio       (i_sw_ratio[d]),
        .i_emerg_ratio    (i_emerg_ratio[d]),
        .i_warn_ratio     (i_warn_ratio[d]),
        .i_ramp_step      (i_ramp_step),
        .i_ramp_interval  (i_ramp_interval),
        .i_throttle_ratio (i_throttle_ratio),
        .i_peak_ratio     (i_peak_ratio),
        .i_cap_ratio      (i_cap_ratio),
        .i_emerg_held     (i_emerg_held[d]),
        .i_warn_held      (i_warn_held[d]),
        .i_safe_ceiling   (i_safe_ceiling[d]),
        .i_throttle_active(i_throttle_active),
        .i_peak_active    (i_peak_active),
        .i_emerg_entry    (i_emerg_entry[d]),
        .o_domain_clk     (o_domain_clk[d]),
        .o_edge_enable    (o_edge_enable[d]),
        .o_ratio          (o_ratio[d]),
        .o_edges          (o_edges[d]),
        .o_trace_valid    (o_trace_ratio_valid[d]),
        .o_trace_ratio    (o_trace_ratio[d*RATIO_W+:RATIO_W])
    );
  end

endmodule
