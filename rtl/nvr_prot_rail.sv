// Neckar-VR rail protection: OV and UV window, crowbar, hiccup and latch-off
//
// A rail in soft start or run watches its trimmed samples against the effective window and takes
// the voltage ADC timeout and the no-phase level from the other units. OV holds the rail in the
// crowbar until a sample falls to the release code or the voltage ADC times out, every other
// fault turns it off at once, and the rail then waits out the hiccup time or latches. The window
// widens at each commit and narrows once the slew is over and a sample sits inside the new codes.
module nvr_prot_rail
  import nvr_pkg::*;
#(
    parameter int RAIL_SOURCES = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic [   VCODE_W-1:0] i_ov_code,
    input logic [   VCODE_W-1:0] i_ov_release,
    input logic [   VCODE_W-1:0] i_uv_code,
    input logic [UV_COUNT_W-1:0] i_uv_count,
    input logic                  i_enable,
    input logic                  i_latch_mode,
    input logic [  HICCUP_W-1:0] i_hiccup_time,
    input logic [   RETRY_W-1:0] i_retry_limit,
    input logic                  i_commit,

    // Rail status
    input rail_state_e               i_rail_state,
    input logic                      i_slew_done,
    input logic                      i_fault_clear,
    input logic        [COUNT_W-1:0] i_healthy_count,

    // Fault inputs
    input logic               i_vsample_valid,
    input logic [VCODE_W-1:0] i_vsample,
    input logic               i_vadc_timeout,
    input logic               i_no_phase,

    // Results
    output prot_state_e                    o_prot_state,
    output logic                           o_restart,
    output fault_code_e                    o_last_fault,
    output logic        [     RETRY_W-1:0] o_retry_count,
    output logic        [     VCODE_W-1:0] o_window_ov,
    output logic        [     VCODE_W-1:0] o_window_uv,
    output logic                           o_fault_event,
    output logic        [RAIL_SOURCES-1:0] o_log_event
);

  localparam int SRC_OV = 0;
  localparam int SRC_UV = 1;
  localparam int SRC_VADC_TIMEOUT = 2;
  localparam int SRC_NO_PHASE = 3;
  localparam int SRC_RETRY_LIMIT = 4;
  localparam int HICCUP_COUNT_W = HICCUP_W + HICCUP_UNIT_SHIFT;
  localparam logic [RETRY_W-1:0] RETRY_MAX = '1;
  localparam logic [UV_COUNT_W-1:0] UV_RUN_MAX = '1;

  logic                             rail_off;
  logic                             watching;
  logic                             in_run;

  // Effective window
  logic        [       VCODE_W-1:0] window_ov_r;
  logic        [       VCODE_W-1:0] window_ov_nxt;
  logic        [       VCODE_W-1:0] window_uv_r;
  logic        [       VCODE_W-1:0] window_uv_nxt;
  logic                             narrow_pending_r;
  logic                             narrow_pending_nxt;
  logic                             commit_delay_r;
  logic                             sample_inside_new;
  logic                             narrow;

  // Detection
  logic                             ov_hit;
  logic                             below_uv;
  logic        [    UV_COUNT_W-1:0] uv_limit;
  logic        [    UV_COUNT_W-1:0] uv_run_r;
  logic        [    UV_COUNT_W-1:0] uv_run_nxt;
  logic                             uv_hit;
  logic                             vadc_hit;
  logic                             no_phase_hit;
  logic                             off_hit;
  logic                             release_hit;
  logic                             crowbar_vadc_hit;

  // Response
  prot_state_e                      state_r;
  prot_state_e                      state_nxt;
  logic        [HICCUP_COUNT_W-1:0] hiccup_r;
  logic        [HICCUP_COUNT_W-1:0] hiccup_nxt;
  logic        [       RETRY_W-1:0] retry_r;
  logic        [       RETRY_W-1:0] retry_nxt;
  logic        [       RETRY_W-1:0] retry_now;
  logic                             retry_blocked;
  logic                             retry_hit;
  logic                             restart_nxt;
  logic                             restart_r;
  fault_code_e                      last_fault_r;
  fault_code_e                      last_fault_nxt;
  logic                             fault_event_r;
  prot_state_e                      off_response;

  assign rail_off = (i_rail_state == RAIL_OFF);
  assign in_run = (i_rail_state == RAIL_RUN);
  assign watching = ((i_rail_state == RAIL_SOFT_START) || in_run) && (state_r == PROT_NORMAL);

  // Effective window
  assign sample_inside_new = (i_vsample <= i_ov_code) && (i_vsample >= i_uv_code);

  // Narrowing skips the commit cycle and the one after it, so a slew-done flag that has not
  // yet seen the new target cannot end the union early.
  assign narrow = narrow_pending_r && !i_commit && !commit_delay_r && i_slew_done &&
      i_vsample_valid && sample_inside_new;

  always_comb begin
    window_ov_nxt = window_ov_r;
    window_uv_nxt = window_uv_r;
    narrow_pending_nxt = narrow_pending_r;
    if (rail_off) begin
      window_ov_nxt = i_ov_code;
      window_uv_nxt = i_uv_code;
      narrow_pending_nxt = 1'b0;
    end else if (i_commit) begin
      if (i_ov_code > window_ov_r) begin
        window_ov_nxt = i_ov_code;
      end
      if (i_uv_code < window_uv_r) begin
        window_uv_nxt = i_uv_code;
      end
      narrow_pending_nxt = 1'b1;
    end else if (narrow) begin
      window_ov_nxt = i_ov_code;
      window_uv_nxt = i_uv_code;
      narrow_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_ov_r      <= VCODE_W'(VCODE_MAX);
      window_uv_r      <= '0;
      narrow_pending_r <= 1'b0;
      commit_delay_r   <= 1'b0;
    end else begin
      window_ov_r      <= window_ov_nxt;
      window_uv_r      <= window_uv_nxt;
      narrow_pending_r <= narrow_pending_nxt;
      commit_delay_r   <= i_commit;
    end
  end

  // OV and UV detection
  assign ov_hit = watching && i_vsample_valid && (i_vsample > window_ov_r);
  assign below_uv = i_vsample < window_uv_r;
  assign uv_limit = (i_uv_count == '0) ? UV_COUNT_W'(1) : i_uv_count;
  assign uv_hit = watching && in_run && i_vsample_valid && below_uv &&
      ({1'b0, uv_run_r} + 1'b1 >= {1'b0, uv_limit});

  always_comb begin
    uv_run_nxt = uv_run_r;
    if (!(watching && in_run)) begin
      uv_run_nxt = '0;
    end else if (i_vsample_valid) begin
      if (!below_uv) begin
        uv_run_nxt = '0;
      end else if (uv_run_r != UV_RUN_MAX) begin
        uv_run_nxt = uv_run_r + 1'b1;
      end
    end
  end

  assign vadc_hit = watching && i_vadc_timeout;
  assign no_phase_hit = watching && i_no_phase;
  assign off_hit = uv_hit || vadc_hit || no_phase_hit;
  assign release_hit = i_vsample_valid && (i_vsample <= i_ov_release);
  assign crowbar_vadc_hit = (state_r == PROT_CROWBAR) && !rail_off && i_vadc_timeout;

  // A fault clear ends the series in any state, and a restart in the same cycle starts a new one
  assign retry_now = i_fault_clear ? '0 : retry_r;

  // Hiccup restart checks
  assign retry_blocked = ((i_retry_limit != '0) && (retry_now >= i_retry_limit)) ||
      (i_healthy_count == '0);
  assign off_response = i_latch_mode ? PROT_LATCHED : PROT_HICCUP;

  // Response state machine
  always_comb begin
    state_nxt = state_r;
    hiccup_nxt = hiccup_r;
    retry_nxt = retry_now;
    restart_nxt = 1'b0;
    retry_hit = 1'b0;
    last_fault_nxt = last_fault_r;

    case (state_r)
      PROT_NORMAL: begin
        // The timer also measures a clean run, which ends a series of restarts
        if (!in_run) begin
          hiccup_nxt = {i_hiccup_time, HICCUP_UNIT_SHIFT'(0)};
        end else if (hiccup_r > HICCUP_COUNT_W'(1)) begin
          hiccup_nxt = hiccup_r - 1'b1;
        end else begin
          retry_nxt = '0;
        end

        if (ov_hit) begin
          state_nxt = PROT_CROWBAR;
          last_fault_nxt = FAULT_OV;
        end else if (off_hit) begin
          state_nxt  = off_response;
          hiccup_nxt = {i_hiccup_time, HICCUP_UNIT_SHIFT'(0)};
          if (uv_hit) begin
            last_fault_nxt = FAULT_UV;
          end else if (vadc_hit) begin
            last_fault_nxt = FAULT_VADC_TIMEOUT;
          end else begin
            last_fault_nxt = FAULT_NO_PHASE;
          end
        end
      end

      // A silent ADC ends the crowbar as a timeout fault, ahead of a release in the same cycle
      PROT_CROWBAR: begin
        if (crowbar_vadc_hit || release_hit) begin
          state_nxt  = off_response;
          hiccup_nxt = {i_hiccup_time, HICCUP_UNIT_SHIFT'(0)};
        end
        if (crowbar_vadc_hit) begin
          last_fault_nxt = FAULT_VADC_TIMEOUT;
        end
      end

      PROT_HICCUP: begin
        if (hiccup_r > HICCUP_COUNT_W'(1)) begin
          hiccup_nxt = hiccup_r - 1'b1;
        end else if (retry_blocked) begin
          state_nxt = PROT_LATCHED;
          retry_hit = 1'b1;
          last_fault_nxt = FAULT_RETRY_LIMIT;
        end else begin
          state_nxt   = PROT_NORMAL;
          restart_nxt = 1'b1;
          hiccup_nxt  = {i_hiccup_time, HICCUP_UNIT_SHIFT'(0)};
          if (retry_now != RETRY_MAX) begin
            retry_nxt = retry_now + 1'b1;
          end
        end
      end

      PROT_LATCHED: begin
        if (i_fault_clear) begin
          state_nxt   = PROT_NORMAL;
          restart_nxt = i_enable;
          retry_nxt   = '0;
          hiccup_nxt  = {i_hiccup_time, HICCUP_UNIT_SHIFT'(0)};
        end
      end

      default: begin
        state_nxt = PROT_NORMAL;
      end
    endcase

    // A rail that is off forgets its fault response
    if (rail_off) begin
      state_nxt   = PROT_NORMAL;
      hiccup_nxt  = '0;
      retry_nxt   = '0;
      restart_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= PROT_NORMAL;
      hiccup_r      <= '0;
      retry_r       <= '0;
      restart_r     <= 1'b0;
      last_fault_r  <= FAULT_NONE;
      uv_run_r      <= '0;
      fault_event_r <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      hiccup_r      <= hiccup_nxt;
      retry_r       <= retry_nxt;
      restart_r     <= restart_nxt;
      last_fault_r  <= last_fault_nxt;
      uv_run_r      <= uv_run_nxt;
      fault_event_r <= ov_hit || off_hit || crowbar_vadc_hit || retry_hit;
    end
  end

  // Log events
  always_comb begin
    o_log_event = '0;
    o_log_event[SRC_OV] = ov_hit;
    o_log_event[SRC_UV] = uv_hit;
    o_log_event[SRC_VADC_TIMEOUT] = vadc_hit || crowbar_vadc_hit;
    o_log_event[SRC_NO_PHASE] = no_phase_hit;
    o_log_event[SRC_RETRY_LIMIT] = retry_hit;
  end

  assign o_prot_state = state_r;
  assign o_restart = restart_r;
  assign o_last_fault = last_fault_r;
  assign o_retry_count = retry_r;
  assign o_window_ov = window_ov_r;
  assign o_window_uv = window_uv_r;
  assign o_fault_event = fault_event_r;

`ifndef SYNTHESIS
  // verilog_format: off
  // Crowbar only after OV
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && state_r == PROT_CROWBAR && $past(state_r) != PROT_CROWBAR |->
    $past(ov_hit));

  // Rail faults only in soft start and run
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ov_hit || off_hit |-> i_rail_state == RAIL_SOFT_START || i_rail_state == RAIL_RUN);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $past(state_r) == PROT_NORMAL && state_r != PROT_NORMAL |->
    $past(i_rail_state == RAIL_SOFT_START || i_rail_state == RAIL_RUN));

  // The crowbar never outlasts a voltage ADC timeout, which is logged and reported
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PROT_CROWBAR && i_vadc_timeout |=> state_r != PROT_CROWBAR);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PROT_CROWBAR && i_vadc_timeout && !rail_off |->
    o_log_event[SRC_VADC_TIMEOUT] ##1 fault_event_r && last_fault_r == FAULT_VADC_TIMEOUT &&
    state_r == $past(off_response));

  // Restart only out of hiccup or latch-off
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && restart_r |->
    state_r == PROT_NORMAL && $past(state_r == PROT_HICCUP || state_r == PROT_LATCHED));

  // A fault clear ends the series of restarts in any state
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fault_clear && state_r != PROT_HICCUP |=> retry_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fault_clear |=> retry_r <= RETRY_W'(1));

  // The effective window always contains the active one
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    narrow_pending_r && !i_commit |-> window_ov_r >= i_ov_code && window_uv_r <= i_uv_code);
  // verilog_format: on
`endif

endmodule
