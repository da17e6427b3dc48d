// Neckar-VR phase protection: overcurrent cut, dead phase and isolation
//
// Each phase compares its raw current samples with its limit while the high side is on past
// blanking, or while the rise of the present period is still ahead, and asks the modulator to cut
// that period once. Stage faults, current ADC timeouts, dead periods and a period-long run of
// lone clipped samples isolate the phase in the cycle after detection. ADC silence counts toward a
// timeout only from the later of the last strobe and the wake. Isolation is sticky until a
// software clear arrives with no cause present.
module nvr_prot_phase
  import nvr_pkg::*;
#(
    parameter int PHASE_SOURCES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic [       ICODE_W-1:0] i_oc_limit,
    input logic [       ICODE_W-1:0] i_dead_ripple,
    input logic [      TIMING_W-1:0] i_dead_min_on,
    input logic [IADC_TIMEOUT_W-1:0] i_iadc_timeout,

    // Phase status
    input phase_state_e i_phase_state,
    input logic         i_phase_high,
    input logic         i_phase_blank,
    input logic         i_phase_start,

    // Fault inputs
    input logic                i_stage_fault,
    input logic                i_iadc_valid,
    input logic [ ICODE_W-1:0] i_iadc_data,
    input logic                i_iadc_silent,
    input logic                i_capture_valid,
    input logic [ ICODE_W-1:0] i_capture_valley,
    input logic [ ICODE_W-1:0] i_capture_peak,
    input logic [TIMING_W-1:0] i_capture_width,
    input logic                i_lone_dead,

    // Software clear
    input logic i_iso_clear,

    // Results
    output logic                            o_isolated,
    output fault_code_e                     o_iso_cause,
    output logic                            o_oc_cut,
    output logic        [   OC_COUNT_W-1:0] o_oc_count,
    output logic                            o_iso_new,
    output logic        [PHASE_SOURCES-1:0] o_log_event
);

  localparam int SRC_STAGE = 0;
  localparam int SRC_DEAD = 1;
  localparam int SRC_IADC_TIMEOUT = 2;
  localparam logic [OC_COUNT_W-1:0] OC_COUNT_MAX = '1;
  localparam logic [IADC_TIMEOUT_W-1:0] AWAKE_MAX = '1;

  logic                             driving;
  logic                             await_rise_r;
  logic                             await_rise_nxt;
  logic                             cut_r;
  logic                             cut_nxt;
  logic                             over_limit;
  logic                             before_rise;
  logic                             past_blank;
  logic                             oc_hit;
  logic                             oc_cut_r;
  logic        [    OC_COUNT_W-1:0] oc_count_r;
  logic        [    OC_COUNT_W-1:0] oc_count_nxt;

  logic                             valley_clipped;
  logic                             peak_clipped;
  logic        [         ICODE_W:0] ripple;
  logic                             ripple_small;
  logic                             dead_on;
  logic                             dead_check;
  logic                             dead_hit;
  logic                             ripple_dead;
  logic                             lone_dead;

  logic        [IADC_TIMEOUT_W-1:0] awake_r;
  logic        [IADC_TIMEOUT_W-1:0] awake_nxt;
  logic                             iadc_fault;
  logic                             isolate_now;
  logic                             cause_present;
  logic                             legal_clear;
  logic                             isolated_r;
  logic                             isolated_nxt;
  fault_code_e                      cause_r;
  fault_code_e                      cause_nxt;

  assign driving = (i_phase_state == PHASE_WAKE) || (i_phase_state == PHASE_ACTIVE) ||
      (i_phase_state == PHASE_SHED);

  // Overcurrent
  assign over_limit = i_iadc_valid && (i_iadc_data > i_oc_limit);
  assign before_rise = (i_phase_start || await_rise_r) && !i_phase_high;
  assign past_blank = i_phase_high && !i_phase_blank;
  assign oc_hit = driving && over_limit && (past_blank || before_rise) && (i_phase_start || !cut_r);

  assign await_rise_nxt = driving && !i_phase_high && (i_phase_start || await_rise_r);
  assign cut_nxt = driving && (oc_hit || (cut_r && !i_phase_start));
  assign oc_count_nxt = (oc_hit && (oc_count_r != OC_COUNT_MAX)) ? oc_count_r + 1'b1 : oc_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      await_rise_r <= 1'b0;
      cut_r        <= 1'b0;
      oc_cut_r     <= 1'b0;
      oc_count_r   <= '0;
    end else begin
      await_rise_r <= await_rise_nxt;
      cut_r        <= cut_nxt;
      oc_cut_r     <= oc_hit;
      oc_count_r   <= oc_count_nxt;
    end
  end

  // Dead phase, ripple rule
  assign valley_clipped = (i_capture_valley == '0) || (i_capture_valley == ICODE_W'(ICODE_MAX));
  assign peak_clipped = (i_capture_peak == '0) || (i_capture_peak == ICODE_W'(ICODE_MAX));

  // A peak below the valley wraps negative and counts as no ripple.
  assign ripple = {1'b0, i_capture_peak} - {1'b0, i_capture_valley};
  assign ripple_small = ripple[ICODE_W] || (ripple[ICODE_W-1:0] < i_dead_ripple);

  // A skipped period has no high time and never counts, whatever the minimum on-time
  assign dead_on = (i_dead_ripple != '0);
  assign dead_check = i_capture_valid && dead_on && (i_capture_width != '0) &&
      (i_capture_width >= i_dead_min_on);
  assign ripple_dead = dead_check && !valley_clipped && !peak_clipped && ripple_small;

  // Dead phase, run of lone clipped samples timed in the sense unit
  assign lone_dead = i_lone_dead && dead_on;
  assign dead_hit = ripple_dead || lone_dead;

  // Driven time since the wake
  assign awake_nxt = !driving ? '0 : (awake_r == AWAKE_MAX) ? awake_r : awake_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= '0;
    end else begin
      awake_r <= awake_nxt;
    end
  end

  // Isolation, with the clear checked against silence in any state
  assign iadc_fault = i_iadc_silent && driving && (awake_r >= i_iadc_timeout);
  assign isolate_now = i_stage_fault || dead_hit || iadc_fault;
  assign cause_present = i_stage_fault || i_iadc_silent;
  assign legal_clear = i_iso_clear && !cause_present && !isolate_now;
  assign isolated_nxt = isolate_now || (isolated_r && !legal_clear);

  always_comb begin
    cause_nxt = cause_r;
    if (!isolated_r) begin
      if (i_stage_fault) begin
        cause_nxt = FAULT_STAGE;
      end else if (dead_hit) begin
        cause_nxt = FAULT_DEAD;
      end else if (iadc_fault) begin
        cause_nxt = FAULT_IADC_TIMEOUT;
      end else begin
        cause_nxt = FAULT_NONE;
      end
    end else if (legal_clear) begin
      cause_nxt = FAULT_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      isolated_r <= 1'b0;
      cause_r    <= FAULT_NONE;
    end else begin
      isolated_r <= isolated_nxt;
      cause_r    <= cause_nxt;
    end
  end

  // Log events of a phase not yet isolated
  always_comb begin
    o_log_event = '0;
    o_log_event[SRC_STAGE] = i_stage_fault && !isolated_r;
    o_log_event[SRC_DEAD] = dead_hit && !isolated_r;
    o_log_event[SRC_IADC_TIMEOUT] = iadc_fault && !isolated_r;
  end

  assign o_isolated = isolated_r;
  assign o_iso_cause = cause_r;
  assign o_oc_cut = oc_cut_r;
  assign o_oc_count = oc_count_r;
  assign o_iso_new = isolate_now && !isolated_r;

`ifndef SYNTHESIS
  // verilog_format: off
  // Isolation is sticky unless a legal clear
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $fell(isolated_r) |-> $past(i_iso_clear && !cause_present));

  // A new fault always wins over a clear
  assert property (@(posedge i_clk) disable iff (!i_rst_n) isolate_now |=> isolated_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) isolated_r |-> cause_r != FAULT_NONE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !isolated_r |-> cause_r == FAULT_NONE);

  // A clear with the cause still present has no effect
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    isolated_r && (i_stage_fault || i_iadc_silent) |=> isolated_r);

  // Silence isolates only a driven phase, and a full timeout after its wake
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    iadc_fault |-> driving && (awake_r >= i_iadc_timeout));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !driving |=> awake_r == '0);

  // Only a pulsed period can be dead
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ripple_dead |-> (i_capture_width != '0) && (i_capture_width >= i_dead_min_on));

  // The clipped rule needs its own flag and the rule turned on
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dead_hit && !ripple_dead |-> i_lone_dead && dead_on);

  // At most one cut per period, and only for a driven phase
  assert property (@(posedge i_clk) disable iff (!i_rst_n) oc_hit |-> driving);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    oc_hit && !i_phase_start |=> !oc_hit || i_phase_start);
  // verilog_format: on
`endif

endmodule
