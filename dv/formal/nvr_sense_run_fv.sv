// Proof harness for the run of lone clipped samples in one capture block
module nvr_sense_run_fv
  import nvr_pkg::*;
#(
    parameter int RUN_PERIOD_MAX = 6
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic         [    IADC_LAT_W-1:0] i_latency,
    input logic         [IADC_TIMEOUT_W-1:0] i_timeout,
    input logic         [      PERIOD_W-1:0] i_period,
    input logic                              i_dead_on,
    input phase_state_e                      i_phase_state,
    input logic                              i_phase_start,
    input logic                              i_phase_skipped,
    input logic                              i_phase_rise,
    input logic                              i_phase_fall,
    input logic                              i_iadc_valid,
    input logic         [       ICODE_W-1:0] i_iadc_data,
    input logic                              i_lone_low,
    input logic                              i_lone_high
);

  // The window covers the longest run the proof allows, plus the deciding cycle
  localparam int WINDOW = RUN_PERIOD_MAX + 2;

  logic                lone_dead;

  // The proof watches the run only
  // verilator lint_off UNUSEDSIGNAL
  logic                capture_valid;
  logic [ ICODE_W-1:0] capture_valley;
  logic [ ICODE_W-1:0] capture_peak;
  logic [TIMING_W-1:0] capture_width;
  logic                capture_clipped;
  logic                iadc_timeout;
  // verilator lint_on UNUSEDSIGNAL

  nvr_sense_capture dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_latency        (i_latency),
      .i_timeout        (i_timeout),
      .i_period         (i_period),
      .i_dead_on        (i_dead_on),
      .i_phase_state    (i_phase_state),
      .i_phase_start    (i_phase_start),
      .i_phase_skipped  (i_phase_skipped),
      .i_phase_rise     (i_phase_rise),
      .i_phase_fall     (i_phase_fall),
      .i_iadc_valid     (i_iadc_valid),
      .i_iadc_data      (i_iadc_data),
      .i_lone_low       (i_lone_low),
      .i_lone_high      (i_lone_high),
      .o_capture_valid  (capture_valid),
      .o_capture_valley (capture_valley),
      .o_capture_peak   (capture_peak),
      .o_capture_width  (capture_width),
      .o_capture_clipped(capture_clipped),
      .o_lone_dead      (lone_dead),
      .o_iadc_timeout   (iadc_timeout)
  );

  // History of the last cycles, entry 0 is the present one
  logic                ok;
  logic                strobe_low;
  logic                strobe_high;
  logic                other_sample;
  logic [  WINDOW-1:0] ok_r;
  logic [  WINDOW-1:0] low_r;
  logic [  WINDOW-1:0] high_r;
  logic [  WINDOW-1:0] other_r;
  logic [  WINDOW-1:0] filled_r;
  logic [    WINDOW:0] ok_all;
  logic [    WINDOW:0] low_all;
  logic [    WINDOW:0] high_all;
  logic [    WINDOW:0] other_all;
  logic [    WINDOW:0] filled_all;
  logic [PERIOD_W-1:0] period_r;

  assign ok = (i_phase_state == PHASE_ACTIVE) && i_dead_on;
  assign strobe_low = i_iadc_valid && i_lone_low;
  assign strobe_high = i_iadc_valid && i_lone_high;
  assign other_sample = i_iadc_valid && !i_lone_low && !i_lone_high;
  assign ok_all = {ok_r, ok};
  assign low_all = {low_r, strobe_low};
  assign high_all = {high_r, strobe_high};
  assign other_all = {other_r, other_sample};
  assign filled_all = {filled_r, 1'b1};

  // The solver starts from this initial value, nothing else relies on one
  // verilator lint_off PROCASSINIT
  logic past_valid = 1'b0;
  // verilator lint_on PROCASSINIT
  logic reset_done;
  logic deciding_low_r;
  logic deciding_high_r;
  logic sound_r;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    reset_done <= i_rst_n;
    period_r   <= i_period;
    if (!i_rst_n) begin
      ok_r     <= '0;
      low_r    <= '0;
      high_r   <= '0;
      other_r  <= '0;
      filled_r <= '0;
    end else begin
      ok_r     <= ok_all[WINDOW-1:0];
      low_r    <= low_all[WINDOW-1:0];
      high_r   <= high_all[WINDOW-1:0];
      other_r  <= other_all[WINDOW-1:0];
      filled_r <= filled_all[WINDOW-1:0];
    end
  end

  // A run at one end, k cycles long, ends at this strobe when the phase was active with the rule
  // on through it, its first cycle had a sample at that end and none of its samples had another
  // flag. Completeness needs such a run; soundness needs at least the last P + 1 cycles clean.
  function automatic logic run_ending(input logic [WINDOW:0] ends, input logic [WINDOW:0] opposite,
                                      input int length);
    logic clean;
    clean = 1'b1;
    for (int k = 0; k <= WINDOW; k++) begin
      if (k <= length) begin
        clean = clean && filled_all[k] && ok_all[k] && !other_all[k] && !opposite[k];
      end
    end
    return clean && ends[0] && ends[length];
  endfunction

  function automatic logic clean_for(input logic [WINDOW:0] opposite, input int length);
    logic clean;
    clean = 1'b1;
    for (int k = 0; k <= WINDOW; k++) begin
      if (k <= length) begin
        clean = clean && filled_all[k] && ok_all[k] && !other_all[k] && !opposite[k];
      end
    end
    return clean;
  endfunction

  logic deciding_low;
  logic deciding_high;
  logic sound_now;

  always_comb begin
    deciding_low  = 1'b0;
    deciding_high = 1'b0;
    for (int length = 1; length < WINDOW; length++) begin
      if (length >= int'(i_period)) begin
        deciding_low  = deciding_low || run_ending(low_all, high_all, length);
        deciding_high = deciding_high || run_ending(high_all, low_all, length);
      end
    end
    sound_now = (low_all[0] && clean_for(high_all, int'(i_period))) ||
        (high_all[0] && clean_for(low_all, int'(i_period)));
  end

  always_ff @(posedge i_clk) begin
    deciding_low_r  <= deciding_low && i_rst_n;
    deciding_high_r <= deciding_high && i_rst_n;
    sound_r         <= sound_now && i_rst_n;
  end

  // Settings and samples
  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    assume ((i_period != '0) && (i_period <= PERIOD_W'(RUN_PERIOD_MAX)));
    if (past_valid && reset_done) assume (i_period == period_r);
    assume (!(i_lone_low && i_lone_high));
    assume (!i_lone_low || (i_iadc_data == '0));
    assume (!i_lone_high || (i_iadc_data == ICODE_W'(ICODE_MAX)));
  end

  always_comb begin
    if (past_valid && i_rst_n) begin
      // A period-long run always isolates
      if (deciding_low_r || deciding_high_r) begin
        assert (lone_dead);
      end

      // Nothing else does
      if (lone_dead) begin
        assert (sound_r);
      end
    end
  end

endmodule
