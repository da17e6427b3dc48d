// Neckar-VR top-level testbench
`timescale 1ps / 1ps

module nvr_tb
  import nvr_pkg::*;
  import nvr_tb_pkg::*;
#(
  parameter int NUM_RAILS = 2,
  parameter int NUM_PHASES = 12
) ();

  localparam int HALF_PERIOD = 833;
  localparam int RAIL_WORDS = 28;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic pslverr;
  logic [31:0] prdata;

  // Sense and stage ports
  logic [NUM_RAILS-1:0] vadc_start;
  logic [NUM_RAILS-1:0] vadc_valid;
  logic [NUM_RAILS-1:0][11:0] vadc_data;
  logic [NUM_PHASES-1:0] iadc_valid;
  logic [NUM_PHASES-1:0][9:0] iadc_data;
  logic [NUM_PHASES-1:0] pwm_high;
  logic [NUM_PHASES-1:0] pwm_low;
  logic [NUM_PHASES-1:0] stage_en;
  logic [NUM_PHASES-1:0] stage_fault;
  logic irq;
  logic [NUM_RAILS-1:0] duty_valid;
  logic [NUM_RAILS-1:0][15:0] duty;

  // A synthesized netlist has its size fixed and no parameters
  nvr_top
`ifndef NVR_GLS
  #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
  )
