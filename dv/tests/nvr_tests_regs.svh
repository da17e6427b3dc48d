// Register, refused-access and reset tests

typedef struct {
  logic [11:0] addr;
  string name;
  string access;
  logic [31:0] reset;
  logic [31:0] mask;
} reg_entry_t;

reg_entry_t reg_list[$];

function automatic void add_reg(input logic [11:0] addr, input string name, input string access,
                                input logic [31:0] reset, input logic [31:0] mask);
  reg_entry_t entry;
  entry.addr = addr;
  entry.name = name;
  entry.access = access;
  entry.reset = reset;
  entry.mask = mask;
  reg_list.push_back(entry);
endfunction

// Every register of the build with its reset value and writable bits
function automatic void build_reg_list();
  reg_list.delete();
  add_reg(REG_ID, "ID", "RO", ID_VALUE, 0);
  add_reg(REG_BUILD, "BUILD", "RO", {VERSION_VALUE, 8'(NUM_PHASES), 8'(NUM_RAILS)}, 0);
  add_reg(REG_IRQ_STATUS, "IRQ_STATUS", "W1C", 0, 0);
  add_reg(REG_IRQ_MASK, "IRQ_MASK", "RW", 0, 32'h0000_0FFF);
  add_reg(REG_PHASE_ASSIGN, "PHASE_ASSIGN", "RW", (1 << NUM_PHASES) - 1, (1 << NUM_PHASES) - 1);
  add_reg(REG_PHASE_RAIL, "PHASE_RAIL", NUM_RAILS > 1 ? "RW" : "RO", 0, NUM_RAILS > 1 ? (1 << NUM_PHASES) - 1 : 0);
  add_reg(REG_PHASE_ISO, "PHASE_ISO", "W1C", 0, 0);
  add_reg(REG_IADC_CFG, "IADC_CFG", "RW", RST_IADC_CFG, 32'h0000_FF0F);
  add_reg(REG_DEAD_CFG, "DEAD_CFG", "RW", 0, 32'h00FF_03FF);
  add_reg(REG_FAULT_LOG, "FAULT_LOG", "RO", 0, 0);
  add_reg(REG_FAULT_LOG_STATUS, "FAULT_LOG_STATUS", "W1C", 0, 0);
  add_reg(REG_TIME, "TIME", "TIME", 0, 0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    add_reg(rail_reg(r, RREG_CTRL), "CTRL", "CTRL", 0, 32'h0000_0002);
    add_reg(rail_reg(r, RREG_STATUS), "STATUS", "RO", r == 0 ? {4'h0, 4'(NUM_PHASES), 4'(NUM_PHASES), 20'h00600} : 32'h0000_0600, 0);
    add_reg(rail_reg(r, RREG_PERIOD), "PERIOD", "PERIOD", PERIOD_RESET, 32'h0000_07FF);
    add_reg(rail_reg(r, RREG_VTARGET), "VTARGET", "RW", 0, 32'h0000_0FFF);
    add_reg(rail_reg(r, RREG_SLEW), "SLEW", "RW", 0, 32'h0000_FFFF);
    add_reg(rail_reg(r, RREG_DROOP), "DROOP", "RW", 0, 32'h0000_FFFF);
    add_reg(rail_reg(r, RREG_DUTY_LIMIT), "DUTY_LIMIT", "RW", RST_DUTY_LIMIT, 32'hFFFF_FFFF);
    add_reg(rail_reg(r, RREG_BOOST), "BOOST", "RW", 0, 32'h010F_0FFF);
    add_reg(rail_reg(r, RREG_OV), "OV", "RW", RST_OV, 32'h0FFF_0FFF);
    add_reg(rail_reg(r, RREG_UV), "UV", "RW", 0, 32'h00FF_0FFF);
    add_reg(rail_reg(r, RREG_PWM_TIMING), "PWM_TIMING", "RW", RST_PWM_TIMING, 32'hFF3F_FFFF);
    add_reg(rail_reg(r, RREG_PWM_MODE), "PWM_MODE", "RW", 0, 32'h0000_0001);
    add_reg(rail_reg(r, RREG_PHASE_CTRL), "PHASE_CTRL", "RW", RST_PHASE_CTRL, 32'h01FF_FFFF);
    add_reg(rail_reg(r, RREG_PHASE_LEVEL), "PHASE_LEVEL", "RW", 0, 32'hFFFF_FFFF);
    add_reg(rail_reg(r, RREG_SHARE), "SHARE", "RW", 0, 32'h3FFF_FFFF);
    add_reg(rail_reg(r, RREG_BANK), "BANK", "RW", 0, 32'h0000_0001);
    add_reg(rail_reg(r, RREG_VTRIM), "VTRIM", "RW", RST_VTRIM, 32'hFFFF_0FFF);
    add_reg(rail_reg(r, RREG_VADC_TIMEOUT), "VADC_TIMEOUT", "RW", RST_VADC_TIMEOUT, 32'h0000_0FFF);
    add_reg(rail_reg(r, RREG_HICCUP), "HICCUP", "RW", RST_HICCUP, 32'h000F_FFFF);
    add_reg(rail_reg(r, RREG_TELEM_CFG), "TELEM_CFG", "RW", RST_TELEM_CFG, 32'h0000_000F);
    add_reg(rail_reg(r, RREG_TELEM_V), "TELEM_V", "RO", 0, 0);
    add_reg(rail_reg(r, RREG_TELEM_I), "TELEM_I", "RO", 0, 0);
    add_reg(rail_reg(r, RREG_SLEW_VALUE), "SLEW_VALUE", "RO", 0, 0);
    add_reg(rail_reg(r, RREG_OVERRUN), "OVERRUN", "RO", 0, 0);
    add_reg(rail_reg(r, RREG_FAULT_STATUS), "FAULT_STATUS", "RO", 0, 0);
    add_reg(rail_reg(r, RREG_WINDOW), "WINDOW", "RO", 32'h0000_0FFF, 0);
    add_reg(rail_reg(r, RREG_FAST_ADD), "FAST_ADD", "RW", 0, 32'h00FF_0FFF);
    add_reg(rail_reg(r, RREG_FEEDFORWARD), "FEEDFORWARD", "RW", 0, 32'h0000_FFFF);
    for (int k = 0; k < NUM_COEFS; k++) begin
      add_reg(coef_reg(r, 0, k), "COEF0", "ACTIVE", 0, 32'h00FF_FFFF);
      add_reg(coef_reg(r, 1, k), "COEF1", "COEF", 0, 32'h00FF_FFFF);
    end
  end
  for (int p = 0; p < NUM_PHASES; p++) begin
    add_reg(phase_reg(p, PREG_ITRIM), "ITRIM", "RW", RST_ITRIM, 32'hFFFF_03FF);
    add_reg(phase_reg(p, PREG_OC_LIMIT), "OC_LIMIT", "RW", RST_OC_LIMIT, 32'h0000_03FF);
    add_reg(phase_reg(p, PREG_WEIGHT), "WEIGHT", "RW", RST_WEIGHT, 32'h0000_FFFF);
    add_reg(phase_reg(p, PREG_STATUS), "PH_STATUS", "RO", 0, 0);
    add_reg(phase_reg(p, PREG_CURRENT), "CURRENT", "RO", 0, 0);
    add_reg(phase_reg(p, PREG_OC_COUNT), "OC_COUNT", "RO", 0, 0);
    add_reg(phase_reg(p, PREG_TRIM), "TRIM", "RO", 0, 0);
  end
endfunction

task automatic read_refused(input logic [11:0] addr);
  logic [31:0] data;
  logic err;
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  check(err, $sformatf("read of unmapped 0x%03h gave no PSLVERR", addr));
  check(data == 0, $sformatf("refused read of 0x%03h returned 0x%08h", addr, data));
endtask

task automatic test_register_reset_values();
  logic [31:0] data;
  apply_reset();
  build_reg_list();
  foreach (reg_list[k]) begin
    if (reg_list[k].access == "TIME") continue;
    rd(reg_list[k].addr, data);
    check(data == reg_list[k].reset,
          $sformatf("%s at 0x%03h reset 0x%08h, expected 0x%08h", reg_list[k].name, reg_list[k].addr, data,
                    reg_list[k].reset));
  end

  // The cycle counter runs
  rd(REG_TIME, data);
  begin
    logic [31:0] later;
    cycles(100);
    rd(REG_TIME, later);
    check(later - data >= 100 && later - data < 110, $sformatf("TIME moved by %0d over about 103 cycles", later - data));
  end
endtask

task automatic test_register_access_types();
  logic [31:0] data;
  logic [31:0] rdata;
  logic err;
  apply_reset();
  build_reg_list();
  foreach (reg_list[k]) begin
    reg_entry_t entry;
    entry = reg_list[k];
    case (entry.access)
      "RW", "COEF": begin
        wr(entry.addr, 32'hFFFF_FFFF);
        if (entry.addr >= RAIL_BASE && entry.addr < COEF_BASE) commit((entry.addr - RAIL_BASE) / RAIL_STRIDE);
        rd(entry.addr, data);
        if (entry.access == "COEF") check(data == 32'hFFFF_FFFF, $sformatf("%s 0x%03h read 0x%08h after all ones", entry.name, entry.addr, data));
        else check(data == entry.mask, $sformatf("%s 0x%03h read 0x%08h after all ones, expected 0x%08h", entry.name, entry.addr, data, entry.mask));

        // Byte strobes, one byte at a time
        wr(entry.addr, 32'h0000_0000);
        wr(entry.addr, 32'h5A5A_5A5A, 4'b0100);
        if (entry.addr >= RAIL_BASE && entry.addr < COEF_BASE) commit((entry.addr - RAIL_BASE) / RAIL_STRIDE);
        rd(entry.addr, data);
        if (entry.access == "COEF") check(data == 32'h005A_0000, $sformatf("%s 0x%03h strobed byte read 0x%08h", entry.name, entry.addr, data));
        else check(data == (32'h005A_0000 & entry.mask), $sformatf("%s 0x%03h strobed byte read 0x%08h", entry.name, entry.addr, data));
        wr(entry.addr, entry.reset);
        if (entry.addr >= RAIL_BASE && entry.addr < COEF_BASE) commit((entry.addr - RAIL_BASE) / RAIL_STRIDE);
      end
      "PERIOD": begin
        wr(entry.addr, 1500);
        commit((entry.addr - RAIL_BASE) / RAIL_STRIDE);
        rd_expect(entry.addr, 1500);
        wr(entry.addr, 300);
        commit((entry.addr - RAIL_BASE) / RAIL_STRIDE);
        rd_expect(entry.addr, 300);
        wr_refused(entry.addr, 299);
        wr_refused(entry.addr, 1501);
        wr_refused(entry.addr, 0);
        rd_expect(entry.addr, 300);
        wr(entry.addr, entry.reset);
        commit((entry.addr - RAIL_BASE) / RAIL_STRIDE);
      end
      "RO", "TIME": begin
        rd(entry.addr, data);
        wr_refused(entry.addr, ~data);
        if (entry.access == "RO" && entry.addr != REG_FAULT_LOG) rd_expect(entry.addr, data);
      end
      "CTRL": begin
        wr(entry.addr, 32'h0000_0002);
        rd_expect(entry.addr, 32'h0000_0002);
        wr(entry.addr, 32'h0000_0000);
        rd_expect(entry.addr, 0);
      end
      "ACTIVE": begin
        wr_refused(entry.addr, 32'h0012_3456);
        rd_expect(entry.addr, 0);
      end
      "W1C": begin
        wr(entry.addr, 32'hFFFF_FFFF);
        rd_expect(entry.addr, 0);
      end
      default: ;
    endcase
  end

  // Coefficients read back sign-extended
  wr(coef_reg(0, 1, 3), 32'h0080_0001);
  rd_expect(coef_reg(0, 1, 3), 32'hFF80_0001);
  wr(coef_reg(0, 1, 3), 32'h007F_FFFF);
  rd_expect(coef_reg(0, 1, 3), 32'h007F_FFFF);

  // Command bits read as zero
  wr(rail_reg(0, RREG_CTRL), 1 << CTRL_FAULT_CLEAR_BIT);
  rd_expect(rail_reg(0, RREG_CTRL), 0);
endtask

task automatic test_refused_accesses();
  logic [31:0] data;
  apply_reset();

  // Unmapped addresses
  read_refused(12'h030);
  read_refused(12'h0FC);
  read_refused(rail_reg(0, 8'h70));
  read_refused(rail_reg(0, 8'hFC));
  read_refused(coef_reg(0, 0, 7));
  read_refused(coef_reg(0, 1, 15));
  read_refused(phase_reg(0, 5'h1C));
  read_refused(12'h7FC);
  read_refused(12'hFFC);
  read_refused(rail_reg(NUM_RAILS, RREG_CTRL));
  read_refused(coef_reg(NUM_RAILS, 1, 0));
  read_refused(phase_reg(NUM_PHASES, PREG_ITRIM));
  wr_refused(12'h030, 32'h1);
  wr_refused(rail_reg(NUM_RAILS, RREG_VTARGET), 32'h1);
  wr_refused(phase_reg(NUM_PHASES, PREG_WEIGHT), 32'h1);

  // A refused write has no effect on the legal fields of its word
  wr_refused(rail_reg(0, RREG_PERIOD), 32'h0000_0001);
  commit(0);
  rd_expect(rail_reg(0, RREG_PERIOD), PERIOD_RESET);

  // Enable with no healthy phase assigned to the rail
  if (NUM_RAILS > 1) begin
    wr_refused(rail_reg(1, RREG_CTRL), 1);
    rd_expect(rail_reg(1, RREG_STATUS), 0, 32'h7);
  end
  wr(REG_PHASE_ASSIGN, 0);
  wr_refused(rail_reg(0, RREG_CTRL), 1);
  rd_expect(rail_reg(0, RREG_CTRL), 0);

  // Rail on: map moves and shadow writes during a commit
  setup_phases();
  setup_default_map();
  setup_rail(0);
  if (NUM_RAILS > 1) setup_rail(1);
  enable_rail(0);
  cycles(200);
  wr_refused(REG_PHASE_ASSIGN, 0);
  if (NUM_RAILS > 1) begin
    logic [NUM_PHASES-1:0] moved;
    moved = map_rail;
    moved[0] = 1'b1;
    wr_refused(REG_PHASE_RAIL, 32'(moved));
    moved = map_rail;
    moved[NUM_PHASES - 1] = 1'b0;
    wr_refused(REG_PHASE_RAIL, 32'(moved));
    rd_expect(REG_PHASE_RAIL, 32'(map_rail));
    // Moving a phase between two rails that are both off is legal only while both are off
  end

  wait_grid(0, 100);
  wr(rail_reg(0, RREG_SLEW), 4000);
  wr(rail_reg(0, RREG_BANK), 0);
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);
  rd_expect(rail_reg(0, RREG_STATUS), 1 << STATUS_COMMIT_PENDING_BIT, 1 << STATUS_COMMIT_PENDING_BIT);
  wr_refused(rail_reg(0, RREG_VTARGET), 1500);
  wr_refused(rail_reg(0, RREG_BANK), 0);
  wr_refused(coef_reg(0, 0, 0), 1);
  wr_refused(coef_reg(0, 1, 0), 1);
  rd_expect(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);
  wait_status(0, STATUS_COMMIT_PENDING_BIT, 1, 0, 2000, "commit done");
  wr(rail_reg(0, RREG_VTARGET), 1600);
  rd_expect(rail_reg(0, RREG_VTARGET), 1600);

  // Active bank of a running rail, and the old bank once the swap is done
  wr_refused(coef_reg(0, 0, 2), 5);
  wait_status(0, STATUS_SWAP_DONE_BIT, 1, 1, 2000, "swap done");
  wr(coef_reg(0, 1, 2), coef_set[2]);
  wr_refused(coef_reg(0, 0, 2), 5);
  cycles(1000);
endtask

// Reset alone and in the middle of traffic, then an access in the first cycle after it

task automatic first_access_after_reset(input logic [11:0] addr, input logic [31:0] expected);
  rst_n <= 1'b0;
  psel <= 1'b0;
  penable <= 1'b0;
  cycles(4);
  psel <= 1'b1;
  pwrite <= 1'b0;
  paddr <= addr;
  @(posedge clk);
  mirror_reset();
  rst_n <= 1'b1;
  penable <= 1'b1;
  @(posedge clk);
  check(!pready, "PREADY in the first access cycle after reset");
  @(posedge clk);
  check(pready, "no PREADY for the first access after reset");
  check(!pslverr, "PSLVERR on the first access after reset");
  check(prdata == expected, $sformatf("first read after reset gave 0x%08h, expected 0x%08h", prdata, expected));
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
endtask

task automatic first_write_after_reset();
  rst_n <= 1'b0;
  cycles(4);
  psel <= 1'b1;
  pwrite <= 1'b1;
  paddr <= REG_IRQ_MASK;
  pwdata <= 32'h0000_0A5A;
  pstrb <= 4'hF;
  @(posedge clk);
  mirror_reset();
  rst_n <= 1'b1;
  penable <= 1'b1;
  @(posedge clk);
  @(posedge clk);
  check(pready && !pslverr, "first write after reset did not complete cleanly");
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
  rd_expect(REG_IRQ_MASK, 32'h0000_0A5A);
  wr(REG_IRQ_MASK, 0);
endtask

task automatic running_rails();
  u_plant.discharge();
  setup_phases();
  setup_default_map();
  setup_rail(0);
  if (NUM_RAILS > 1) setup_rail(1);
  u_plant.set_load(0, 20.0, 0.0);
  enable_rail(0);
  if (NUM_RAILS > 1) enable_rail(1);
  wait_state(0, RAIL_RUN);
  cycles(3000);
endtask

task automatic expect_clean_after_reset();
  rd_expect(REG_IRQ_STATUS, 0);
  rd_expect(REG_FAULT_LOG_STATUS, 0);
  rd_expect(REG_PHASE_ISO, 0);
  rd_expect(rail_reg(0, RREG_STATUS), {4'h0, 4'(NUM_PHASES), 4'(NUM_PHASES), 20'h00600});
  rd_expect(rail_reg(0, RREG_VTARGET), 0);
  rd_expect(rail_reg(0, RREG_SLEW_VALUE), 0);
  check(stage_en == '0, "stage enables high after reset");
endtask

task automatic test_reset_alone();
  apply_reset();
  first_access_after_reset(REG_ID, ID_VALUE);
  first_write_after_reset();
  expect_clean_after_reset();
  cycles(100);
  check(vadc_start == '0 && pwm_high == '0 && pwm_low == '0, "outputs active after reset with rails off");
endtask

task automatic test_reset_mid_traffic();
  apply_reset();

  // Mid-pulse
  running_rails();
  wait (pwm_high[0]);
  cycles(3);
  first_access_after_reset(REG_ID, ID_VALUE);
  expect_clean_after_reset();

  // Mid-APB, reset in the access phase of a write
  running_rails();
  psel <= 1'b1;
  pwrite <= 1'b1;
  paddr <= rail_reg(0, RREG_VTARGET);
  pwdata <= 32'd1700;
  pstrb <= 4'hF;
  @(posedge clk);
  penable <= 1'b1;
  rst_n <= 1'b0;
  @(posedge clk);
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
  first_access_after_reset(rail_reg(0, RREG_VTARGET), 0);

  // Mid-commit, request pending when reset comes
  running_rails();
  wait_grid(0, 50);
  wr(rail_reg(0, RREG_VTARGET), 1650);
  wr(rail_reg(0, RREG_CTRL), (1 << CTRL_COMMIT_BIT) | 1);
  first_access_after_reset(rail_reg(0, RREG_STATUS), {4'h0, 4'(NUM_PHASES), 4'(NUM_PHASES), 20'h00600});
  rd_expect(rail_reg(0, RREG_CTRL), 0);

  // Mid-slew
  running_rails();
  wr(rail_reg(0, RREG_SLEW), 200);
  wr(rail_reg(0, RREG_VTARGET), 1700);
  wr(rail_reg(0, RREG_OV), (1800 << 16) | 1900);
  commit(0);
  cycles(2000);
  rd_expect(rail_reg(0, RREG_STATUS), 0, 1 << STATUS_SLEW_DONE_BIT);
  first_access_after_reset(rail_reg(0, RREG_SLEW_VALUE), 0);
  expect_clean_after_reset();

  // The rail comes up again after the resets
  running_rails();
  settle();
  window(0, 1540, 1660);
  cycles(20000);
  window_off(0);
endtask

// Back-to-back transfers, the setup phase of the next one right after the access phase
task automatic test_apb_back_to_back();
  logic [31:0] data;
  apply_reset();
  apb_back_to_back = 1'b1;
  rd_expect(REG_ID, ID_VALUE);
  rd_expect(REG_BUILD, {VERSION_VALUE, 8'(NUM_PHASES), 8'(NUM_RAILS)});
  wr(REG_IRQ_MASK, 32'h0000_0123);
  wr(rail_reg(0, RREG_SLEW), 32'h0000_1234);
  rd_expect(REG_IRQ_MASK, 32'h0000_0123);
  wr(coef_reg(0, 1, 0), 32'h0000_0042);
  rd_expect(coef_reg(0, 1, 0), 32'h0000_0042);
  wr(phase_reg(0, PREG_WEIGHT), 32'h0000_2000);
  wr(phase_reg(1, PREG_WEIGHT), 32'h0000_3000);
  rd_expect(phase_reg(0, PREG_WEIGHT), 32'h0000_2000);
  rd_expect(phase_reg(1, PREG_WEIGHT), 32'h0000_3000);
  apb_back_to_back = 1'b0;
endtask
