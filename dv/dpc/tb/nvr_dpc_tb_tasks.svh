// Register mirror, APB master and common tasks, included in nvr_dpc_tb

string test_name;

function automatic void check(input logic condition, input string message);
  if (!condition) begin
    errors++;
    if (errors <= 40) $display("ERROR %s: %s (cycle %0d)", test_name, message, cycle);
  end
endfunction

task automatic cycles(input int count);
  repeat (count) @(posedge clk);
endtask

// Test threads resume at a rising edge or, after a transfer, at a falling edge. Stimulus set at a
// rising edge is driven in the cycle that edge starts.
task automatic align();
  if (!clk) @(posedge clk);
endtask

// Returns at the edge that starts the cycle, so values set now are driven in that cycle
task automatic at_cycle(input longint target);
  while (cycle < target) @(posedge clk);
  check(cycle == target && clk, $sformatf("cycle %0d asked for when already past it", target));
endtask

// Register map

typedef enum int {
  KIND_NONE,
  KIND_RO,
  KIND_SETTING,
  KIND_RW,
  KIND_W1C,
  KIND_RC,
  KIND_COMMAND
} reg_kind_t;

typedef struct {
  reg_kind_t kind;
  logic [31:0] reset;
  logic [31:0] mask;
  string name;
} reg_info_t;

// A write to LOWEST, which is cleared by its read, is taken as a write to a read-only register
localparam logic LOWEST_WRITE_REFUSED = 1'b1;

function automatic reg_info_t make_info(input reg_kind_t kind, input logic [31:0] reset, input logic [31:0] mask,
                                        input string name);
  reg_info_t info;
  info.kind = kind;
  info.reset = reset;
  info.mask = mask;
  info.name = name;
  return info;
endfunction

