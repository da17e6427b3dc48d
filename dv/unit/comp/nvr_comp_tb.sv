// nvr_comp unit testbench, replays a model-generated stimulus and checks every duty
module nvr_comp_tb;
  import nvr_pkg::*;

  localparam int NUM_RAILS = 2;
  localparam int SENSE_CYCLES = 4;
  localparam int LATENCY_LIMIT = 40;
  localparam int ONTIME_WINDOW = 2;

  // Stimulus event kinds, as written by gen_comp_vectors.py
  localparam int EV_CFG = 1;
  localparam int EV_COMMIT = 2;
  localparam int EV_COEF = 3;
  localparam int EV_STATE = 4;
  localparam int EV_PROT = 5;
  localparam int EV_TARGET = 6;
  localparam int EV_BOUNDARY = 7;
  localparam int EV_CURRENT = 8;
  localparam int EV_SAMPLE = 9;
  localparam int EV_CHECK_ONTIME = 10;
  localparam int EV_CHECK_SWAP = 11;
  localparam int EV_DRIVE = 12;
  localparam int EV_FEEDFORWARD = 13;
  localparam int EV_VTARGET = 14;
  localparam int EV_END = 99;

  typedef struct {
    int cycle;
    int kind;
    int rail;
    int value[8];
  } event_t;

  typedef struct {
    int cycle;
    int duty;
    int ontime;
    int trace;
  } expect_t;

  typedef struct {
    int cycle;
    int error;
  } error_t;

  logic i_clk;
  logic i_rst_n;
  rail_cfg_t [NUM_RAILS-1:0] rail_cfg;
  coef_bank_t [NUM_RAILS-1:0][1:0] coef;
  logic [NUM_RAILS-1:0] commit;
  rail_state_e [NUM_RAILS-1:0] rail_state;
  prot_state_e [NUM_RAILS-1:0] prot_state;
  logic [NUM_RAILS-1:0][VCODE_W-1:0] target;
  logic [NUM_RAILS-1:0] boundary;
  logic [NUM_RAILS-1:0] vsample_valid;
  logic [NUM_RAILS-1:0][VCODE_W-1:0] vsample;
  logic [NUM_RAILS-1:0] rail_current_valid;
  logic signed [NUM_RAILS-1:0][RAIL_CUR_W-1:0] rail_current;
  logic [NUM_RAILS-1:0] rail_valley;
  logic [NUM_RAILS-1:0][COUNT_W-1:0] drive_count;
  logic [NUM_RAILS-1:0] error_valid;
  logic signed [NUM_RAILS-1:0][ERR_W-1:0] error;
  logic [NUM_RAILS-1:0] duty_valid;
  logic [NUM_RAILS-1:0][DUTY_W-1:0] duty;
  logic [NUM_RAILS-1:0][ONTIME_W-1:0] ontime;
  logic [NUM_RAILS-1:0][1:0] bank_in_use;
  logic [NUM_RAILS-1:0] swap_done;
  logic [NUM_RAILS-1:0][OVERRUN_W-1:0] overrun_count;

  nvr_comp #(
      .NUM_RAILS(NUM_RAILS)
  ) dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rail_cfg          (rail_cfg),
      .i_coef              (coef),
      .i_commit            (commit),
      .i_rail_state        (rail_state),
      .i_prot_state        (prot_state),
      .i_target            (target),
      .i_boundary          (boundary),
      .i_vsample_valid     (vsample_valid),
      .i_vsample           (vsample),
      .i_rail_current_valid(rail_current_valid),
      .i_rail_current      (rail_current),
      .i_rail_valley       (rail_valley),
      .i_drive_count       (drive_count),
      .o_error_valid       (error_valid),
      .o_error             (error),
      .o_duty_valid        (duty_valid),
      .o_duty              (duty),
      .o_ontime            (ontime),
      .o_bank_in_use       (bank_in_use),
      .o_swap_done         (swap_done),
      .o_overrun_count     (overrun_count)
  );

  event_t events[$];
  expect_t expected[NUM_RAILS][$];
  error_t expected_error[NUM_RAILS][$];
  int expected_overrun[NUM_RAILS];
  int ontime_due[NUM_RAILS];
  int ontime_value[NUM_RAILS];
  int passed;
  int failed;
  int cycle;
  int log_fd;
  string stim_path;
  string expect_path;
  string log_path;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("MISMATCH @%0d %s", cycle, message);
    end
  endfunction

  // Files
  task automatic load_files();
    int fd;
    int count;
    string line;
    event_t item;
    expect_t entry;
    error_t error_entry;
    int rail;
    int value;

    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          item.cycle,
          item.kind,
          item.rail,
          item.value[0],
          item.value[1],
          item.value[2],
          item.value[3],
          item.value[4],
          item.value[5],
          item.value[6],
          item.value[7]
      );
      if (count == 11) events.push_back(item);
    end
    $fclose(fd);

    fd = $fopen(expect_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", expect_path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.substr(0, 6) == "overrun") begin
        count = $sscanf(line, "overrun %d %d", rail, value);
        if (count != 2) $fatal(1, "unparsed line %s", line);
        expected_overrun[rail] = value;
      end else if (line.substr(0, 4) == "error") begin
        count = $sscanf(line, "error %d %d %d", rail, error_entry.cycle, error_entry.error);
        if (count != 3) $fatal(1, "unparsed line %s", line);
        expected_error[rail].push_back(error_entry);
      end else begin
        count = $sscanf(line, "%d %d %d %d %d", rail, entry.cycle, entry.duty, entry.ontime,
                        entry.trace);
        if (count != 5) $fatal(1, "unparsed line %s", line);
        expected[rail].push_back(entry);
      end
    end
    $fclose(fd);
  endtask

  function automatic void reset_inputs();
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_cfg[r] = '0;
      rail_cfg[r].period = PERIOD_W'(PERIOD_RESET);
      rail_cfg[r].duty_max = 16'hE000;
      rail_cfg[r].ov_code = 12'hFFF;
      rail_cfg[r].min_on = 8'd16;
      rail_cfg[r].min_off = 8'd16;
      rail_cfg[r].dead_time = 6'd8;
      rail_cfg[r].skip_threshold = 8'd4;
      rail_cfg[r].phase_min = 4'd1;
      rail_cfg[r].phase_max = 4'd12;
      rail_cfg[r].debounce = 8'd4;
      rail_cfg[r].wake_time = 8'd4;
      rail_cfg[r].vgain = 16'h4000;
      rail_state[r] = RAIL_OFF;
      prot_state[r] = PROT_NORMAL;
      target[r] = '0;
      vsample[r] = '0;
      rail_current[r] = '0;
      rail_valley[r] = 1'b0;
      drive_count[r] = COUNT_W'(MAX_PHASES);
      coef[r] = '0;
    end
    commit = '0;
    boundary = '0;
    vsample_valid = '0;
    rail_current_valid = '0;
  endfunction

  // Drive one event in the present cycle
  function automatic void apply(input event_t item);
    int r;
    r = item.rail;
    case (item.kind)
      EV_CFG: begin
        rail_cfg[r].period = PERIOD_W'(item.value[0]);
        rail_cfg[r].duty_min = DUTY_W'(item.value[1]);
        rail_cfg[r].duty_max = DUTY_W'(item.value[2]);
        rail_cfg[r].boost_enable = item.value[3][0];
        rail_cfg[r].boost_threshold = BOOST_THR_W'(item.value[4]);
        rail_cfg[r].boost_shift = BOOST_SHIFT_W'(item.value[5]);
        rail_cfg[r].droop = DROOP_W'(item.value[6]);
        rail_cfg[r].bank_select = item.value[7][0];
      end
      EV_COMMIT: commit[r] = 1'b1;
      EV_COEF: coef[r][item.value[0]][item.value[1]] = COEF_W'(item.value[2]);
      EV_STATE: rail_state[r] = rail_state_e'(item.value[0]);
      EV_PROT: prot_state[r] = prot_state_e'(item.value[0]);
      EV_TARGET: target[r] = VCODE_W'(item.value[0]);
      EV_DRIVE: drive_count[r] = COUNT_W'(item.value[0]);
      EV_FEEDFORWARD: rail_cfg[r].vin_gain = VIN_GAIN_W'(item.value[0]);
      EV_VTARGET: rail_cfg[r].vtarget = VCODE_W'(item.value[0]);
      EV_BOUNDARY: boundary[r] = 1'b1;
      EV_CURRENT: begin
        rail_current_valid[r] = 1'b1;
        rail_current[r] = RAIL_CUR_W'(item.value[0]);
        rail_valley[r] = item.value[1][0];
      end
      EV_SAMPLE: begin
        vsample_valid[r] = 1'b1;
        vsample[r] = VCODE_W'(item.value[0]);
      end
      EV_CHECK_ONTIME: begin
        check(
            int'(ontime[r]) == item.value[0], $sformatf(
            "rail %0d on-time after a period commit %0d, expected %0d", r, ontime[r], item.value[0]
            ));
      end
      EV_CHECK_SWAP: begin
        check(swap_done[r] == item.value[0][0], $sformatf(
              "rail %0d swap done %0b, expected %0b", r, swap_done[r], item.value[0][0]));
        check(bank_in_use[r][item.value[1]] == item.value[2][0], $sformatf(
              "rail %0d bank %0d in use %0b, expected %0b",
              r,
              item.value[1],
              bank_in_use[r][item.value[1]],
              item.value[2][0]
              ));
      end
      default: ;
    endcase
  endfunction

  // Outputs of the present cycle
  function automatic void observe();
    expect_t entry;
    error_t error_entry;
    int latency;
    for (int r = 0; r < NUM_RAILS; r++) begin
      // Raw error in the cycle after the hand-over
      if (error_valid[r]) begin
        if (expected_error[r].size() == 0) begin
          check(1'b0, $sformatf("rail %0d error %0d with none expected", r, error[r]));
        end else begin
          error_entry = expected_error[r].pop_front();
          check(cycle == error_entry.cycle + 1 && int'($signed(error[r])) == error_entry.error,
                $sformatf(
                "rail %0d error %0d, expected %0d in cycle %0d for the sample at %0d",
                r,
                $signed(
                    error[r]
                ),
                error_entry.error,
                error_entry.cycle + 1,
                error_entry.cycle
                ));
        end
      end
      while (expected_error[r].size() != 0 && cycle > expected_error[r][0].cycle + 1) begin
        error_entry = expected_error[r].pop_front();
        check(1'b0, $sformatf("rail %0d no error strobe for the sample at %0d", r, error_entry.cycle
              ));
      end

      if (ontime_due[r] >= 0) begin
        if (int'(ontime[r]) == ontime_value[r]) begin
          check(1'b1, "");
          ontime_due[r] = -1;
        end else if (cycle >= ontime_due[r]) begin
          check(1'b0, $sformatf("rail %0d on-time %0d, expected %0d", r, ontime[r], ontime_value[r]
                ));
          ontime_due[r] = -1;
        end
      end
      if (duty_valid[r]) begin
        if (r == 0 && log_fd != 0) $fdisplay(log_fd, "%0d %0d", cycle, duty[r]);
        if (expected[r].size() == 0) begin
          check(1'b0, $sformatf("rail %0d duty %0d with none expected", r, duty[r]));
        end else begin
          entry   = expected[r].pop_front();
          latency = cycle - entry.cycle + SENSE_CYCLES;
          check(int'(duty[r]) == entry.duty, $sformatf(
                "rail %0d duty %0d, expected %0d for the sample at %0d",
                r,
                duty[r],
                entry.duty,
                entry.cycle
                ));
          check(latency <= LATENCY_LIMIT && latency > SENSE_CYCLES, $sformatf(
                "rail %0d latency %0d for the sample at %0d", r, latency, entry.cycle));
          check(cycle == entry.trace, $sformatf(
                "rail %0d duty for the sample at %0d in cycle %0d, expected %0d",
                r,
                entry.cycle,
                cycle,
                entry.trace
                ));
          ontime_due[r]   = cycle + ONTIME_WINDOW;
          ontime_value[r] = entry.ontime;
        end
      end
      while (expected[r].size() != 0 &&
             cycle - expected[r][0].cycle + SENSE_CYCLES > LATENCY_LIMIT) begin
        entry = expected[r].pop_front();
        check(1'b0, $sformatf(
              "rail %0d no duty for the sample at %0d (expected %0d)", r, entry.cycle, entry.duty));
      end
    end
  endfunction

  initial begin
    int next;
    int last;
    passed = 0;
    failed = 0;
    log_fd = 0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      ontime_due[r] = -1;
      expected_overrun[r] = 0;
    end
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "+stim= missing");
    if (!$value$plusargs("expect=%s", expect_path)) $fatal(1, "+expect= missing");
    if ($value$plusargs("log=%s", log_path)) log_fd = $fopen(log_path, "w");
    load_files();
    last = events[events.size()-1].cycle;

    reset_inputs();
    i_rst_n = 1'b0;
    repeat (5) @(negedge i_clk);
    i_rst_n = 1'b1;

    next = 0;
    for (cycle = 0; cycle <= last; cycle++) begin
      @(negedge i_clk);
      commit = '0;
      boundary = '0;
      vsample_valid = '0;
      rail_current_valid = '0;
      observe();
      while (next < events.size() && events[next].cycle == cycle) begin
        apply(events[next]);
        next++;
      end
    end

    for (int r = 0; r < NUM_RAILS; r++) begin
      check(expected[r].size() == 0, $sformatf(
            "rail %0d %0d duties never came", r, expected[r].size()));
      check(expected_error[r].size() == 0, $sformatf(
            "rail %0d %0d error strobes never came", r, expected_error[r].size()));
      check(int'(overrun_count[r]) == expected_overrun[r], $sformatf(
            "rail %0d overrun count %0d, expected %0d", r, overrun_count[r], expected_overrun[r]));
    end
    if (log_fd != 0) $fclose(log_fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "nvr_comp unit test failed");
    $finish;
  end

endmodule