`endif
  dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_psel       (psel),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_pstrb      (pstrb),
    .i_pprot      (pprot),
    .o_pready     (pready),
    .o_pslverr    (pslverr),
    .o_prdata     (prdata),
    .o_vadc_start (vadc_start),
    .i_vadc_valid (vadc_valid),
    .i_vadc_data  (vadc_data),
    .i_iadc_valid (iadc_valid),
    .i_iadc_data  (iadc_data),
    .o_pwm_high   (pwm_high),
    .o_pwm_low    (pwm_low),
    .o_stage_en   (stage_en),
    .i_stage_fault(stage_fault),
    .o_irq        (irq),
    .o_duty_valid (duty_valid),
    .o_duty       (duty)
  );

  // Phase map as programmed
  logic [NUM_PHASES-1:0] map_rail = '0;
  logic [NUM_PHASES-1:0] map_assign = '1;

  // Plant and ADC models
  nvr_tb_plant #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
  ) u_plant (
    .i_clk        (clk),
    .i_pwm_high   (pwm_high),
    .i_pwm_low    (pwm_low),
    .i_stage_en   (stage_en),
    .i_phase_rail (map_rail),
    .o_stage_fault(stage_fault)
  );

  // ADC settings from the tests
  int vadc_latency[NUM_RAILS];
  logic vadc_answer[NUM_RAILS];
  logic vadc_external[NUM_RAILS];
  logic vadc_idle[NUM_RAILS];
  logic vadc_inject_valid[NUM_RAILS];
  logic [11:0] vadc_inject_code[NUM_RAILS];
  int iadc_interval[NUM_PHASES];
  int iadc_latency[NUM_PHASES];
  int iadc_forced[NUM_PHASES];
  int iadc_zero[NUM_PHASES];
  logic iadc_silent[NUM_PHASES];

  initial begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      vadc_latency[r] = 20;
      vadc_answer[r] = 1'b1;
      vadc_external[r] = 1'b0;
      vadc_inject_valid[r] = 1'b0;
      vadc_inject_code[r] = '0;
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      iadc_interval[p] = 12;
      iadc_latency[p] = 0;
      iadc_forced[p] = -1;
      iadc_zero[p] = IADC_ZERO;
      iadc_silent[p] = 1'b0;
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vadc
    real volts;
    always_comb volts = u_plant.vout[r];
    nvr_tb_vadc u_vadc (
      .i_clk         (clk),
      .i_start       (vadc_start[r]),
      .i_volts       (volts),
      .i_latency     (vadc_latency[r]),
      .i_answer      (vadc_answer[r]),
      .i_external    (vadc_external[r]),
      .i_inject_valid(vadc_inject_valid[r]),
      .i_inject_code (vadc_inject_code[r]),
      .o_valid       (vadc_valid[r]),
      .o_data        (vadc_data[r]),
      .o_idle        (vadc_idle[r])
    );
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_iadc
    real amps;
    always_comb amps = u_plant.current[p];
    nvr_tb_iadc #(
      .PHASE(p)
    ) u_iadc (
      .i_clk     (clk),
      .i_amps    (amps),
      .i_interval(iadc_interval[p]),
      .i_latency (iadc_latency[p]),
      .i_forced  (iadc_forced[p]),
      .i_zero    (iadc_zero[p]),
      .i_silent  (iadc_silent[p]),
      .o_valid   (iadc_valid[p]),
      .o_data    (iadc_data[p])
    );
  end

  // Register mirror, shadow and active copies of each rail block. A commit of a rail that is on
  // moves at a boundary the testbench does not see exactly, so the shadow of the request is kept
  // aside and the monitors accept both copies until STATUS shows the commit done.
  int shadow[NUM_RAILS][RAIL_WORDS];
  int active[NUM_RAILS][RAIL_WORDS];
  int requested[NUM_RAILS][RAIL_WORDS];
  logic commit_open[NUM_RAILS];

  function automatic int reset_word(input int index);
    case (index)
      RREG_PERIOD / 4: return PERIOD_RESET;
      RREG_DUTY_LIMIT / 4: return RST_DUTY_LIMIT;
      RREG_OV / 4: return RST_OV;
      RREG_PWM_TIMING / 4: return RST_PWM_TIMING;
      RREG_PHASE_CTRL / 4: return RST_PHASE_CTRL;
      RREG_VTRIM / 4: return RST_VTRIM;
      RREG_VADC_TIMEOUT / 4: return RST_VADC_TIMEOUT;
      RREG_HICCUP / 4: return RST_HICCUP;
      RREG_TELEM_CFG / 4: return RST_TELEM_CFG;
      default: return 0;
    endcase
  endfunction

  function automatic void mirror_reset();
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int k = 0; k < RAIL_WORDS; k++) begin
        shadow[r][k] = reset_word(k);
        active[r][k] = reset_word(k);
        requested[r][k] = reset_word(k);
      end
      commit_open[r] = 1'b0;
    end
    map_rail = '0;
    map_assign = NUM_PHASES'((1 << NUM_PHASES) - 1);
  endfunction

  function automatic logic rail_enabled(input int rail);
    return active[rail][RREG_CTRL/4][CTRL_EN_BIT];
  endfunction

  // Settings that may be in force, the more permissive of the active and the requested copy
  int mon_period_min[NUM_RAILS];
  int mon_period_max[NUM_RAILS];
  int mon_dead[NUM_RAILS];
  int mon_min_on[NUM_RAILS];
  int mon_min_off[NUM_RAILS];
  int mon_skip[NUM_RAILS];
  int mon_trim_bound[NUM_RAILS];
  int mon_wake[NUM_RAILS];

  function automatic int share_bound(input int word);
    return ((word >> 28) & 1) != 0 ? (word >> 16) & 32'hFFF : 0;
  endfunction

  function automatic int period_field(input int word);
    return word & 32'h7FF;
  endfunction

  function automatic int dead_field(input int timing);
    return (timing >> 16) & 32'h3F;
  endfunction

  function automatic int min_on_field(input int timing);
    return timing & 32'hFF;
  endfunction

  function automatic int min_off_field(input int timing);
    return (timing >> 8) & 32'hFF;
  endfunction

  function automatic int skip_field(input int timing);
    return (timing >> 24) & 32'hFF;
  endfunction

  function automatic int wake_cycles(input int control);
    return ((control >> 16) & 32'hFF) * 16;
  endfunction

  function automatic int lower(input int a, input int b);
    return a < b ? a : b;
  endfunction

  function automatic int higher(input int a, input int b);
    return a > b ? a : b;
  endfunction

  // While a commit is open either copy may be in force, so each limit takes the looser of the two
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      mon_period_min[r] = period_field(active[r][RREG_PERIOD/4]);
      mon_period_max[r] = mon_period_min[r];
      mon_dead[r] = dead_field(active[r][RREG_PWM_TIMING/4]);
      mon_min_on[r] = min_on_field(active[r][RREG_PWM_TIMING/4]);
      mon_min_off[r] = min_off_field(active[r][RREG_PWM_TIMING/4]);
      mon_skip[r] = skip_field(active[r][RREG_PWM_TIMING/4]);
      mon_trim_bound[r] = share_bound(active[r][RREG_SHARE/4]);
      mon_wake[r] = wake_cycles(active[r][RREG_PHASE_CTRL/4]);
      if (commit_open[r]) begin
        mon_period_min[r] = lower(mon_period_min[r], period_field(requested[r][RREG_PERIOD/4]));
        mon_period_max[r] = higher(mon_period_max[r], period_field(requested[r][RREG_PERIOD/4]));
        mon_dead[r] = lower(mon_dead[r], dead_field(requested[r][RREG_PWM_TIMING/4]));
        mon_min_on[r] = lower(mon_min_on[r], min_on_field(requested[r][RREG_PWM_TIMING/4]));
        mon_min_off[r] = higher(mon_min_off[r], min_off_field(requested[r][RREG_PWM_TIMING/4]));
        mon_skip[r] = higher(mon_skip[r], skip_field(requested[r][RREG_PWM_TIMING/4]));
        mon_trim_bound[r] = higher(mon_trim_bound[r], share_bound(requested[r][RREG_SHARE/4]));
        mon_wake[r] = higher(mon_wake[r], wake_cycles(requested[r][RREG_PHASE_CTRL/4]));
      end
    end
  end

  // Sample grid seen at the ports. The first request after EN is set belongs to the boundary
  // (master count 0) and so does every S-th request after it. A request comes one cycle after
  // its sample event, so grid_count is the master count of the cycle that has just ended.
  logic grid_boundary[NUM_RAILS] = '{default: 1'b0};
  int grid_count[NUM_RAILS] = '{default: -1};
  int grid_index[NUM_RAILS] = '{default: 0};

  function automatic int assigned_count(input int rail);
    int count;
    count = 0;
    for (int p = 0; p < NUM_PHASES; p++) if (map_assign[p] && (NUM_RAILS == 1 || int'(map_rail[p]) == rail)) count++;
    return count;
  endfunction

  // Updated on the falling edge so that the tests read a settled value at the rising edge
  always @(negedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      grid_boundary[r] = 1'b0;
      if (!rst_n || !rail_enabled(r)) begin
        grid_index[r] = 0;
        grid_count[r] = -1;
      end else begin
        if (grid_count[r] >= 0) grid_count[r] = (grid_count[r] + 1) % (active[r][RREG_PERIOD/4] & 32'h7FF);
        if (vadc_start[r]) begin
          if (grid_index[r] == 0) begin
            grid_boundary[r] = 1'b1;
            grid_count[r] = 1;
          end
          grid_index[r] = (grid_index[r] + 1) % (assigned_count(r) > 0 ? assigned_count(r) : 1);
        end
      end
    end
  end

  // Port monitors
  int mon_min_gap[NUM_PHASES];
  int mon_max_gap[NUM_PHASES];
  logic [NUM_PHASES-1:0] mon_add_shed = '0;
  int pwm_errors[NUM_PHASES];
  int pulse_count[NUM_PHASES];
  int latency_errors[NUM_RAILS];
  int latency_unanswered[NUM_RAILS];
  int latency_worst[NUM_RAILS];

  initial begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      mon_min_gap[p] = 0;
      mon_max_gap[p] = 0;
    end
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_pwm_mon
    int rail;
    always_comb rail = (NUM_RAILS > 1) ? int'(map_rail[p]) : 0;
    nvr_tb_pwm_monitor #(
      .PHASE(p)
    ) u_mon (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_high        (pwm_high[p]),
      .i_low         (pwm_low[p]),
      .i_stage_en    (stage_en[p]),
      .i_dead_time   (mon_dead[rail]),
      .i_period_min  (mon_period_min[rail]),
      .i_period_max  (mon_period_max[rail]),
      .i_min_rise_gap(mon_min_gap[p]),
      .i_max_rise_gap(mon_max_gap[p]),
      .i_add_shed    (mon_add_shed[p]),
      .i_duty_valid  (duty_valid[rail]),
      .i_duty        (duty[rail]),
      .i_min_on      (mon_min_on[rail]),
      .i_min_off     (mon_min_off[rail]),
      .i_skip        (mon_skip[rail]),
      .i_trim_bound  (mon_trim_bound[rail]),
      .i_wake        (mon_wake[rail]),
      .o_errors      (pwm_errors[p]),
      .o_pulses      (pulse_count[p])
    );
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_latency
    logic rail_on;
    always_comb rail_on = active[r][RREG_CTRL/4][CTRL_EN_BIT];
    nvr_tb_latency_monitor #(
      .RAIL(r)
    ) u_mon (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_vadc_valid  (vadc_valid[r]),
      .i_rail_on     (rail_on),
      .i_duty_valid  (duty_valid[r]),
      .o_errors      (latency_errors[r]),
      .o_unanswered  (latency_unanswered[r]),
      .o_worst       (latency_worst[r])
    );
  end

  // Trace for the reference model. The internal nets below go to the trace writer only. A netlist
  // has none of them, so the gate-level build ties them off and writes no trace for the model.
`ifdef NVR_GLS
`define NVR_TB_TAP(NET) '0
`else
`define NVR_TB_TAP(NET) dut.NET
`endif
  nvr_tb_trace #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
  ) u_trace (
    .i_clk               (clk),
    .i_rst_n             (rst_n),
    .i_psel              (psel),
    .i_penable           (penable),
    .i_pwrite            (pwrite),
    .i_paddr             (paddr),
    .i_pwdata            (pwdata),
    .i_pstrb             (pstrb),
    .i_pready            (pready),
    .i_pslverr           (pslverr),
    .i_prdata            (prdata),
    .i_vadc_start        (vadc_start),
    .i_vadc_valid        (vadc_valid),
    .i_vadc_data         (vadc_data),
    .i_vsample_valid     (`NVR_TB_TAP(vsample_valid)),
    .i_vsample           (`NVR_TB_TAP(vsample)),
    .i_target            (`NVR_TB_TAP(target)),
    .i_rail_current_valid(`NVR_TB_TAP(rail_current_valid)),
    .i_rail_current      (`NVR_TB_TAP(rail_current)),
    .i_duty_valid        (duty_valid),
    .i_duty              (duty),
    .i_commit            (`NVR_TB_TAP(commit)),
    .i_rail_state        (`NVR_TB_TAP(rail_state)),
    .i_active_count      (`NVR_TB_TAP(active_count)),
    .i_iadc_valid        (iadc_valid),
    .i_iadc_data         (iadc_data),
    .i_pwm_high          (pwm_high),
    .i_pwm_low           (pwm_low),
    .i_stage_en          (stage_en),
    .i_stage_fault       (stage_fault)
  );