function automatic reg_info_t reg_info(input logic [11:0] addr);
  int index;
  if (addr[1:0] != 2'b00) return make_info(KIND_NONE, 0, 0, "unaligned");

  // Domain blocks
  if (addr >= DOMAIN_BASE && addr < SENSOR_CFG_BASE) begin
    int domain;
    domain = int'(addr - DOMAIN_BASE) / DOMAIN_STRIDE;
    if (domain >= NUM_DOMAINS) return make_info(KIND_NONE, 0, 0, "domain");
    case (6'(int'(addr - DOMAIN_BASE) % DOMAIN_STRIDE))
      DREG_SW_RATIO: return make_info(KIND_SETTING, 65536, 32'h1FFFF, "SW_RATIO");
      DREG_LEVELS: return make_info(KIND_SETTING, 32'h40000, 32'hFFFFF, "LEVELS");
      DREG_EMERG_RATIO: return make_info(KIND_SETTING, 16384, 32'h1FFFF, "EMERG_RATIO");
      DREG_WARN_RATIO: return make_info(KIND_SETTING, 49152, 32'h1FFFF, "WARN_RATIO");
      DREG_HOLD: return make_info(KIND_SETTING, 256, 32'hFFFF, "HOLD");
      DREG_LEAKAGE: return make_info(KIND_SETTING, 0, 32'hFFFF_FFFF, "LEAKAGE");
      DREG_RATIO: return make_info(KIND_RO, 65536, 0, "RATIO");
      DREG_STATUS: return make_info(KIND_RO, 0, 0, "DSTATUS");
      DREG_EMERG_EVENTS: return make_info(KIND_RO, 0, 0, "EMERG_EVENTS");
      DREG_WARN_EVENTS: return make_info(KIND_RO, 0, 0, "WARN_EVENTS");
      DREG_EDGES_LO: return make_info(KIND_RO, 0, 0, "EDGES_LO");
      DREG_EDGES_HI: return make_info(KIND_RO, 0, 0, "EDGES_HI");
      default: return make_info(KIND_NONE, 0, 0, "domain gap");
    endcase
  end

  // Sensor and event blocks
  if (addr >= SENSOR_CFG_BASE && addr < LOWEST_BASE) begin
    index = int'(addr - SENSOR_CFG_BASE) / 4;
    if (index < NUM_SENSORS) return make_info(KIND_SETTING, 0, 32'h1FF, "SENSOR_CFG");
    return make_info(KIND_NONE, 0, 0, "sensor");
  end
  if (addr >= LOWEST_BASE && addr < WEIGHT_BASE) begin
    index = int'(addr - LOWEST_BASE) / 4;
    if (index < NUM_SENSORS) return make_info(KIND_RC, 255, 0, "LOWEST");
    return make_info(KIND_NONE, 0, 0, "lowest");
  end
  if (addr >= WEIGHT_BASE) begin
    index = int'(addr - WEIGHT_BASE) / 4;
    if (index < NUM_DOMAINS * MAX_EVENTS && index % MAX_EVENTS < NUM_EVENTS)
      return make_info(KIND_SETTING, 0, 32'hFFFF, "WEIGHT");
    return make_info(KIND_NONE, 0, 0, "weight");
  end

  // Global registers
  if (addr >= REG_ICC_MAX && addr < REG_ICC_MAX + 16) begin
    if (int'(addr - REG_ICC_MAX) / 4 < NUM_RAILS) return make_info(KIND_SETTING, 32'hFFF, 32'hFFF, "ICC_MAX");
    return make_info(KIND_NONE, 0, 0, "rail");
  end
  case (addr)
    REG_ID: return make_info(KIND_RO, DPC_ID, 0, "ID");
    REG_CONFIG: return make_info(KIND_RO, build_config(), 0, "CONFIG");
    REG_CTRL: return make_info(KIND_SETTING, 32'h2, 32'h1FF, "CTRL");
    REG_COMMIT: return make_info(KIND_COMMAND, 0, 0, "COMMIT");
    REG_STATUS: return make_info(KIND_W1C, 0, 32'h3FF, "STATUS");
    REG_IRQ_MASK: return make_info(KIND_RW, 0, 32'h3FF, "IRQ_MASK");
    REG_WINDOW: return make_info(KIND_SETTING, 4096, 32'hFFFF, "WINDOW");
    REG_RAMP_STEP: return make_info(KIND_SETTING, 1024, 32'h1FFFF, "RAMP_STEP");
    REG_RAMP_INTERVAL: return make_info(KIND_SETTING, 64, 32'hFFFF, "RAMP_INTERVAL");
    REG_THROTTLE_RATIO: return make_info(KIND_SETTING, 32768, 32'h1FFFF, "THROTTLE_RATIO");
    REG_PEAK_RATIO: return make_info(KIND_SETTING, 32768, 32'h1FFFF, "PEAK_RATIO");
    REG_SAFE_RATIO: return make_info(KIND_SETTING, 16384, 32'h1FFFF, "SAFE_RATIO");
    REG_RATIO_MIN: return make_info(KIND_SETTING, 1024, 32'h1FFFF, "RATIO_MIN");
    REG_PL1: return make_info(KIND_SETTING, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "PL1");
    REG_PL2: return make_info(KIND_SETTING, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "PL2");
    REG_TAU: return make_info(KIND_SETTING, 32'h208, 32'hF0F, "TAU");
    REG_PI_GAIN: return make_info(KIND_SETTING, 0, 32'hFFFF_FFFF, "PI_GAIN");
    REG_PI_SHIFT: return make_info(KIND_SETTING, 16, 32'h1F, "PI_SHIFT");
    REG_PEAK_ENERGY: return make_info(KIND_SETTING, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "PEAK_ENERGY");
    REG_PEAK_HOLD: return make_info(KIND_SETTING, 4, 32'hFFFF, "PEAK_HOLD");
    REG_TELEM_SCALE: return make_info(KIND_SETTING, 256, 32'hFFFF, "TELEM_SCALE");
    REG_TELEM_TIMEOUT: return make_info(KIND_SETTING, 4, 32'hFF, "TELEM_TIMEOUT");
    REG_SENSOR_TIMEOUT: return make_info(KIND_SETTING, 64, 32'hFFFF, "SENSOR_TIMEOUT");
    REG_SENSOR_LOST: return make_info(KIND_W1C, 0, 32'((64'd1 << NUM_SENSORS) - 1), "SENSOR_LOST");
    REG_THROTTLE_COUNT: return make_info(KIND_RO, 0, 0, "THROTTLE_COUNT");
    REG_TELEM_DROPPED: return make_info(KIND_RO, 0, 0, "TELEM_DROPPED");
    REG_ENERGY_EST_LO: return make_info(KIND_RO, 0, 0, "ENERGY_EST_LO");
    REG_ENERGY_EST_HI: return make_info(KIND_RO, 0, 0, "ENERGY_EST_HI");
    REG_ENERGY_MEAS_LO: return make_info(KIND_RO, 0, 0, "ENERGY_MEAS_LO");
    REG_ENERGY_MEAS_HI: return make_info(KIND_RO, 0, 0, "ENERGY_MEAS_HI");
    REG_WINDOW_COUNT_LO: return make_info(KIND_RO, 0, 0, "WINDOW_COUNT_LO");
    REG_WINDOW_COUNT_HI: return make_info(KIND_RO, 0, 0, "WINDOW_COUNT_HI");
    REG_CAP_RATIO: return make_info(KIND_RO, 65536, 0, "CAP_RATIO");
    REG_AVG1: return make_info(KIND_RO, 0, 0, "AVG1");
    REG_AVG2: return make_info(KIND_RO, 0, 0, "AVG2");
    REG_MARGIN1: return make_info(KIND_RO, 0, 0, "MARGIN1");
    REG_MARGIN2: return make_info(KIND_RO, 0, 0, "MARGIN2");
    REG_WINDOW_EST: return make_info(KIND_RO, 0, 0, "WINDOW_EST");
    REG_WINDOW_MEAS: return make_info(KIND_RO, 0, 0, "WINDOW_MEAS");
    default: return make_info(KIND_NONE, 0, 0, "global gap");
  endcase
endfunction

function automatic logic [31:0] build_config();
  return {12'h0, 4'(NUM_RAILS), 8'(NUM_EVENTS), 4'(SENSORS_PER_DOMAIN), 4'(NUM_DOMAINS)};
endfunction

function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
  logic [31:0] mask;
  for (int k = 0; k < 4; k++) mask[8*k+:8] = {8{strb[k]}};
  return mask;
endfunction

// Register mirror. Settings have a shadow and an active copy. A commit moves them at once while
// the DPC is disabled and at a window end, which the window tracker below finds, while it runs.
localparam int WORDS = 1024;
logic [31:0] shadow[WORDS];
logic [31:0] active[WORDS];
logic is_setting[WORDS];
logic commit_open = 1'b0;
longint commit_cycle = -1;
longint apply_cycle = -1;
longint commits_applied = 0;

// Window tracker: timer of the current cycle, -1 while the DPC is disabled
int window_timer = -1;
longint timer_cycle = -1;
int window_length = 4096;
logic window_end_q = 1'b0;
longint window_ends = 0;
longint last_window_end = -1;
longint publish_due[$];

// Reset as sampled in the cycle before each edge
logic rst_q = 1'b0;
logic reset_edge = 1'b1;
longint last_reset_edge = -1;

function automatic void mirror_reset();
  for (int k = 0; k < WORDS; k++) begin
    reg_info_t info;
    info = reg_info(12'(4 * k));
    shadow[k] = info.reset;
    active[k] = info.reset;
    is_setting[k] = info.kind == KIND_SETTING;
  end
  commit_open = 1'b0;
  commit_cycle = -1;
  apply_cycle = -1;
  window_timer = -1;
  window_end_q = 1'b0;
  publish_due.delete();
endfunction

initial mirror_reset();

function automatic logic [31:0] active_reg(input logic [11:0] addr);
  return active[addr[11:2]];
endfunction

function automatic logic [31:0] shadow_reg(input logic [11:0] addr);
  return shadow[addr[11:2]];
endfunction

function automatic logic dpc_enabled();
  return active[REG_CTRL[11:2]][CTRL_EN];
endfunction

function automatic void apply_shadow();
  for (int k = 0; k < WORDS; k++) if (is_setting[k]) active[k] = shadow[k];
  commits_applied++;
endfunction

always @(negedge clk) rst_q = rst_n;

// State of the cycle that this edge starts
always @(posedge clk) begin
  reset_edge = !rst_q;
  if (reset_edge) begin
    mirror_reset();
    last_reset_edge = cycle;
  end else begin
    logic was_enabled;
    was_enabled = window_timer >= 0;

    // A commit pending in the last cycle of a window moves at its end
    if (window_end_q && commit_open && commit_cycle < cycle - 1) begin
      apply_shadow();
      commit_open = 1'b0;
    end
    if (apply_cycle == cycle) begin
      apply_shadow();
      apply_cycle = -1;
    end

    // Results of an enabled window end are due 128 cycles after it
    if (window_end_q && dpc_enabled()) publish_due.push_back(cycle - 1 + 129);

    if (!dpc_enabled()) begin
      window_timer = -1;
    end else if (!was_enabled || window_end_q) begin
      window_timer = 0;
      window_length = int'(active_reg(REG_WINDOW) & 32'hFFFF);
    end else begin
      window_timer++;
    end
    window_end_q = window_timer >= 0 && window_timer == window_length - 1;
    timer_cycle = cycle;
    if (window_end_q) begin
      window_ends++;
      last_window_end = cycle;
    end
  end
end

// Last cycle of the window that holds the given cycle, while the length stays as it is
function automatic longint window_end_from(input longint from);
  longint end_cycle;
  if (window_timer < 0) return -1;
  end_cycle = timer_cycle + (window_length - 1 - window_timer);
  while (end_cycle < from) end_cycle += window_length;
  return end_cycle;
endfunction

// Expected refusal and read value, decided from the state in the first access cycle
function automatic logic expect_refusal(input logic write, input logic [11:0] addr, input logic [31:0] data,
                                        input logic [3:0] strb, input logic pending);
  reg_info_t info;
  info = reg_info(addr);
  if (info.kind == KIND_NONE) return 1'b1;
  if (!write) return 1'b0;
  case (info.kind)
    KIND_RO: return 1'b1;
    KIND_RC: return LOWEST_WRITE_REFUSED;
    KIND_SETTING: begin
      logic [31:0] merged;
      if (pending) return 1'b1;
      merged = (shadow_reg(addr) & ~strobe_mask(strb)) | (data & strobe_mask(strb));
      if (addr == REG_WINDOW && (merged & 32'hFFFF) < WINDOW_MIN) return 1'b1;
      return 1'b0;
    end
    default: return 1'b0;
  endcase
endfunction

function automatic logic read_known(input logic [11:0] addr, output logic [31:0] value);
  reg_info_t info;
  info = reg_info(addr);
  value = 0;
  case (info.kind)
    KIND_NONE: return 1'b1;
    KIND_SETTING, KIND_RW: begin
      value = shadow_reg(addr) & info.mask;
      return 1'b1;
    end
    KIND_COMMAND: return 1'b1;
    default: begin
      value = info.reset;
      return addr == REG_ID || addr == REG_CONFIG;
    end
  endcase
endfunction

// Accepted writes into the mirror, in the write's second access cycle
function automatic void mirror_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
  reg_info_t info;
  logic [31:0] mask;
  info = reg_info(addr);
  mask = strobe_mask(strb) & info.mask;
  if (info.kind == KIND_SETTING || info.kind == KIND_RW) shadow[addr[11:2]] = (shadow_reg(addr) & ~mask) | (data & mask);
  if (info.kind == KIND_RW) active[addr[11:2]] = shadow_reg(addr);
  if (addr == REG_COMMIT && strb[0] && data[0]) begin
    if (!dpc_enabled()) begin
      apply_cycle = cycle + 1;
    end else if (!commit_open) begin
      commit_open = 1'b1;
      commit_cycle = cycle;
    end
  end
endfunction

// APB4 master. One process drives the bus 1 ps after each edge and samples the slave at the
// falling edge, so the test thread never races the DUT.
logic apb_request = 1'b0;
logic apb_predict = 1'b1;
event apb_finished;
logic apb_req_write;
logic [11:0] apb_req_addr;
logic [31:0] apb_req_data;
logic [3:0] apb_req_strb;
logic [31:0] apb_rsp_data;
logic apb_rsp_err;
logic apb_rsp_aborted;
longint apb_rsp_first;
longint apb_rsp_cycle;
int apb_transfers = 0;
int unsigned apb_stream = 32'h1234_5678;

task automatic apb_drive();
  longint first;
  logic restarted;
  logic pending;
  logic expected_err;
  logic [31:0] expected_data;
  logic known;

  psel = 1'b1;
  penable = 1'b0;
  pwrite = apb_req_write;
  paddr = apb_req_addr;
  pwdata = apb_req_write ? apb_req_data : 32'(next_random(apb_stream));

  // Read strobes and the protection bits are ignored, so they are random
  pstrb = apb_req_write ? apb_req_strb : 4'(next_random(apb_stream));
  pprot = 3'(next_random(apb_stream));
  @(posedge clk);
  #1;
  penable = 1'b1;

  // An access phase that is still waiting when reset ends starts again in the first cycle after it
  first = cycle;
  restarted = 1'b0;
  forever begin
    @(negedge clk);
    if (!rst_n) begin
      restarted = 1'b1;
      continue;
    end
    if (restarted) begin
      first = cycle;
      restarted = 1'b0;
    end
    if (cycle == first) begin
      pending = commit_open;
      expected_err = expect_refusal(apb_req_write, apb_req_addr, apb_req_data, apb_req_strb, pending);
      known = !apb_req_write && read_known(apb_req_addr, expected_data);
      if (expected_err) expected_data = 0;
      check(!pready, $sformatf("PREADY high in the first access cycle of a transfer to 0x%03h", apb_req_addr));
    end else if (pready || cycle - first > 16) begin
      break;
    end
  end
  apb_rsp_first = first;
  apb_rsp_cycle = cycle;
  apb_rsp_data = prdata;
  apb_rsp_err = pslverr;
  apb_rsp_aborted = !pready;
  apb_transfers++;
  check(pready && cycle - first == 1, $sformatf("transfer to 0x%03h: PREADY %0d after %0d cycles", apb_req_addr,
                                                pready, cycle - first));
  if (apb_req_write) check(prdata == 0, $sformatf("PRDATA 0x%08h in the response to a write", prdata));
  if (apb_predict && pready) begin
    check(apb_rsp_err == expected_err,
          $sformatf("%s 0x%03h (%s) %s, expected %s", apb_req_write ? "write to" : "read of", apb_req_addr,
                    reg_info(apb_req_addr).name, apb_rsp_err ? "refused" : "accepted",
                    expected_err ? "PSLVERR" : "no error"));
    if (!apb_req_write && (known || expected_err))
      check(apb_rsp_data == expected_data,
            $sformatf("read of 0x%03h (%s) gave 0x%08h, expected 0x%08h", apb_req_addr,
                      reg_info(apb_req_addr).name, apb_rsp_data, expected_data));
  end
  if (apb_req_write && pready && !apb_rsp_err) mirror_write(apb_req_addr, apb_req_data, apb_req_strb);
  -> apb_finished;
endtask

initial begin
  forever begin
    @(posedge clk);
    #1;
    while (apb_request) begin
      apb_request = 1'b0;
      apb_drive();
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  end
end

// Returns in the transfer's second access cycle. A request made in cycle c puts the setup phase
// in cycle c and the first access cycle in c + 1.
task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
  apb_req_write = write;
  apb_req_addr = addr;
  apb_req_data = data;
  apb_req_strb = strb;
  apb_request = 1'b1;
  @(apb_finished);
  rdata = apb_rsp_data;
  err = apb_rsp_err;
endtask

task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
  logic [31:0] rdata;
  logic err;
  apb_transfer(1'b1, addr, data, strb, rdata, err);
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  logic err;
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, err);
endtask

task automatic reg_read_check(input logic [11:0] addr, input logic [31:0] expected,
                              input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
  logic [31:0] data;
  reg_read(addr, data);
  check((data & mask) == (expected & mask),
        $sformatf("%sread of 0x%03h (%s) gave 0x%08h, expected 0x%08h under mask 0x%08h",
                  what == "" ? "" : {what, ": "}, addr, reg_info(addr).name, data, expected, mask));
endtask

// Transfers whose outcome is checked against the caller's expectation alone
task automatic reg_write_expect(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                                input logic refused);
  logic [31:0] rdata;
  logic err;
  apb_transfer(1'b1, addr, data, strb, rdata, err);
  check(err == refused, $sformatf("write of 0x%08h to 0x%03h with strobes %b: PSLVERR %0d, expected %0d", data, addr,
                                  strb, err, refused));
endtask

task automatic reg_read_expect_refused(input logic [11:0] addr);
  logic [31:0] rdata;
  logic err;
  apb_transfer(1'b0, addr, 32'h0, 4'h0, rdata, err);
  check(err && rdata == 0, $sformatf("read of 0x%03h: PSLVERR %0d data 0x%08h, expected a refusal with zero", addr,
                                     err, rdata));
endtask

// Reads whose first access cycle is the given cycle
task automatic reg_read_at(input longint first_access, input logic [11:0] addr, output logic [31:0] data);
  at_cycle(first_access - 1);
  reg_read(addr, data);
  check(apb_rsp_first == first_access, $sformatf("read of 0x%03h started in cycle %0d, wanted %0d", addr,
                                                 apb_rsp_first, first_access));
endtask

task automatic reg_write_at(input longint second_access, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
  at_cycle(second_access - 2);
  reg_write(addr, data, strb);
  check(apb_rsp_cycle == second_access, $sformatf("write to 0x%03h ended in cycle %0d, wanted %0d", addr,
                                                  apb_rsp_cycle, second_access));
endtask

// 64-bit counter read as the pair, low word first
task automatic read_pair(input logic [11:0] low_addr, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(low_addr, low);
  reg_read(low_addr + 12'h4, high);
  value = {high, low};
endtask

// Reset and set-up

task automatic apply_reset(input int length = 4);
  @(posedge clk);
  rst_n <= 1'b0;
  cycles(length);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic commit();
  reg_write(REG_COMMIT, 1);
endtask

// Commit and wait until the mirror has moved the settings, then confirm it with STATUS
task automatic commit_and_wait(input int limit = 140000);
  longint start;
  logic [31:0] status;
  commit();
  start = cycle;
  while ((commit_open || apply_cycle >= cycle) && cycle - start < limit) @(posedge clk);
  check(!commit_open, "commit still pending");
  reg_read(REG_STATUS, status);
  check(!status[ST_COMMIT_PENDING], "STATUS.COMMIT_PENDING set after the commit moved");
endtask

task automatic enable_dpc(input logic [CTRL_W-1:0] bits = CTRL_W'(1 << CTRL_DROOP_EN));
  reg_write(REG_CTRL, 32'(bits) | 1);
  commit_and_wait();
endtask

task automatic set_levels(input int domain, input int emerg, input int warn, input int count);
  reg_write(domain_reg(domain, DREG_LEVELS), (count << 16) | (warn << 8) | emerg);
endtask

task automatic wait_publish(input int limit = 200000);
  int waited;
  waited = 0;
  @(negedge clk);
  while (!trace_window_valid && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  check(trace_window_valid, "no window published");
endtask

// Default PI gains and time constants from the design script's file, lines of a name and a value
int pi_kp = 0;
int pi_ki = 0;
int pi_shift = 16;
int pi_tau = 32'h208;
logic pi_loaded = 1'b0;

// Windows in one time constant of the PL1 average
function automatic int pl1_time_constant();
  return 1 << (pi_tau & 32'hF);
endfunction

task automatic load_pi_gains();
  string path;
  string line;
  string name;
  int fd;
  int value;
  int found;
  if (!$value$plusargs("PI_GAINS=%s", path)) begin
    check(0, "no PI gain file given with +PI_GAINS");
    return;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    check(0, $sformatf("cannot open %s", path));
    return;
  end
  found = 0;
  while (!$feof(fd)) begin
    if ($fgets(line, fd) == 0) break;
    if (line.len() == 0 || line[0] == "#") continue;
    for (int k = 0; k < line.len(); k++) if (line[k] == "=" || line[k] == ":") line[k] = " ";
    if ($sscanf(line, "%s %d", name, value) != 2) continue;
    name = name.tolower();
    if (name == "kp") begin
      pi_kp = value;
      found++;
    end else if (name == "ki") begin
      pi_ki = value;
      found++;
    end else if (name == "pi_shift" || name == "shift") begin
      pi_shift = value;
      found++;
    end else if (name == "tau") begin
      pi_tau = value;
      found++;
    end
  end
  $fclose(fd);
  check(found == 4, $sformatf("%s gives %0d of KP, KI, PI_SHIFT and TAU", path, found));
  pi_loaded = found == 4;
  $display("PI gains KP %0d KI %0d shift %0d, TAU 0x%03h (K1 %0d, K2 %0d)", pi_kp, pi_ki, pi_shift, pi_tau,
           pi_tau & 32'hF, (pi_tau >> 8) & 32'hF);
endtask

// Recorded domain 0 stimulus: sensor codes by cycle and events by enabled edge

task automatic write_recording(input string path);
  int fd;
  fd = $fopen(path, "w");
  if (fd == 0) begin
    check(0, $sformatf("cannot write %s", path));
    return;
  end
  foreach (u_sensors.recorded[k])
    $fdisplay(fd, "code %0d %0d %0d %0d", u_sensors.recorded[k].cycle, u_sensors.recorded[k].sensor,
              u_sensors.recorded[k].valid, u_sensors.recorded[k].code);
  foreach (u_load.recorded[k]) $fdisplay(fd, "event %0d %0h", k, u_load.recorded[k]);
  $fclose(fd);
  $display("recorded %0d code changes and %0d domain-0 edges to %s", u_sensors.recorded.size(),
           u_load.recorded.size(), path);
endtask

task automatic read_recording(input string path);
  int fd;
  string line;
  string kind;
  longint when;
  int sensor;
  int valid;
  int code;
  logic [31:0] bits;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    check(0, $sformatf("cannot read %s", path));
    return;
  end
  while (!$feof(fd)) begin
    if ($fgets(line, fd) == 0) break;
    if ($sscanf(line, "%s", kind) != 1) continue;
    if (kind == "code" && $sscanf(line, "code %d %d %d %d", when, sensor, valid, code) == 4)
      u_sensors.add_replay(when, sensor, valid[0], code);
    else if (kind == "event" && $sscanf(line, "event %d %h", when, bits) == 2)
      u_load.add_replay(NUM_EVENTS'(bits));
  end
  $fclose(fd);
  check(u_sensors.replayed.size() > 0 && u_load.replayed.size() > 0, $sformatf("%s holds no stimulus", path));
  u_sensors.replay_on = 1'b1;
  u_load.replay_on = 1'b1;
endtask

// The trace runs on a little, past the last window's publish, so the model sees its results
task automatic finish_test(input int tail = 200);
  int total;
  cycles(tail);
  total = errors + monitor_errors;
  monitor_summary();
  @(posedge clk);
  #2;
  u_trace.close();
  if (total == 0) $display("TEST %s PASSED", test_name);
  else $display("TEST %s FAILED with %0d errors", test_name, total);
  $finish;
endtask
