// Global register block: identification, phase map, isolation clears, fault log, interrupt.
// Map writes are checked in the first access cycle against the rails that are on, and the
// interrupt status collects one-cycle events from the rails and the protection unit, with an
// event winning over a clear in the same cycle.
module nvr_ctrl_global
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // First access cycle
    input  logic                  i_check,
    input  logic [           7:0] i_check_offset,
    input  logic [NUM_PHASES-1:0] i_check_wdata,
    input  logic [           1:0] i_check_strb,
    input  logic [ NUM_RAILS-1:0] i_rail_on,
    output logic                  o_refuse,
    output logic [ NUM_RAILS-1:0] o_has_healthy,

    // Reads in the first access cycle, writes in the second
    input  logic                  i_peek,
    input  logic                  i_write,
    input  logic                  i_read,
    input  logic [           7:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic [           3:0] i_strb,
    output logic [APB_DATA_W-1:0] o_rdata,

    // Settings and requests
    output global_cfg_t                  o_cfg,
    output logic        [NUM_PHASES-1:0] o_phase_assign,
    output logic        [NUM_PHASES-1:0] o_phase_rail,
    output logic        [NUM_PHASES-1:0] o_iso_clear,
    output logic                         o_log_pop,
    output logic                         o_log_overflow_clear,
    output logic                         o_irq,

    // Interrupt events
    input logic [NUM_RAILS-1:0] i_rail_fault_event,
    input logic                 i_iso_event,
    input logic [NUM_RAILS-1:0] i_commit,
    input logic [NUM_RAILS-1:0] i_slew_done_rise,
    input logic [NUM_RAILS-1:0] i_swap_done_rise,
    input logic [NUM_RAILS-1:0] i_overrun_event,

    // Protection status
    input logic [NUM_PHASES-1:0] i_isolated,
    input logic [APB_DATA_W-1:0] i_log_head,
    input logic                  i_log_empty,
    input logic [   LOG_PTR_W:0] i_log_count,
    input logic                  i_log_overflow
);

  localparam logic [NUM_PHASES-1:0] ALL_PHASES = '1;

  function automatic logic [APB_DATA_W-1:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [NUM_RAILS-1:0] healthy_rails(input logic [NUM_PHASES-1:0] assigned,
                                                         input logic [NUM_PHASES-1:0] isolated,
                                                         input logic [NUM_PHASES-1:0] rail);
    logic [NUM_RAILS-1:0] healthy;
    for (int r = 0; r < NUM_RAILS; r++) begin
      healthy[r] = |(assigned & ~isolated & (rail ^~{NUM_PHASES{1'(r)}}));
    end
    return healthy;
  endfunction

  logic [    NUM_PHASES-1:0] assign_r;
  logic [    NUM_PHASES-1:0] rail_r;
  logic [    NUM_PHASES-1:0] iso_clear_r;
  logic [    IADC_LAT_W-1:0] iadc_latency_r;
  logic [IADC_TIMEOUT_W-1:0] iadc_timeout_r;
  logic [       ICODE_W-1:0] dead_ripple_r;
  logic [      TIMING_W-1:0] dead_min_on_r;
  logic [         IRQ_W-1:0] irq_status_r;
  logic [         IRQ_W-1:0] irq_mask_r;
  logic                      irq_r;
  logic                      log_pop_r;
  logic                      log_overflow_clear_r;
  logic [              31:0] time_r;
  logic [     NUM_RAILS-1:0] has_healthy_r;
  logic [       LOG_PTR_W:0] log_count_q;
  logic                      log_pop_q;
  logic                      log_ready_q;
  logic                      log_overflow_q;

  // Map check
  logic [    NUM_PHASES-1:0] check_mask;
  logic [    NUM_PHASES-1:0] check_assign;
  logic [    NUM_PHASES-1:0] check_rail;
  logic [    NUM_PHASES-1:0] assign_moves;
  logic [    NUM_PHASES-1:0] rail_moves;

  assign check_mask   = NUM_PHASES'({{8{i_check_strb[1]}}, {8{i_check_strb[0]}}});
  assign check_assign = (i_check_wdata & check_mask) | (assign_r & ~check_mask);
  assign check_rail   = (i_check_wdata & check_mask) | (rail_r & ~check_mask);

  logic [NUM_PHASES-1:0] on_now;
  logic [NUM_PHASES-1:0] on_after;

  // Whether the present and the written rail of each phase is on
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      on_now[p]   = (rail_r[p] && (NUM_RAILS > 1)) ? i_rail_on[NUM_RAILS-1] : i_rail_on[0];
      on_after[p] = (check_rail[p] && (NUM_RAILS > 1)) ? i_rail_on[NUM_RAILS-1] : i_rail_on[0];
    end
  end

  assign assign_moves = (check_assign ^ assign_r) & on_now;
  assign rail_moves = (check_rail ^ rail_r) & assign_r & (on_now | on_after);

  assign o_refuse = i_check
      && (((i_check_offset == REG_PHASE_ASSIGN[7:0]) && (|assign_moves))
          || ((i_check_offset == REG_PHASE_RAIL[7:0]) && (|rail_moves)));

  // Healthy assigned phases per rail, for the enable check. The flag describes the cycle before,
  // so its reset value is taken from the reset map with no phase isolated, to avoid refusing an
  // EN write in the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_healthy_r <= healthy_rails(ALL_PHASES, '0, '0);
    end else begin
      has_healthy_r <= healthy_rails(assign_r, i_isolated, rail_r);
    end
  end

  // Writes
  logic [APB_DATA_W-1:0] mask;
  // No writable global field sits in the top byte
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] ones;
  logic [APB_DATA_W-1:0] word;
  logic [     IRQ_W-1:0] irq_event;
  logic                  log_written;

  assign mask   = byte_mask(i_strb);
  assign merged = (i_wdata & mask) | (word & ~mask);
  assign ones   = i_wdata & mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      assign_r <= ALL_PHASES;
      rail_r <= '0;
      iadc_latency_r <= RST_IADC_CFG[IADC_CFG_LATENCY_LSB+:IADC_CFG_LATENCY_W];
      iadc_timeout_r <= RST_IADC_CFG[IADC_CFG_TIMEOUT_LSB+:IADC_CFG_TIMEOUT_W];
      dead_ripple_r <= '0;
      dead_min_on_r <= '0;
      irq_mask_r <= '0;
    end else if (i_write) begin
      case (i_offset)
        REG_PHASE_ASSIGN[7:0]: assign_r <= merged[NUM_PHASES-1:0];
        REG_PHASE_RAIL[7:0]: begin
          if (NUM_RAILS > 1) begin
            rail_r <= merged[NUM_PHASES-1:0];
          end
        end
        REG_IADC_CFG[7:0]: begin
          iadc_latency_r <= merged[IADC_CFG_LATENCY_LSB+:IADC_CFG_LATENCY_W];
          iadc_timeout_r <= merged[IADC_CFG_TIMEOUT_LSB+:IADC_CFG_TIMEOUT_W];
        end
        REG_DEAD_CFG[7:0]: begin
          dead_ripple_r <= merged[DEAD_CFG_RIPPLE_LSB+:DEAD_CFG_RIPPLE_W];
          dead_min_on_r <= merged[DEAD_CFG_MIN_ON_LSB+:DEAD_CFG_MIN_ON_W];
        end
        REG_IRQ_MASK[7:0]: irq_mask_r <= merged[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // One-cycle requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iso_clear_r <= '0;
      log_overflow_clear_r <= 1'b0;
      log_pop_r <= 1'b0;
    end else begin
      iso_clear_r <= (i_write && (i_offset == REG_PHASE_ISO[7:0])) ? ones[NUM_PHASES-1:0] : '0;
      log_overflow_clear_r <= i_write && (i_offset == REG_FAULT_LOG_STATUS[7:0])
          && ones[LOG_STATUS_OVERFLOW_BIT];
      log_pop_r <= i_read && (i_offset == REG_FAULT_LOG[7:0]) && log_ready_q;
    end
  end

  // The read word is taken in the first access cycle, so a FAULT_LOG read pops only when the log
  // had a record then. A record written into an empty log between the two cycles stays for the
  // next read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_ready_q <= 1'b0;
    end else begin
      log_ready_q <= !i_log_empty;
    end
  end

  // A record was written when the count rose by more than the pop took away
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_count_q <= '0;
      log_pop_q <= 1'b0;
      log_overflow_q <= 1'b0;
    end else begin
      log_count_q <= i_log_count;
      log_pop_q <= log_pop_r;
      log_overflow_q <= i_log_overflow;
    end
  end

  assign log_written = ({1'b0, i_log_count} + (LOG_PTR_W + 2)'(log_pop_q)) != {1'b0, log_count_q};

  // Interrupt status
  always_comb begin
    irq_event = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      irq_event[IRQ_RAIL_FAULT_LSB+r]  = i_rail_fault_event[r];
      irq_event[IRQ_COMMIT_DONE_LSB+r] = i_commit[r];
      irq_event[IRQ_SLEW_DONE_LSB+r]   = i_slew_done_rise[r];
      irq_event[IRQ_SWAP_DONE_LSB+r]   = i_swap_done_rise[r];
    end
    irq_event[IRQ_PHASE_ISO_BIT] = i_iso_event;
    irq_event[IRQ_LOG_BIT] = log_written;
    irq_event[IRQ_LOG_OVERFLOW_BIT] = i_log_overflow && !log_overflow_q;
    irq_event[IRQ_OVERRUN_BIT] = |i_overrun_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      if (i_write && (i_offset == REG_IRQ_STATUS[7:0])) begin
        irq_status_r <= (irq_status_r & ~ones[IRQ_W-1:0]) | irq_event;
      end else begin
        irq_status_r <= irq_status_r | irq_event;
      end
      irq_r <= |(irq_status_r & irq_mask_r);
    end
  end

  // Cycle counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 32'd1;
    end
  end

  // Read mux
  always_comb begin
    word = '0;
    case (i_offset)
      REG_ID[7:0]: word = ID_VALUE;
      REG_BUILD[7:0]: begin
        word[BUILD_RAILS_LSB+:BUILD_RAILS_W] = BUILD_RAILS_W'(NUM_RAILS);
        word[BUILD_PHASES_LSB+:BUILD_PHASES_W] = BUILD_PHASES_W'(NUM_PHASES);
        word[BUILD_VERSION_LSB+:BUILD_VERSION_W] = VERSION_VALUE;
      end
      REG_IRQ_STATUS[7:0]: word[IRQ_W-1:0] = irq_status_r;
      REG_IRQ_MASK[7:0]: word[IRQ_W-1:0] = irq_mask_r;
      REG_PHASE_ASSIGN[7:0]: word[NUM_PHASES-1:0] = assign_r;
      REG_PHASE_RAIL[7:0]: word[NUM_PHASES-1:0] = rail_r;
      REG_PHASE_ISO[7:0]: word[NUM_PHASES-1:0] = i_isolated;
      REG_IADC_CFG[7:0]: begin
        word[IADC_CFG_LATENCY_LSB+:IADC_CFG_LATENCY_W] = iadc_latency_r;
        word[IADC_CFG_TIMEOUT_LSB+:IADC_CFG_TIMEOUT_W] = iadc_timeout_r;
      end
      REG_DEAD_CFG[7:0]: begin
        word[DEAD_CFG_RIPPLE_LSB+:DEAD_CFG_RIPPLE_W] = dead_ripple_r;
        word[DEAD_CFG_MIN_ON_LSB+:DEAD_CFG_MIN_ON_W] = dead_min_on_r;
      end
      REG_FAULT_LOG[7:0]: word = i_log_empty ? '0 : (i_log_head | (32'd1 << LOG_VALID_BIT));
      REG_FAULT_LOG_STATUS[7:0]: begin
        word[LOG_STATUS_COUNT_LSB+:LOG_STATUS_COUNT_W] = i_log_count;
        word[LOG_STATUS_OVERFLOW_BIT] = i_log_overflow;
      end
      REG_TIME[7:0]: word = time_r;
      default: word = '0;
    endcase
  end

  assign o_rdata = i_peek ? word : '0;

  // Outputs
  assign o_cfg.iadc_latency = iadc_latency_r;
  assign o_cfg.iadc_timeout = iadc_timeout_r;
  assign o_cfg.dead_ripple = dead_ripple_r;
  assign o_cfg.dead_min_on = dead_min_on_r;
  assign o_phase_assign = assign_r;
  assign o_phase_rail = rail_r;
  assign o_iso_clear = iso_clear_r;
  assign o_log_pop = log_pop_r;
  assign o_log_overflow_clear = log_overflow_clear_r;
  assign o_irq = irq_r;
  assign o_has_healthy = has_healthy_r;

`ifndef SYNTHESIS
  // Map moves only between rails that are off
  a_map_stable_when_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (((assign_r ^ $past(
      assign_r
  )) & $past(
      on_now
  )) == '0));

  a_small_build_one_rail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (NUM_RAILS > 1) || (rail_r == '0));

  // Events are never lost to a clear
  a_event_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ((irq_status_r & $past(
      irq_event
  )) == $past(
      irq_event
  )));

  a_pop_needs_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && log_pop_r |-> $past(
      !i_log_empty
  ));

  // A pop follows only a read whose first access cycle saw a record
  a_pop_matches_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && log_pop_r |-> $past(
      !i_log_empty, 2
  ));
`endif

endmodule
