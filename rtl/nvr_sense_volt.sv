// Neckar-VR voltage sense of one rail: sample grid, trim and ADC timeout
//
// We request a conversion at each of the S grid points of the master counter, stepping a
// next-event register by the sample step instead of multiplying. Every strobe of a rail that is
// not off comes out offset and gain trimmed exactly four cycles later. Each strobe answers the
// oldest outstanding request, and a request unanswered past the programmed count raises one
// timeout pulse. Requests are tracked in soft start, run and the OV crowbar.
module nvr_sense_volt
  import nvr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and state
    input logic signed [     VOFFSET_W-1:0] i_voffset,
    input logic        [       VGAIN_W-1:0] i_vgain,
    input logic        [VADC_TIMEOUT_W-1:0] i_timeout,
    input rail_state_e                      i_rail_state,
    input logic                             i_crowbar,

    // Timebase
    input logic [PERIOD_W-1:0] i_master_count,
    input logic [PERIOD_W-1:0] i_sample_step,
    input logic [ COUNT_W-1:0] i_assigned_count,

    // Voltage ADC
    output logic               o_vadc_start,
    input  logic               i_vadc_valid,
    input  logic [VCODE_W-1:0] i_vadc_data,

    // Trimmed sample and timeout
    output logic               o_vsample_valid,
    output logic [VCODE_W-1:0] o_vsample,
    output logic               o_vadc_timeout
);

  // Raw code less a signed offset needs two more bits
  localparam int DIFF_W = VCODE_W + 2;
  localparam int GAIN_HALF_W = VGAIN_W / 2;
  localparam int PART_W = DIFF_W + GAIN_HALF_W + 1;
  localparam int PROD_W = DIFF_W + VGAIN_W + 1;
  localparam int SCALED_W = PROD_W - VGAIN_FRAC;
  localparam logic signed [PART_W-1:0] ROUND_HALF = PART_W'(1) <<< (VGAIN_FRAC - 1);
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = SCALED_W'(VCODE_MAX);
  localparam logic [VADC_TIMEOUT_W-1:0] AGE_MAX = '1;
  localparam int SLOTS = 2;
  localparam int EXTRA_W = 8;
  localparam logic [EXTRA_W-1:0] EXTRA_MAX = '1;

  logic                                            rail_on;
  logic                                            checking;
  logic                                            accept;

  // Sample grid
  logic        [  COUNT_W-1:0]                     event_index_r;
  logic        [  COUNT_W-1:0]                     event_index_nxt;
  logic        [ PERIOD_W-1:0]                     last_event_r;
  logic        [ PERIOD_W-1:0]                     last_event_nxt;
  logic        [ PERIOD_W-1:0]                     next_event;
  logic                                            first_event;
  logic                                            later_event;
  logic                                            start_r;

  // Trim pipeline
  logic                                            capture_valid_r;
  logic        [  VCODE_W-1:0]                     capture_code_r;
  logic signed [VOFFSET_W-1:0]                     capture_offset_r;
  logic        [  VGAIN_W-1:0]                     capture_gain_r;
  logic                                            diff_valid_r;
  logic signed [   DIFF_W-1:0]                     diff_r;
  logic        [  VGAIN_W-1:0]                     diff_gain_r;
  logic signed [   DIFF_W-1:0]                     diff_nxt;
  logic                                            part_valid_r;
  logic signed [   PART_W-1:0]                     part_low_r;
  logic signed [   PART_W-1:0]                     part_high_r;
  logic signed [   PART_W-1:0]                     part_low_nxt;
  logic signed [   PART_W-1:0]                     part_high_nxt;
  logic signed [   PROD_W-1:0]                     product;
  logic signed [ SCALED_W-1:0]                     scaled;
  logic        [  VCODE_W-1:0]                     clamped;
  logic                                            vsample_valid_r;
  logic        [  VCODE_W-1:0]                     vsample_r;

  // Request timeout, slot 0 holds the oldest request
  logic        [    SLOTS-1:0]                     pending_r;
  logic        [    SLOTS-1:0]                     pending_nxt;
  logic        [    SLOTS-1:0][VADC_TIMEOUT_W-1:0] age_r;
  logic        [    SLOTS-1:0][VADC_TIMEOUT_W-1:0] age_nxt;
  logic        [    SLOTS-1:0][VADC_TIMEOUT_W-1:0] aged;
  logic        [    SLOTS-1:0]                     fired_r;
  logic        [    SLOTS-1:0]                     fired_nxt;
  logic        [    SLOTS-1:0]                     late;
  logic        [  EXTRA_W-1:0]                     extra_r;
  logic        [  EXTRA_W-1:0]                     extra_nxt;
  logic                                            answered;
  logic                                            promote;
  logic                                            placed;
  logic                                            expired;
  logic                                            timeout_r;

  assign rail_on = (i_rail_state != RAIL_OFF);
  assign checking = (i_rail_state == RAIL_SOFT_START) || (i_rail_state == RAIL_RUN) || i_crowbar;
  assign accept = i_vadc_valid && rail_on;

  // Sample grid
  assign next_event = last_event_r + i_sample_step;
  assign first_event = rail_on && (i_master_count == '0) && (i_assigned_count != '0);
  assign later_event = rail_on && (event_index_r != '0) && (event_index_r < i_assigned_count) &&
      (i_master_count == next_event);

  always_comb begin
    event_index_nxt = event_index_r;
    last_event_nxt  = last_event_r;
    if (!rail_on) begin
      event_index_nxt = '0;
      last_event_nxt  = '0;
    end else if (i_master_count == '0) begin
      event_index_nxt = COUNT_W'(first_event);
      last_event_nxt  = '0;
    end else if (later_event) begin
      event_index_nxt = event_index_r + COUNT_W'(1);
      last_event_nxt  = i_master_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_index_r <= '0;
      last_event_r  <= '0;
      start_r       <= 1'b0;
    end else begin
      event_index_r <= event_index_nxt;
      last_event_r  <= last_event_nxt;
      start_r       <= first_event || later_event;
    end
  end

  assign o_vadc_start = start_r;

  // Offset subtract and gain partial products
  assign diff_nxt = $signed({2'b00, capture_code_r}) - DIFF_W'(capture_offset_r);
  assign part_low_nxt = PART_W'(diff_r) * $signed(
      {1'b0, diff_gain_r[GAIN_HALF_W-1:0]}
  ) + ROUND_HALF;
  assign part_high_nxt = PART_W'(diff_r) * $signed({1'b0, diff_gain_r[VGAIN_W-1:GAIN_HALF_W]});

  // Sum, round and clamp
  assign product = (PROD_W'(part_high_r) <<< GAIN_HALF_W) + PROD_W'(part_low_r);
  assign scaled = SCALED_W'(product >>> VGAIN_FRAC);

  always_comb begin
    if (scaled < 0) begin
      clamped = '0;
    end else if (scaled > SCALED_MAX) begin
      clamped = VCODE_W'(VCODE_MAX);
    end else begin
      clamped = scaled[VCODE_W-1:0];
    end
  end

  // Trim settings travel with the code to keep one sample from mixing two commits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r  <= 1'b0;
      capture_code_r   <= '0;
      capture_offset_r <= '0;
      capture_gain_r   <= '0;
      diff_valid_r     <= 1'b0;
      diff_r           <= '0;
      diff_gain_r      <= '0;
      part_valid_r     <= 1'b0;
      part_low_r       <= '0;
      part_high_r      <= '0;
      vsample_valid_r  <= 1'b0;
      vsample_r        <= '0;
    end else begin
      capture_valid_r <= accept;
      if (accept) begin
        capture_code_r   <= i_vadc_data;
        capture_offset_r <= i_voffset;
        capture_gain_r   <= i_vgain;
      end

      diff_valid_r <= capture_valid_r;
      if (capture_valid_r) begin
        diff_r      <= diff_nxt;
        diff_gain_r <= capture_gain_r;
      end

      part_valid_r <= diff_valid_r;
      if (diff_valid_r) begin
        part_low_r  <= part_low_nxt;
        part_high_r <= part_high_nxt;
      end

      vsample_valid_r <= part_valid_r;
      if (part_valid_r) begin
        vsample_r <= clamped;
      end
    end
  end

  assign o_vsample_valid = vsample_valid_r;
  assign o_vsample = vsample_r;

  // Request age and expiry, a count of zero turns the check off
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      aged[slot] = (age_r[slot] == AGE_MAX) ? age_r[slot] : age_r[slot] + VADC_TIMEOUT_W'(1);
      late[slot] = pending_r[slot] && !fired_r[slot] && (i_timeout != '0) &&
          (age_r[slot] >= i_timeout);
    end
  end

  // A request in the strobe cycle cannot be answered by that strobe
  assign answered = accept && pending_r[0];
  assign expired  = checking && ((late[0] && !answered) || (late[SLOTS-1:1] != '0));

  // Requests beyond the tracked ones wait in a count and start their age when a slot frees up.
  // Their timeout can then come late, but it is never lost.
  always_comb begin
    pending_nxt = pending_r;
    age_nxt     = aged;
    fired_nxt   = fired_r | late;
    extra_nxt   = extra_r;
    promote     = 1'b0;
    placed      = 1'b0;

    // Drop the answered request
    if (answered) begin
      for (int slot = 0; slot < SLOTS - 1; slot++) begin
        pending_nxt[slot] = pending_r[slot+1];
        age_nxt[slot]     = aged[slot+1];
        fired_nxt[slot]   = fired_r[slot+1] || late[slot+1];
      end
      pending_nxt[SLOTS-1] = 1'b0;
      age_nxt[SLOTS-1]     = '0;
      fired_nxt[SLOTS-1]   = 1'b0;
    end

    // Enter a waiting request, then the new one
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!pending_nxt[slot] && (extra_r != '0) && !promote) begin
        pending_nxt[slot] = 1'b1;
        age_nxt[slot]     = VADC_TIMEOUT_W'(1);
        fired_nxt[slot]   = 1'b0;
        promote           = 1'b1;
      end else if (!pending_nxt[slot] && start_r && !placed) begin
        pending_nxt[slot] = 1'b1;
        age_nxt[slot]     = VADC_TIMEOUT_W'(1);
        fired_nxt[slot]   = 1'b0;
        placed            = 1'b1;
      end
    end

    if (start_r && !placed && !promote && (extra_r != EXTRA_MAX)) begin
      extra_nxt = extra_r + EXTRA_W'(1);
    end else if (promote && !(start_r && !placed)) begin
      extra_nxt = extra_r - EXTRA_W'(1);
    end

    if (!checking) begin
      pending_nxt = '0;
      age_nxt     = '0;
      fired_nxt   = '0;
      extra_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      age_r     <= '0;
      fired_r   <= '0;
      extra_r   <= '0;
      timeout_r <= 1'b0;
    end else begin
      pending_r <= pending_nxt;
      age_r     <= age_nxt;
      fired_r   <= fired_nxt;
      extra_r   <= extra_nxt;
      timeout_r <= expired;
    end
  end

  assign o_vadc_timeout = timeout_r;

`ifndef SYNTHESIS
  // Edges since the last reset
  logic [2:0] since_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != '1) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // Trimmed sample exactly four cycles after its strobe
  a_vsample_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ##4 o_vsample_valid);
  a_vsample_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (since_reset_r >= 3'd4) && o_vsample_valid |-> $past(
      accept, 4
  ));

  // One request per sample event, at most S per period
  a_request_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vadc_start |=> !o_vadc_start);
  a_request_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rail_on |-> event_index_r <= i_assigned_count);
  a_request_rail_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (since_reset_r >= 3'd1) && o_vadc_start |-> $past(
      rail_on
  ));

  // Timeouts only in soft start, run and the crowbar, and every soft start begins clean
  a_timeout_checking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (since_reset_r >= 3'd1) && o_vadc_timeout |-> $past(
      checking
  ));
  a_timeout_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !checking |=> (pending_r == '0) && (extra_r == '0));

  // Oldest request in slot 0, extras only behind full slots
  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r[1] |-> pending_r[0] && (age_r[0] >= age_r[1]));
  a_extra_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (extra_r != '0) |-> &pending_r);

  // One timeout pulse per unanswered request
  a_timeout_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && late[0] && !answered |=> o_vadc_timeout && fired_r[0]);
  a_timeout_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vadc_timeout |-> (fired_r != '0));
`endif

endmodule