`undef NVR_TB_TAP

  // Outputs while reset is asserted
  int errors = 0;
  int reset_edges = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges <= 0;
    end else begin
      reset_edges <= reset_edges + 1;
      if (reset_edges > 0 && (pwm_high != '0 || pwm_low != '0 || stage_en != '0 || vadc_start != '0 ||
                              duty_valid != '0 || irq || pready || pslverr)) begin
        errors++;
        $display("ERROR reset: outputs active in reset, high %h low %h en %h start %b duty %b irq %b ready %b err %b",
                 pwm_high, pwm_low, stage_en, vadc_start, duty_valid, irq, pready, pslverr);
      end
    end
  end

  // Output-voltage window of the plant
  logic window_on[NUM_RAILS];
  real window_low[NUM_RAILS];
  real window_high[NUM_RAILS];
  real vout_min[NUM_RAILS];
  real vout_max[NUM_RAILS];
  int window_errors = 0;
  initial for (int r = 0; r < NUM_RAILS; r++) window_on[r] = 1'b0;

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (window_on[r]) begin
        real volts;
        volts = u_plant.vout[r];
        if (volts < vout_min[r]) vout_min[r] = volts;
        if (volts > vout_max[r]) vout_max[r] = volts;
        if (volts < window_low[r] || volts > window_high[r]) begin
          window_errors++;
          if (window_errors <= 10)
            $display("ERROR window rail %0d: %0.4f V outside %0.4f to %0.4f V at %0t", r, volts, window_low[r],
                     window_high[r], $time);
          if (window_errors > 10) window_on[r] = 1'b0;
        end
      end
    end
  end

  // Test library
  `include "nvr_tb_tasks.svh"
  `include "nvr_tests_loop.svh"
  `include "nvr_tests_regs.svh"
  `include "nvr_tests_phase.svh"
  `include "nvr_tests_prot.svh"
  `include "nvr_tests_more.svh"
  `include "nvr_tests_review.svh"
  `include "nvr_tests_regulation.svh"
  `include "nvr_tests_fast_add.svh"
  `include "nvr_tests_window.svh"
  `include "nvr_tests_toggle.svh"
  `include "nvr_tests_reset.svh"
  `include "nvr_tests_restart.svh"
  `include "nvr_tests_limits.svh"
  `include "nvr_tests.svh"
  `include "nvr_tests_preset.svh"
`ifndef NVR_GLS
  `include "nvr_tests_cover.svh"
`endif

  initial begin
    string name;
    mirror_reset();
    if (!$value$plusargs("TEST=%s", name)) name = "";
    test_name = name;
    load_coefficients();
    $display("TEST %s start", name);
    #1;
    if (!test_started) begin
      check(0, $sformatf("unknown test '%s'", name));
      finish_test();
    end
  end

  // Watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 2000000;
    repeat (limit) @(posedge clk);
    errors++;
    $display("ERROR watchdog: test still running after %0d cycles", limit);
    finish_test();
  end

endmodule
