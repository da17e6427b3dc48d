// Droop-response and power-capping controller
module nvr_dpc_top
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
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic [APB_DATA_W-1:0] o_prdata,

    // Gated domain clocks
    output logic [NUM_DOMAINS-1:0] o_domain_clk,

    // Droop sensors
    input logic [       NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0] i_sensor_valid,
    input logic [NUM_DOMAINS*SENSORS_PER_DOMAIN*CODE_W-1:0] i_sensor_code,

    // Activity events, launched by the domain clocks
    input logic [NUM_DOMAINS*NUM_EVENTS-1:0] i_event,

    // Rail telemetry
    input logic                    i_telem_valid,
    input logic [RAIL_INDEX_W-1:0] i_telem_rail,
    input logic [     TELEM_W-1:0] i_telem_voltage,
    input logic [     TELEM_W-1:0] i_telem_current,

    // Throttle pin, asynchronous
    input logic i_throttle_n,

    output logic o_droop_alert,
    output logic o_irq,

    // Trace
    output logic [        NUM_DOMAINS-1:0] o_trace_ratio_valid,
    output logic [NUM_DOMAINS*RATIO_W-1:0] o_trace_ratio,
    output logic                           o_trace_window_valid,
    output logic [           ENERGY_W-1:0] o_trace_window_estimate,
    output logic [           ENERGY_W-1:0] o_trace_window_measured,
    output logic [            RATIO_W-1:0] o_trace_window_cap
);

  localparam int NUM_SENSORS = NUM_DOMAINS * SENSORS_PER_DOMAIN;
  localparam int NUM_WEIGHTS = NUM_DOMAINS * NUM_EVENTS;

  // Active settings
  global_cfg_t                                      global_cfg;
  domain_cfg_t [ NUM_DOMAINS-1:0]                   domain_cfg;
  sensor_cfg_t [ NUM_SENSORS-1:0]                   sensor_cfg;
  logic        [ NUM_WEIGHTS-1:0][    WEIGHT_W-1:0] weight;
  logic        [   NUM_RAILS-1:0][     TELEM_W-1:0] icc_max;

  logic        [ NUM_DOMAINS-1:0][     RATIO_W-1:0] sw_ratio;
  logic        [ NUM_DOMAINS-1:0][      CODE_W-1:0] emerg_level_cfg;
  logic        [ NUM_DOMAINS-1:0][      CODE_W-1:0] warn_level_cfg;
  logic        [ NUM_DOMAINS-1:0][WARN_COUNT_W-1:0] warn_count_cfg;
  logic        [ NUM_DOMAINS-1:0][     RATIO_W-1:0] emerg_ratio;
  logic        [ NUM_DOMAINS-1:0][     RATIO_W-1:0] warn_ratio;
  logic        [ NUM_DOMAINS-1:0][      HOLD_W-1:0] hold;
  logic        [ NUM_DOMAINS-1:0][    ENERGY_W-1:0] leakage;
  logic        [ NUM_SENSORS-1:0][    OFFSET_W-1:0] sensor_offset;
  logic        [ NUM_SENSORS-1:0]                   sensor_mask;

  // Sense to droop
  logic        [ NUM_DOMAINS-1:0]                   emerg_level;
  logic        [ NUM_DOMAINS-1:0]                   warn_level;
  logic        [ NUM_DOMAINS-1:0]                   domain_lost;
  logic        [ NUM_DOMAINS-1:0]                   all_masked;
  logic        [ NUM_SENSORS-1:0]                   lost_bits;
  logic                                             lost_set;
  logic        [ NUM_SENSORS-1:0][      CODE_W-1:0] lowest;
  logic        [ NUM_SENSORS-1:0]                   lowest_read;
  logic        [ NUM_SENSORS-1:0]                   lost_clear;

  // Droop to clock
  logic        [ NUM_DOMAINS-1:0]                   emerg_entry;
  logic        [ NUM_DOMAINS-1:0][     RATIO_W-1:0] safe_ceiling;
  logic        [ NUM_DOMAINS-1:0]                   emerg_held;
  logic        [ NUM_DOMAINS-1:0]                   warn_held;
  logic        [ NUM_DOMAINS-1:0][   COUNTER_W-1:0] emerg_events;
  logic        [ NUM_DOMAINS-1:0][   COUNTER_W-1:0] warn_events;
  logic                                             emerg_status;
  logic                                             warn_status;

  // Clock
  logic        [ NUM_DOMAINS-1:0]                   edge_enable;
  logic        [ NUM_DOMAINS-1:0][     RATIO_W-1:0] ratio;
  logic        [ NUM_DOMAINS-1:0][      WIDE_W-1:0] edges;
  logic                                             throttle_active;

  // Meter
  logic                                             window_end;
  logic                                             publish;
  logic                                             result_valid;
  logic        [    ENERGY_W-1:0]                   estimate;
  logic        [    ENERGY_W-1:0]                   measured;
  logic                                             stale;
  logic                                             stale_now;
  logic                                             stale_status;
  logic                                             energy_saturated;
  logic        [    ENERGY_W-1:0]                   window_estimate;
  logic        [    ENERGY_W-1:0]                   window_measured;
  logic        [      WIDE_W-1:0]                   energy_estimate;
  logic        [      WIDE_W-1:0]                   energy_measured;
  logic        [      WIDE_W-1:0]                   window_count;
  logic                                             sample_valid;
  logic        [RAIL_INDEX_W-1:0]                   sample_rail;
  logic        [     TELEM_W-1:0]                   sample_current;
  logic        [   COUNTER_W-1:0]                   telem_dropped;
  logic                                             dropped_status;

  // Limits and cap
  logic                                             window_change;
  logic                                             margin_valid;
  logic signed [    MARGIN_W-1:0]                   control_margin;
  logic        [    ENERGY_W-1:0]                   average1;
  logic        [    ENERGY_W-1:0]                   average2;
  logic signed [    MARGIN_W-1:0]                   margin1;
  logic signed [    MARGIN_W-1:0]                   margin2;
  logic                                             margin_saturated;
  logic                                             peak_active;
  logic                                             peak_status;
  logic        [     RATIO_W-1:0]                   cap_ratio;
  logic                                             cap_status;

  // Setting fields per domain and sensor
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain_cfg
    assign sw_ratio[d]        = domain_cfg[d].sw_ratio;
    assign emerg_level_cfg[d] = domain_cfg[d].emerg_level;
    assign warn_level_cfg[d]  = domain_cfg[d].warn_level;
    assign warn_count_cfg[d]  = domain_cfg[d].warn_count;
    assign emerg_ratio[d]     = domain_cfg[d].emerg_ratio;
    assign warn_ratio[d]      = domain_cfg[d].warn_ratio;
    assign hold[d]            = domain_cfg[d].hold;
    assign leakage[d]         = domain_cfg[d].leakage;
  end

  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_sensor_cfg
    assign sensor_offset[s] = sensor_cfg[s].offset;
    assign sensor_mask[s]   = sensor_cfg[s].mask;
  end

  nvr_dpc_ctrl #(
      .NUM_DOMAINS       (NUM_DOMAINS),
      .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN),
      .NUM_EVENTS        (NUM_EVENTS),
      .NUM_RAILS         (NUM_RAILS)
  ) u_ctrl (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_psel                 (i_psel),
      .i_penable              (i_penable),
      .i_pwrite               (i_pwrite),
      .i_paddr                (i_paddr),
      .i_pwdata               (i_pwdata),
      .i_pstrb                (i_pstrb),
      .o_pready               (o_pready),
      .o_pslverr              (o_pslverr),
      .o_prdata               (o_prdata),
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
      .i_window_end           (window_end),
      .i_publish              (publish),
      .i_lowest               (lowest),
      .i_lost_bits            (lost_bits),
      .i_lost_set             (lost_set),
      .i_all_masked           (all_masked),
      .i_domain_lost          (domain_lost),
      .i_emerg_held           (emerg_held),
      .i_warn_held            (warn_held),
      .i_emerg_events         (emerg_events),
      .i_warn_events          (warn_events),
      .i_emerg_status         (emerg_status),
      .i_warn_status          (warn_status),
      .i_ratio                (ratio),
      .i_edges                (edges),
      .i_telem_dropped        (telem_dropped),
      .i_dropped_status       (dropped_status),
      .i_stale_now            (stale_now),
      .i_stale_status         (stale_status),
      .i_energy_saturated     (energy_saturated),
      .i_window_estimate      (window_estimate),
      .i_window_measured      (window_measured),
      .i_energy_estimate      (energy_estimate),
      .i_energy_measured      (energy_measured),
      .i_window_count         (window_count),
      .i_average1             (average1),
      .i_average2             (average2),
      .i_margin1              (margin1),
      .i_margin2              (margin2),
      .i_margin_saturated     (margin_saturated),
      .i_peak_active          (peak_active),
      .i_peak_status          (peak_status),
      .i_cap_ratio            (cap_ratio),
      .i_cap_status           (cap_status),
      .o_irq                  (o_irq),
      .o_trace_window_valid   (o_trace_window_valid),
      .o_trace_window_estimate(o_trace_window_estimate),
      .o_trace_window_measured(o_trace_window_measured),
      .o_trace_window_cap     (o_trace_window_cap)
  );

  nvr_dpc_sense #(
      .NUM_DOMAINS       (NUM_DOMAINS),
      .SENSORS_PER_DOMAIN(SENSORS_PER_DOMAIN)
  ) u_sense (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (global_cfg.en),
      .i_droop_en      (global_cfg.droop_en),
      .i_sensor_timeout(global_cfg.sensor_timeout),
      .i_emerg_level   (emerg_level_cfg),
      .i_warn_level    (warn_level_cfg),
      .i_warn_count    (warn_count_cfg),
      .i_offset        (sensor_offset),
      .i_mask          (sensor_mask),
      .i_sensor_valid  (i_sensor_valid),
      .i_sensor_code   (i_sensor_code),
      .i_lowest_read   (lowest_read),
      .i_lost_clear    (lost_clear),
      .o_emerg_level   (emerg_level),
      .o_warn_level    (warn_level),
      .o_domain_lost   (domain_lost),
      .o_all_masked    (all_masked),
      .o_lost_bits     (lost_bits),
      .o_lost_set      (lost_set),
      .o_lowest        (lowest)
  );

  nvr_dpc_droop #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_droop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (global_cfg.en),
      .i_hold        (hold),
      .i_safe_ratio  (global_cfg.safe_ratio),
      .i_emerg_level (emerg_level),
      .i_warn_level  (warn_level),
      .i_domain_lost (domain_lost),
      .o_emerg_entry (emerg_entry),
      .o_safe_ceiling(safe_ceiling),
      .o_emerg_held  (emerg_held),
      .o_warn_held   (warn_held),
      .o_emerg_events(emerg_events),
      .o_warn_events (warn_events),
      .o_emerg_status(emerg_status),
      .o_warn_status (warn_status),
      .o_droop_alert (o_droop_alert)
  );

  nvr_dpc_clock #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_clock (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (global_cfg.en),
      .i_sw_ratio         (sw_ratio),
      .i_emerg_ratio      (emerg_ratio),
      .i_warn_ratio       (warn_ratio),
      .i_ramp_step        (global_cfg.ramp_step),
      .i_ramp_interval    (global_cfg.ramp_interval),
      .i_throttle_ratio   (global_cfg.throttle_ratio),
      .i_peak_ratio       (global_cfg.peak_ratio),
      .i_cap_ratio        (cap_ratio),
      .i_emerg_held       (emerg_held),
      .i_warn_held        (warn_held),
      .i_safe_ceiling     (safe_ceiling),
      .i_throttle_active  (throttle_active),
      .i_peak_active      (peak_active),
      .i_emerg_entry      (emerg_entry),
      .o_domain_clk       (o_domain_clk),
      .o_edge_enable      (edge_enable),
      .o_ratio            (ratio),
      .o_edges            (edges),
      .o_trace_ratio_valid(o_trace_ratio_valid),
      .o_trace_ratio      (o_trace_ratio)
  );

  nvr_dpc_meter #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_EVENTS (NUM_EVENTS),
      .NUM_RAILS  (NUM_RAILS)
  ) u_meter (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (global_cfg.en),
      .i_window          (global_cfg.window),
      .i_weight          (weight),
      .i_leakage         (leakage),
      .i_telem_scale     (global_cfg.telem_scale),
      .i_telem_timeout   (global_cfg.telem_timeout),
      .i_edge_enable     (edge_enable),
      .i_event           (i_event),
      .i_telem_valid     (i_telem_valid),
      .i_telem_rail      (i_telem_rail),
      .i_telem_voltage   (i_telem_voltage),
      .i_telem_current   (i_telem_current),
      .o_window_end      (window_end),
      .o_publish         (publish),
      .o_result_valid    (result_valid),
      .o_estimate        (estimate),
      .o_measured        (measured),
      .o_stale           (stale),
      .o_stale_now       (stale_now),
      .o_stale_status    (stale_status),
      .o_energy_saturated(energy_saturated),
      .o_window_estimate (window_estimate),
      .o_window_measured (window_measured),
      .o_energy_estimate (energy_estimate),
      .o_energy_measured (energy_measured),
      .o_window_count    (window_count),
      .o_sample_valid    (sample_valid),
      .o_sample_rail     (sample_rail),
      .o_sample_current  (sample_current),
      .o_telem_dropped   (telem_dropped),
      .o_dropped_status  (dropped_status)
  );

  nvr_dpc_limit #(
      .NUM_RAILS(NUM_RAILS)
  ) u_limit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (global_cfg.en),
      .i_pl1_en          (global_cfg.pl1_en),
      .i_pl2_en          (global_cfg.pl2_en),
      .i_pl1_measured    (global_cfg.pl1_measured),
      .i_pl2_measured    (global_cfg.pl2_measured),
      .i_pl1             (global_cfg.pl1),
      .i_pl2             (global_cfg.pl2),
      .i_k1              (global_cfg.k1),
      .i_k2              (global_cfg.k2),
      .i_peak_current_en (global_cfg.peak_current_en),
      .i_peak_energy_en  (global_cfg.peak_energy_en),
      .i_peak_energy     (global_cfg.peak_energy),
      .i_peak_hold       (global_cfg.peak_hold),
      .i_icc_max         (icc_max),
      .i_window_end      (window_end),
      .i_window_change   (window_change),
      .i_result_valid    (result_valid),
      .i_estimate        (estimate),
      .i_measured        (measured),
      .i_stale           (stale),
      .i_publish         (publish),
      .i_sample_valid    (sample_valid),
      .i_sample_rail     (sample_rail),
      .i_sample_current  (sample_current),
      .o_margin_valid    (margin_valid),
      .o_control_margin  (control_margin),
      .o_average1        (average1),
      .o_average2        (average2),
      .o_margin1         (margin1),
      .o_margin2         (margin2),
      .o_margin_saturated(margin_saturated),
      .o_peak_active     (peak_active),
      .o_peak_status     (peak_status)
  );

  nvr_dpc_cap u_cap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (global_cfg.en),
      .i_cap_en      (global_cfg.cap_en),
      .i_limit_en    (global_cfg.pl1_en | global_cfg.pl2_en),
      .i_kp          (global_cfg.kp),
      .i_ki          (global_cfg.ki),
      .i_pi_shift    (global_cfg.pi_shift),
      .i_ratio_min   (global_cfg.ratio_min),
      .i_margin_valid(margin_valid),
      .i_margin      (control_margin),
      .i_publish     (publish),
      .o_cap_ratio   (cap_ratio),
      .o_cap_status  (cap_status)
  );

endmodule
