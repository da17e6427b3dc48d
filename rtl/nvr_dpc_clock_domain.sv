// Ratio and edge generator of one clock domain. The ceilings are reduced to the target T in one
// level of pairwise compares, the held droop ratios, throttle and peak taking part only while
// they apply, and EMERG_RATIO joins them as one more candidate for the emergency ratio R_e. The
// effective ratio R falls to T at once and climbs one step per ramp interval, and a 16-bit phase
// accumulator adds R every cycle and enables the next edge on its carry. The emergency entry
// comes late in the cycle, so every register it touches has both next values ready and the
// entry only picks one of them.
module nvr_dpc_clock_domain
  import nvr_dpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic                       i_enable,
    input logic [        RATIO_W-1:0] i_sw_ratio,
    input logic [        RATIO_W-1:0] i_emerg_ratio,
    input logic [        RATIO_W-1:0] i_warn_ratio,
    input logic [        RATIO_W-1:0] i_ramp_step,
    input logic [RAMP_INTERVAL_W-1:0] i_ramp_interval,
    input logic [        RATIO_W-1:0] i_throttle_ratio,
    input logic [        RATIO_W-1:0] i_peak_ratio,

    // Ceilings from the other units
    input logic [RATIO_W-1:0] i_cap_ratio,
    input logic               i_emerg_held,
    input logic               i_warn_held,
    input logic [RATIO_W-1:0] i_safe_ceiling,
    input logic               i_throttle_active,
    input logic               i_peak_active,
    input logic               i_emerg_entry,

    // Domain clock and state
    output logic               o_domain_clk,
    output logic               o_edge_enable,
    output logic [RATIO_W-1:0] o_ratio,
    output logic [ WIDE_W-1:0] o_edges,
    output logic               o_trace_valid,
    output logic [RATIO_W-1:0] o_trace_ratio
);

  localparam int CEIL_SW = 0;
  localparam int CEIL_CAP = 1;
  localparam int CEIL_EMERG_HOLD = 2;
  localparam int CEIL_WARN_HOLD = 3;
  localparam int CEIL_SAFE = 4;
  localparam int CEIL_THROTTLE = 5;
  localparam int CEIL_PEAK = 6;
  localparam int CEIL_EMERG = 7;
  localparam int NUM_CEILINGS = 7;
  localparam int NUM_CANDIDATES = 8;
  localparam int SEGMENT_W = 16;
  localparam int NUM_SEGMENTS = WIDE_W / SEGMENT_W;
  localparam logic [RATIO_W-1:0] ONE = RATIO_W'(RATIO_ONE);
  localparam logic [RATIO_W-1:0] FLOOR = RATIO_W'(RATIO_FLOOR);
  localparam logic [SEGMENT_W-1:0] SEGMENT_FULL = '1;
  localparam logic [SEGMENT_W-1:0] SEGMENT_NEAR_FULL = SEGMENT_FULL - 1'b1;

  // Ceilings
  logic [ NUM_CANDIDATES-1:0][       RATIO_W-1:0] candidate;
  logic [ NUM_CANDIDATES-1:0]                     present;
  logic [ NUM_CANDIDATES-1:0]                     below_floor;
  logic                                           target_floor;
  logic                                           emerg_floor;
  logic [ NUM_CANDIDATES-1:0][NUM_CANDIDATES-1:0] wins;
  logic [ NUM_CANDIDATES-1:0][NUM_CANDIDATES-1:0] beats;
  logic [   NUM_CEILINGS-1:0]                     target_pick;
  logic [ NUM_CANDIDATES-1:0]                     emerg_pick;
  logic [        RATIO_W-1:0]                     target_nxt;
  logic [        RATIO_W-1:0]                     emerg_nxt;
  logic [        RATIO_W-1:0]                     target_r;
  logic [        RATIO_W-1:0]                     emerg_r;

  // Effective ratio
  logic [        RATIO_W-1:0]                     ramp_step;
  logic [          RATIO_W:0]                     ramp_sum;
  logic                                           ramp_due;
  logic                                           target_below;
  logic                                           target_above;
  logic [        RATIO_W-1:0]                     ratio_down;
  logic [        RATIO_W-1:0]                     ratio_up;
  logic [        RATIO_W-1:0]                     ratio_entry;
  logic [        RATIO_W-1:0]                     ratio_run;
  logic [        RATIO_W-1:0]                     ratio_nxt;
  logic [        RATIO_W-1:0]                     ratio_r;
  logic [RAMP_INTERVAL_W-1:0]                     ramp_count_nxt;
  logic [RAMP_INTERVAL_W-1:0]                     ramp_count_r;
  logic                                           override_nxt;
  logic                                           override_r;

  // Edge generator
  logic [        RATIO_W-1:0]                     phase_sum;
  logic                                           skip_armed;
  logic                                           skip;
  logic                                           edge_run;
  logic [        PHASE_W-1:0]                     phase_run;
  logic                                           arm_run;
  logic                                           edge_nxt;
  logic                                           edge_r;
  logic [        PHASE_W-1:0]                     phase_nxt;
  logic [        PHASE_W-1:0]                     phase_r;
  logic                                           arm_nxt;
  logic                                           arm_r;

  // Edge counter and trace
  logic [   NUM_SEGMENTS-1:0]                     segment_carry;
  logic [   NUM_SEGMENTS-1:0][     SEGMENT_W-1:0] edges_nxt;
  logic [   NUM_SEGMENTS-1:0][     SEGMENT_W-1:0] edges_r;
  logic [   NUM_SEGMENTS-2:0]                     full_nxt;
  logic [   NUM_SEGMENTS-2:0]                     full_r;
  logic                                           trace_valid_r;
  logic [        RATIO_W-1:0]                     trace_ratio_r;
  logic [        RATIO_W-1:0]                     previous_r;

  // Ceiling candidates. Only the cap ratio is limited to 65536. It is always present, so no other
  // candidate needs the limit.
  assign candidate[CEIL_SW] = i_sw_ratio;
  assign candidate[CEIL_CAP] = i_cap_ratio[RATIO_W-1] ? ONE : i_cap_ratio;
  assign candidate[CEIL_EMERG_HOLD] = i_emerg_ratio;
  assign candidate[CEIL_WARN_HOLD] = i_warn_ratio;
  assign candidate[CEIL_SAFE] = i_safe_ceiling;
  assign candidate[CEIL_THROTTLE] = i_throttle_ratio;
  assign candidate[CEIL_PEAK] = i_peak_ratio;
  assign candidate[CEIL_EMERG] = i_emerg_ratio;

  // A ceiling that does not apply is masked in the picks instead of being replaced by 65536
  // ahead of the compares, which keeps its flag off the compare path. The software ceiling is
  // always present, so exactly one candidate is picked.
  always_comb begin
    present = '1;
    present[CEIL_EMERG_HOLD] = i_emerg_held;
    present[CEIL_WARN_HOLD] = i_warn_held;
    present[CEIL_THROTTLE] = i_throttle_active;
    present[CEIL_PEAK] = i_peak_active;
  end

  // The floor of 1024 applies once, after the minimum. Whether some present candidate is below
  // it is known in parallel with the compares.
  for (genvar i = 0; i < NUM_CANDIDATES; i++) begin : g_floor
    assign below_floor[i] = present[i] && (candidate[i] < FLOOR);
  end

  assign target_floor = |below_floor[NUM_CEILINGS-1:0];
  assign emerg_floor  = |below_floor;

  // Pairwise compares, ties to the lower index
  for (genvar i = 0; i < NUM_CANDIDATES; i++) begin : g_row
    for (genvar j = 0; j < NUM_CANDIDATES; j++) begin : g_column
      if (i < j) begin : g_compare
        assign wins[i][j] = candidate[i] <= candidate[j];
      end else if (i > j) begin : g_mirror
        assign wins[i][j] = !wins[j][i];
      end else begin : g_self
        assign wins[i][j] = 1'b1;
      end
      assign beats[i][j] = wins[i][j] || !present[j];
    end
  end

  for (genvar i = 0; i < NUM_CANDIDATES; i++) begin : g_pick
    if (i < NUM_CEILINGS) begin : g_target
      assign target_pick[i] = present[i] && (&beats[i][NUM_CEILINGS-1:0]);
    end
    assign emerg_pick[i] = present[i] && (&beats[i]);
  end

  always_comb begin
    target_nxt = target_floor ? FLOOR : '0;
    emerg_nxt  = emerg_floor ? FLOOR : '0;
    for (int i = 0; i < NUM_CANDIDATES; i++) begin
      if (i < NUM_CEILINGS) begin
        target_nxt |= {RATIO_W{target_pick[i] && !target_floor}} & candidate[i];
      end
      emerg_nxt |= {RATIO_W{emerg_pick[i] && !emerg_floor}} & candidate[i];
    end
  end

  // Ratio candidates
  assign ramp_step = (i_ramp_step == '0) ? RATIO_W'(1) : i_ramp_step;
  assign ramp_sum = {1'b0, ratio_r} + {1'b0, ramp_step};
  assign ramp_due = ({1'b0, ramp_count_r} + 1'b1) >= {1'b0, i_ramp_interval};
  assign target_below = target_r < ratio_r;
  assign target_above = target_r > ratio_r;
  assign ratio_down = target_below ? target_r : ratio_r;
  assign ratio_up = (ramp_sum >= {1'b0, target_r}) ? target_r : ramp_sum[RATIO_W-1:0];
  assign ratio_entry = (emerg_r < ratio_r) ? emerg_r : ratio_r;

  // Ratio without an entry
  always_comb begin
    ratio_run = ratio_r;
    ramp_count_nxt = '0;
    if (!i_enable) begin
      ratio_run = ONE;
    end else if (override_r || !target_above) begin
      ratio_run = ratio_down;
    end else if (ramp_due) begin
      ratio_run = ratio_up;
    end else begin
      ramp_count_nxt = ramp_count_r + 1'b1;
    end
  end

  // Entry selects last. The ramp count skips the entry, because the override of the next cycle
  // clears it before it is ever compared.
  assign ratio_nxt = (i_emerg_entry && i_enable) ? ratio_entry : ratio_run;
  assign override_nxt = i_emerg_entry && i_enable;

  // Phase accumulator
  assign phase_sum = {1'b0, phase_r} + ratio_r;

  always_comb begin
    if (i_enable) begin
      edge_run  = phase_sum[PHASE_W];
      phase_run = phase_sum[PHASE_W-1:0];
      arm_run   = arm_r || edge_r;
    end else begin
      edge_run  = 1'b1;
      phase_run = '0;
      arm_run   = 1'b1;
    end
  end

  // Forced skip
  assign skip_armed = i_enable && arm_r;
  assign skip = i_emerg_entry && skip_armed;
  assign edge_nxt = skip ? 1'b0 : edge_run;
  assign phase_nxt = skip ? '0 : phase_run;
  assign arm_nxt = skip ? 1'b0 : arm_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r     <= ONE;
      emerg_r      <= ONE;
      ratio_r      <= ONE;
      ramp_count_r <= '0;
      override_r   <= 1'b0;
      edge_r       <= 1'b1;
      phase_r      <= '0;
      arm_r        <= 1'b1;
    end else begin
      target_r     <= target_nxt;
      emerg_r      <= emerg_nxt;
      ratio_r      <= ratio_nxt;
      ramp_count_r <= ramp_count_nxt;
      override_r   <= override_nxt;
      edge_r       <= edge_nxt;
      phase_r      <= phase_nxt;
      arm_r        <= arm_nxt;
    end
  end

  nvr_dpc_clock_gate u_gate (
      .i_clk   (i_clk),
      .i_enable(edge_r),
      .o_clk   (o_domain_clk)
  );

  // Enabled-edge counter
  // The count is split into 16-bit segments. Each segment keeps a registered all-ones flag, so a
  // carry into the upper segments is an AND of flags and no add is longer than 16 bits.
  assign segment_carry[0] = edge_r;
  for (genvar i = 1; i < NUM_SEGMENTS; i++) begin : g_carry
    assign segment_carry[i] = segment_carry[i-1] && full_r[i-1];
  end

  for (genvar i = 0; i < NUM_SEGMENTS; i++) begin : g_segment
    assign edges_nxt[i] = edges_r[i] + SEGMENT_W'(segment_carry[i]);
  end

  for (genvar i = 0; i < NUM_SEGMENTS - 1; i++) begin : g_full
    assign full_nxt[i] = segment_carry[i] ? (edges_r[i] == SEGMENT_NEAR_FULL) :
        (edges_r[i] == SEGMENT_FULL);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edges_r <= '0;
      full_r  <= '0;
    end else begin
      edges_r <= edges_nxt;
      full_r  <= full_nxt;
    end
  end

  // Ratio trace
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_valid_r <= 1'b0;
      trace_ratio_r <= '0;
      previous_r    <= ONE;
    end else begin
      trace_valid_r <= ratio_r != previous_r;
      trace_ratio_r <= ratio_r;
      previous_r    <= ratio_r;
    end
  end

  assign o_edge_enable = edge_r;
  assign o_ratio = ratio_r;
  assign o_edges = edges_r;
  assign o_trace_valid = trace_valid_r;
  assign o_trace_ratio = trace_ratio_r;

`ifndef SYNTHESIS
  localparam int GAP_W = 8;

  // Ceiling as it acts, from 1024 to 65536
  function automatic logic [RATIO_W-1:0] bounded(input logic [RATIO_W-1:0] value);
    if (value > ONE) begin
      return ONE;
    end else if (value < FLOOR) begin
      return FLOOR;
    end
    return value;
  endfunction
  localparam logic [GAP_W-1:0] GAP_LIMIT = GAP_W'(63);
  localparam logic [GAP_W-1:0] SKIP_GAP_LIMIT = GAP_W'(127);

  logic [        GAP_W-1:0] gap_r;
  logic                     skip_seen_r;
  logic [RAMP_INTERVAL_W:0] since_rise_r;
  logic [RAMP_INTERVAL_W:0] interval_floor;
  logic                     rise;

  // Checker state, counted from the registers
  assign interval_floor = (i_ramp_interval == '0) ? 1 : {1'b0, i_ramp_interval};
  assign rise = ratio_nxt > ratio_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r        <= '0;
      skip_seen_r  <= 1'b0;
      since_rise_r <= '0;
    end else begin
      gap_r <= edge_nxt ? '0 : ((&gap_r) ? gap_r : gap_r + 1'b1);
      skip_seen_r <= !edge_nxt && (skip || skip_seen_r);
      since_rise_r <= rise ? '0 : ((&since_rise_r) ? since_rise_r : since_rise_r + 1'b1);
    end
  end

  // Ratio range and floor
  a_ratio_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ratio_r >= FLOOR && ratio_r <= ONE);
  a_target_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      target_r >= FLOOR && target_r <= ONE && emerg_r >= FLOOR && emerg_r <= target_r);

  // Held droop ratios and the cap bound the target
  a_emerg_hold_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_emerg_held |-> target_nxt <= bounded(
      i_emerg_ratio
  ));
  a_warn_hold_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_warn_held |-> target_nxt <= bounded(
      i_warn_ratio
  ));
  a_cap_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) target_nxt <= bounded(i_cap_ratio));

  // Never above the target of the cycle before while enabled
  a_ratio_under_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable |=> ratio_r <= $past(target_r));

  // Rise by at most one step, and at most once per interval
  a_rise_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && rise |-> {1'b0, ratio_nxt} <= {1'b0, ratio_r} + {1'b0, ramp_step});
  a_rise_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && rise |-> {1'b0, since_rise_r} + 1'b1 >= {1'b0, interval_floor});

  // At most 64 cycles between enabled edges, 128 across one forced skip
  a_edge_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gap_r <= (skip_seen_r ? SKIP_GAP_LIMIT : GAP_LIMIT));

  // A forced skip withholds the next edge and restarts the accumulator
  a_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |=> !edge_r && phase_r == '0);

  // Without a skip the accumulator adds the ratio and its carry is the enable
  a_accumulator :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && !skip |=> {edge_r, phase_r} == $past(
      {1'b0, phase_r} + ratio_r
  ));

  // An entry loads the lower of the ratio and the emergency ratio
  a_entry_ratio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_emerg_entry |=> ratio_r == $past(
      (emerg_r < ratio_r) ? emerg_r : ratio_r
  ));

  // An entry never raises the ratio
  a_entry_no_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable && i_emerg_entry |-> !rise);

  // Transparent while disabled
  a_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable |=> edge_r && ratio_r == ONE && !override_r);

  // The split counter adds exactly the enable
  a_edge_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      WIDE_W'(edges_nxt) == WIDE_W'(edges_r) + WIDE_W'(edge_r));
`endif

endmodule
