// DPC droop response of each domain: entries, holds, the sensor-lost ceiling, event counts and
// the alert
//
// An emergency or warn level loads its hold counter with HOLD, and the hold keeps the domain's
// droop ceiling for HOLD cycles after the level goes away. The clock unit takes the two hold
// flags and applies EMERG_RATIO and WARN_RATIO itself. The entry is the rise of the emergency
// level against the previous level and goes straight to the clock unit's forced skip, so it stays
// combinational. Disabling the DPC clears the holds and the previous level.
module nvr_dpc_droop
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Active settings
    input logic                               i_enable,
    input logic [NUM_DOMAINS-1:0][HOLD_W-1:0] i_hold,
    input logic [    RATIO_W-1:0]             i_safe_ratio,

    // Sensor levels
    input logic [NUM_DOMAINS-1:0] i_emerg_level,
    input logic [NUM_DOMAINS-1:0] i_warn_level,
    input logic [NUM_DOMAINS-1:0] i_domain_lost,

    // Response
    output logic [NUM_DOMAINS-1:0]                o_emerg_entry,
    output logic [NUM_DOMAINS-1:0][  RATIO_W-1:0] o_safe_ceiling,
    output logic [NUM_DOMAINS-1:0]                o_emerg_held,
    output logic [NUM_DOMAINS-1:0]                o_warn_held,
    output logic [NUM_DOMAINS-1:0][COUNTER_W-1:0] o_emerg_events,
    output logic [NUM_DOMAINS-1:0][COUNTER_W-1:0] o_warn_events,
    output logic                                  o_emerg_status,
    output logic                                  o_warn_status,
    output logic                                  o_droop_alert
);

  localparam logic [RATIO_W-1:0] FULL_RATIO = RATIO_W'(RATIO_ONE);
  localparam int EVENT_HALF_W = COUNTER_W / 2;
  localparam logic [EVENT_HALF_W-1:0] HALF_NEAR_FULL = {{(EVENT_HALF_W - 1) {1'b1}}, 1'b0};

  // Ratio settings above 65536 act as 65536
  function automatic logic [RATIO_W-1:0] ratio_limit(input logic [RATIO_W-1:0] ratio);
    return (ratio > FULL_RATIO) ? FULL_RATIO : ratio;
  endfunction

  logic [NUM_DOMAINS-1:0]                emerg_prev_r;
  logic [NUM_DOMAINS-1:0]                warn_prev_r;
  logic [NUM_DOMAINS-1:0]                warn_rise;

  // Holds
  logic [NUM_DOMAINS-1:0]                emerg_held_r;
  logic [NUM_DOMAINS-1:0]                emerg_held_nxt;
  logic [NUM_DOMAINS-1:0][   HOLD_W-1:0] emerg_timer_r;
  logic [NUM_DOMAINS-1:0][   HOLD_W-1:0] emerg_timer_nxt;
  logic [NUM_DOMAINS-1:0]                warn_held_r;
  logic [NUM_DOMAINS-1:0]                warn_held_nxt;
  logic [NUM_DOMAINS-1:0][   HOLD_W-1:0] warn_timer_r;
  logic [NUM_DOMAINS-1:0][   HOLD_W-1:0] warn_timer_nxt;
  logic                                  alert_r;

  // Counts
  logic [NUM_DOMAINS-1:0][COUNTER_W-1:0] emerg_events_r;
  logic [NUM_DOMAINS-1:0]                emerg_low_full_r;
  logic [NUM_DOMAINS-1:0][COUNTER_W-1:0] warn_events_r;

  // Entries and warn rises
  assign o_emerg_entry  = i_emerg_level & ~emerg_prev_r;
  assign warn_rise      = i_warn_level & ~warn_prev_r;
  assign o_emerg_status = |o_emerg_entry;
  assign o_warn_status  = |warn_rise;

  // Hold counters
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      emerg_held_nxt[d]  = 1'b0;
      emerg_timer_nxt[d] = '0;
      if (i_enable && i_emerg_level[d]) begin
        emerg_held_nxt[d]  = 1'b1;
        emerg_timer_nxt[d] = i_hold[d];
      end else if (i_enable && (emerg_timer_r[d] != '0)) begin
        emerg_held_nxt[d]  = 1'b1;
        emerg_timer_nxt[d] = emerg_timer_r[d] - HOLD_W'(1);
      end

      warn_held_nxt[d]  = 1'b0;
      warn_timer_nxt[d] = '0;
      if (i_enable && i_warn_level[d]) begin
        warn_held_nxt[d]  = 1'b1;
        warn_timer_nxt[d] = i_hold[d];
      end else if (i_enable && (warn_timer_r[d] != '0)) begin
        warn_held_nxt[d]  = 1'b1;
        warn_timer_nxt[d] = warn_timer_r[d] - HOLD_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emerg_prev_r     <= '0;
      warn_prev_r      <= '0;
      emerg_held_r     <= '0;
      emerg_timer_r    <= '0;
      warn_held_r      <= '0;
      warn_timer_r     <= '0;
      alert_r          <= 1'b0;
      emerg_events_r   <= '0;
      emerg_low_full_r <= '0;
      warn_events_r    <= '0;
    end else begin
      emerg_prev_r  <= i_enable ? i_emerg_level : '0;
      warn_prev_r   <= i_enable ? i_warn_level : '0;
      emerg_held_r  <= emerg_held_nxt;
      emerg_timer_r <= emerg_timer_nxt;
      warn_held_r   <= warn_held_nxt;
      warn_timer_r  <= warn_timer_nxt;
      alert_r       <= |emerg_held_nxt;

      // The entry comes late in the cycle, so the emergency count is kept in two halves and a
      // registered all-ones flag of the lower half carries into the upper one.
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (o_emerg_entry[d]) begin
          emerg_events_r[d][EVENT_HALF_W-1:0] <= emerg_events_r[d][EVENT_HALF_W-1:0] +
              EVENT_HALF_W'(1);
          emerg_low_full_r[d] <= emerg_events_r[d][EVENT_HALF_W-1:0] == HALF_NEAR_FULL;
          if (emerg_low_full_r[d]) begin
            emerg_events_r[d][COUNTER_W-1:EVENT_HALF_W] <=
                emerg_events_r[d][COUNTER_W-1:EVENT_HALF_W] + EVENT_HALF_W'(1);
          end
        end
        if (warn_rise[d]) begin
          warn_events_r[d] <= warn_events_r[d] + COUNTER_W'(1);
        end
      end
    end
  end

  assign o_emerg_held   = emerg_held_r;
  assign o_warn_held    = warn_held_r;
  assign o_emerg_events = emerg_events_r;
  assign o_warn_events  = warn_events_r;
  assign o_droop_alert  = alert_r;

  // Sensor-lost ceiling
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      o_safe_ceiling[d] = (i_enable && i_domain_lost[d]) ? ratio_limit(i_safe_ratio) : FULL_RATIO;
    end
  end

`ifndef SYNTHESIS
  // Levels arrive only while the DPC is enabled
  a_levels_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_emerg_level | i_warn_level) != '0 |-> i_enable);

  // The alert register follows the emergency holds exactly
  a_alert_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_droop_alert == |emerg_held_r);

  // Disabling clears the holds
  a_disabled_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable |=> emerg_held_r == '0 && warn_held_r == '0 && emerg_prev_r == '0);

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain_check
    // A running hold counter means a held ceiling
    a_emerg_timer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        emerg_timer_r[d] != '0 |-> emerg_held_r[d]);
    a_warn_timer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        warn_timer_r[d] != '0 |-> warn_held_r[d]);

    // A level loads the hold
    a_emerg_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_emerg_level[d] |=> emerg_held_r[d] && emerg_timer_r[d] == $past(
        i_hold[d]
    ));
    a_warn_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_warn_level[d] |=> warn_held_r[d] && warn_timer_r[d] == $past(
        i_hold[d]
    ));

    // The sensor-lost ceiling never exceeds every edge
    a_ceiling_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_safe_ceiling[d] <= FULL_RATIO);

    // Each entry counts once
    a_entry_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_emerg_entry[d] |=> emerg_events_r[d] == $past(
        emerg_events_r[d]
    ) + COUNTER_W'(1));
    a_low_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        emerg_low_full_r[d] == (&emerg_events_r[d][EVENT_HALF_W-1:0]));
    a_entry_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_emerg_entry[d] |=> $stable(
        emerg_events_r[d]
    ));
  end
`endif

endmodule
