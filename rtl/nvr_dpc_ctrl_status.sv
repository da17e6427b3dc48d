// Status, interrupt, throttle pin and the read-only view of the DPC.
// Sticky STATUS bits are set by one-cycle pulses from the units and cleared by software, with the
// set winning. The module also synchronizes and counts the throttle pin, keeps the high-word
// holding registers of the 64-bit counters and forms the read word of every register that is not
// a setting.
module nvr_dpc_ctrl_status
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter int SENSORS_PER_DOMAIN = 4,
    parameter int NUM_EVENTS = 8,
    parameter int NUM_RAILS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // First access cycle
    input  logic                  i_peek,
    input  logic [APB_ADDR_W-1:0] i_read_addr,
    output logic [APB_DATA_W-1:0] o_rdata,

    // Second access cycle
    input logic                  i_write,
    input logic [APB_ADDR_W-1:0] i_addr,
    input logic [APB_DATA_W-1:0] i_wdata,
    input logic [APB_DATA_W-1:0] i_wmask,

    // Throttle pin
    input  logic i_throttle_n,
    output logic o_throttle_active,

    // Settings state
    input logic i_enable,
    input logic i_commit_pending,

    // Sense and droop
    input  logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0][   CODE_W-1:0] i_lowest,
    input  logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0]                i_lost_bits,
    input  logic                                                     i_lost_set,
    output logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0]                o_lost_clear,
    input  logic [                   NUM_DOMAINS-1:0]                i_all_masked,
    input  logic [                   NUM_DOMAINS-1:0]                i_domain_lost,
    input  logic [                   NUM_DOMAINS-1:0]                i_emerg_held,
    input  logic [                   NUM_DOMAINS-1:0]                i_warn_held,
    input  logic [                   NUM_DOMAINS-1:0][COUNTER_W-1:0] i_emerg_events,
    input  logic [                   NUM_DOMAINS-1:0][COUNTER_W-1:0] i_warn_events,
    input  logic                                                     i_emerg_status,
    input  logic                                                     i_warn_status,

    // Clock
    input logic [NUM_DOMAINS-1:0][RATIO_W-1:0] i_ratio,
    input logic [NUM_DOMAINS-1:0][ WIDE_W-1:0] i_edges,

    // Meter
    input logic                 i_publish,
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

  localparam int NUM_SENSORS = NUM_DOMAINS * SENSORS_PER_DOMAIN;

  // CONFIG fields
  localparam int CONFIG_NUM_DOMAINS_LSB = 0;
  localparam int CONFIG_NUM_DOMAINS_W = 4;
  localparam int CONFIG_SENSORS_PER_DOMAIN_LSB = 4;
  localparam int CONFIG_SENSORS_PER_DOMAIN_W = 4;
  localparam int CONFIG_NUM_EVENTS_LSB = 8;
  localparam int CONFIG_NUM_EVENTS_W = 8;
  localparam int CONFIG_NUM_RAILS_LSB = 16;
  localparam int CONFIG_NUM_RAILS_W = 4;

  // Address layout
  localparam int PAGE_W = 4;
  localparam int TABLE_W = 5;
  localparam int INDEX_W = 5;
  localparam int DOMAIN_INDEX_W = 2;
  localparam int DOMAIN_OFFSET_W = 6;
  localparam int HALF_W = WIDE_W / 2;
  localparam logic [PAGE_W-1:0] PAGE_DOMAIN = PAGE_W'(DOMAIN_BASE >> 8);
  localparam logic [TABLE_W-1:0] TABLE_LOWEST = TABLE_W'(LOWEST_BASE >> 7);

  localparam logic [APB_DATA_W-1:0] CONFIG_WORD =
      APB_DATA_W'(CONFIG_NUM_DOMAINS_W'(NUM_DOMAINS)) << CONFIG_NUM_DOMAINS_LSB
      | APB_DATA_W'(CONFIG_SENSORS_PER_DOMAIN_W'(SENSORS_PER_DOMAIN)) << CONFIG_SENSORS_PER_DOMAIN_LSB
      | APB_DATA_W'(CONFIG_NUM_EVENTS_W'(NUM_EVENTS)) << CONFIG_NUM_EVENTS_LSB
      | APB_DATA_W'(CONFIG_NUM_RAILS_W'(NUM_RAILS)) << CONFIG_NUM_RAILS_LSB;

  logic                                       throttle_request;
  logic                                       throttle_active;
  logic                                       throttle_prev_r;
  logic                                       throttle_rise;
  logic [      COUNTER_W-1:0]                 throttle_count_r;

  logic [       STICKY_W-1:0]                 sticky_set;
  logic [       STICKY_W-1:0]                 sticky_clear;
  logic [       STICKY_W-1:0]                 sticky_r;
  logic [       STICKY_W-1:0]                 irq_mask_r;
  logic                                       irq_r;
  logic [     APB_DATA_W-1:0]                 status_word;

  logic [         HALF_W-1:0]                 estimate_high_r;
  logic [         HALF_W-1:0]                 measured_high_r;
  logic [         HALF_W-1:0]                 window_count_high_r;
  logic [    NUM_DOMAINS-1:0][    HALF_W-1:0] edges_high_r;
  logic [    NUM_DOMAINS-1:0][APB_DATA_W-1:0] domain_status;

  logic [         PAGE_W-1:0]                 read_page;
  logic [        TABLE_W-1:0]                 read_table;
  logic [        INDEX_W-1:0]                 read_index;
  logic [ DOMAIN_INDEX_W-1:0]                 read_domain;
  logic [DOMAIN_OFFSET_W-1:0]                 read_offset;

  logic                                       trace_valid_r;

  // Throttle pin
  // We synchronize the inverted pin because the wrapper resets to 0, and 0 must mean deasserted.
  assign throttle_request = !i_throttle_n;

  nvr_sync #(
      .WIDTH(1)
  ) u_throttle_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(throttle_request),
      .o_sync (throttle_active)
  );

  assign throttle_rise = throttle_active && !throttle_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      throttle_prev_r  <= 1'b0;
      throttle_count_r <= '0;
    end else begin
      throttle_prev_r <= throttle_active;
      if (throttle_rise) begin
        throttle_count_r <= throttle_count_r + 1'b1;
      end
    end
  end

  assign o_throttle_active = throttle_active;

  // Sticky status
  always_comb begin
    sticky_set                   = '0;
    sticky_set[ST_EMERGENCY]     = i_emerg_status;
    sticky_set[ST_WARN]          = i_warn_status;
    sticky_set[ST_SENSOR_LOST]   = i_lost_set;
    sticky_set[ST_TELEM_STALE]   = i_stale_status;
    sticky_set[ST_TELEM_DROPPED] = i_dropped_status;
    sticky_set[ST_SATURATED]     = i_energy_saturated;
    sticky_set[ST_THROTTLE]      = throttle_rise;
    sticky_set[ST_PEAK]          = i_peak_status;
    sticky_set[ST_WINDOW_DONE]   = i_publish;
    sticky_set[ST_CAP_ACTIVE]    = i_cap_status;
  end

  assign sticky_clear = (i_write && (i_addr == REG_STATUS)) ?
      (i_wdata[STICKY_W-1:0] & i_wmask[STICKY_W-1:0]) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r   <= '0;
      irq_mask_r <= '0;
      irq_r      <= 1'b0;
    end else begin
      sticky_r <= (sticky_r & ~sticky_clear) | sticky_set;
      if (i_write && (i_addr == REG_IRQ_MASK)) begin
        irq_mask_r <= (irq_mask_r & ~i_wmask[STICKY_W-1:0])
            | (i_wdata[STICKY_W-1:0] & i_wmask[STICKY_W-1:0]);
      end
      irq_r <= |(sticky_r & irq_mask_r);
    end
  end

  assign o_irq = irq_r;

  // Sensor lost clears
  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      o_lost_clear[s] = i_write && (i_addr == REG_SENSOR_LOST) && i_wdata[s] && i_wmask[s];
    end
  end

  // High words of the 64-bit counters
  assign read_page   = i_read_addr[APB_ADDR_W-1-:PAGE_W];
  assign read_table  = i_read_addr[APB_ADDR_W-1-:TABLE_W];
  assign read_index  = i_read_addr[2+:INDEX_W];
  assign read_domain = i_read_addr[DOMAIN_OFFSET_W+:DOMAIN_INDEX_W];
  assign read_offset = i_read_addr[DOMAIN_OFFSET_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      estimate_high_r     <= '0;
      measured_high_r     <= '0;
      window_count_high_r <= '0;
      edges_high_r        <= '0;
    end else if (i_peek) begin
      if (i_read_addr == REG_ENERGY_EST_LO) begin
        estimate_high_r <= i_energy_estimate[WIDE_W-1:HALF_W];
      end
      if (i_read_addr == REG_ENERGY_MEAS_LO) begin
        measured_high_r <= i_energy_measured[WIDE_W-1:HALF_W];
      end
      if (i_read_addr == REG_WINDOW_COUNT_LO) begin
        window_count_high_r <= i_window_count[WIDE_W-1:HALF_W];
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if ((read_page == PAGE_DOMAIN) && (read_domain == DOMAIN_INDEX_W'(d))
            && (read_offset == DREG_EDGES_LO)) begin
          edges_high_r[d] <= i_edges[d][WIDE_W-1:HALF_W];
        end
      end
    end
  end

  // Status words
  always_comb begin
    status_word                    = '0;
    status_word[STICKY_W-1:0]      = sticky_r;
    status_word[ST_COMMIT_PENDING] = i_commit_pending;
    status_word[ST_CAP_LIMITING]   = (i_cap_ratio < RATIO_W'(RATIO_ONE));
    status_word[ST_STALE_NOW]      = i_stale_now;
    status_word[ST_PEAK_NOW]       = i_peak_active;
    status_word[ST_THROTTLE_NOW]   = throttle_active;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      status_word[ST_ALL_MASKED+d] = i_all_masked[d];
      domain_status[d] = '0;
      domain_status[d][DST_EMERGENCY] = i_emerg_held[d];
      domain_status[d][DST_WARN] = i_warn_held[d];
      domain_status[d][DST_SENSOR_LOST] = i_enable && i_domain_lost[d];
      domain_status[d][DST_ALL_MASKED] = i_all_masked[d];
    end
  end

  // Read words
  always_comb begin
    case (i_read_addr)
      REG_ID:              o_rdata = DPC_ID;
      REG_CONFIG:          o_rdata = CONFIG_WORD;
      REG_STATUS:          o_rdata = status_word;
      REG_IRQ_MASK:        o_rdata = APB_DATA_W'(irq_mask_r);
      REG_SENSOR_LOST:     o_rdata = APB_DATA_W'(i_lost_bits);
      REG_THROTTLE_COUNT:  o_rdata = throttle_count_r;
      REG_TELEM_DROPPED:   o_rdata = i_telem_dropped;
      REG_ENERGY_EST_LO:   o_rdata = i_energy_estimate[HALF_W-1:0];
      REG_ENERGY_EST_HI:   o_rdata = estimate_high_r;
      REG_ENERGY_MEAS_LO:  o_rdata = i_energy_measured[HALF_W-1:0];
      REG_ENERGY_MEAS_HI:  o_rdata = measured_high_r;
      REG_WINDOW_COUNT_LO: o_rdata = i_window_count[HALF_W-1:0];
      REG_WINDOW_COUNT_HI: o_rdata = window_count_high_r;
      REG_CAP_RATIO:       o_rdata = APB_DATA_W'(i_cap_ratio);
      REG_AVG1:            o_rdata = i_average1;
      REG_AVG2:            o_rdata = i_average2;
      REG_MARGIN1:         o_rdata = i_margin1;
      REG_MARGIN2:         o_rdata = i_margin2;
      REG_WINDOW_EST:      o_rdata = i_window_estimate;
      REG_WINDOW_MEAS:     o_rdata = i_window_measured;
      default:             o_rdata = '0;
    endcase
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if ((read_page == PAGE_DOMAIN) && (read_domain == DOMAIN_INDEX_W'(d))) begin
        case (read_offset)
          DREG_RATIO:        o_rdata = APB_DATA_W'(i_ratio[d]);
          DREG_STATUS:       o_rdata = domain_status[d];
          DREG_EMERG_EVENTS: o_rdata = i_emerg_events[d];
          DREG_WARN_EVENTS:  o_rdata = i_warn_events[d];
          DREG_EDGES_LO:     o_rdata = i_edges[d][HALF_W-1:0];
          DREG_EDGES_HI:     o_rdata = edges_high_r[d];
          default:           ;
        endcase
      end
    end
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if ((read_table == TABLE_LOWEST) && (read_index == INDEX_W'(s))) begin
        o_rdata = APB_DATA_W'(i_lowest[s]);
      end
    end
  end

  // Window trace
  // The results are published at the edge that ends the publish cycle, so we show the published
  // registers in the next cycle and hold the outputs at 0 in every other cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_valid_r <= 1'b0;
    end else begin
      trace_valid_r <= i_publish;
    end
  end

  assign o_trace_window_valid    = trace_valid_r;
  assign o_trace_window_estimate = trace_valid_r ? i_window_estimate : '0;
  assign o_trace_window_measured = trace_valid_r ? i_window_measured : '0;
  assign o_trace_window_cap      = trace_valid_r ? i_cap_ratio : '0;

`ifndef SYNTHESIS
  a_sticky_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sticky_set != '0) |=> ((sticky_r & $past(
      sticky_set
  )) == $past(
      sticky_set
  )));

  a_sticky_only_set_or_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ((sticky_r & ~$past(
      sticky_r
  )) & ~$past(
      sticky_set
  )) == '0);

  a_irq_from_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_irq == $past(
      |(sticky_r & irq_mask_r)
  )));

  a_throttle_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      throttle_rise
  ) |-> $stable(
      throttle_count_r
  ));

  a_lost_clear_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lost_clear != '0) |-> i_write);

`endif

endmodule
