// APB4 slave front end with one wait state.
// The first access cycle decodes the address, checks every refusal rule, registers the result
// and captures the read word, so o_prdata, o_pready and o_pslverr all come straight from flops.
// The second cycle raises o_pready with that word and applies an accepted write at its closing
// edge. A read therefore returns the contents as they were in the first access cycle.
module nvr_ctrl_apb
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS  = 2,
    parameter int NUM_PHASES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 port
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic [APB_DATA_W-1:0] o_prdata,

    // First access cycle, combinational
    output logic                  o_check_global,
    output logic [ NUM_RAILS-1:0] o_check_rail,
    output logic [ NUM_RAILS-1:0] o_check_coef,
    input  logic                  i_refuse,
    output logic                  o_peek_global,
    output logic [ NUM_RAILS-1:0] o_peek_rail,
    output logic [ NUM_RAILS-1:0] o_peek_coef,
    output logic [NUM_PHASES-1:0] o_peek_phase,

    // Second access cycle, registered
    output logic                  o_select_global,
    output logic [ NUM_RAILS-1:0] o_select_rail,
    output logic [ NUM_RAILS-1:0] o_select_coef,
    output logic [NUM_PHASES-1:0] o_select_phase,
    output logic [           7:0] o_offset,
    output logic [APB_DATA_W-1:0] o_wdata,
    output logic [           3:0] o_strb,
    output logic                  o_write,
    output logic                  o_read,
    input  logic [APB_DATA_W-1:0] i_rdata
);

  localparam int GLOBAL_WORDS = 12;
  localparam int RAIL_WORDS = 28;
  localparam int PHASE_WORDS = 7;
  localparam int BLOCK_W = 4;
  localparam int PHASE_SEL_W = 6;
  localparam logic [BLOCK_W-1:0] BLOCK_GLOBAL = BLOCK_W'(0);
  localparam logic [BLOCK_W-1:0] BLOCK_RAIL0 = BLOCK_W'(RAIL_BASE >> 8);
  localparam logic [BLOCK_W-1:0] BLOCK_COEF = BLOCK_W'(COEF_BASE >> 8);

  logic                   first;
  logic                   aligned;
  logic [    BLOCK_W-1:0] block;
  logic [            7:0] offset;
  logic                   global_hit;
  logic [  NUM_RAILS-1:0] rail_hit;
  logic [  NUM_RAILS-1:0] coef_hit;
  logic [ NUM_PHASES-1:0] phase_hit;
  logic [PHASE_SEL_W-1:0] phase_index;
  logic [            4:0] phase_offset;
  logic [  NUM_RAILS-1:0] coef_rail;
  logic                   mapped;
  logic                   read_only;
  logic                   refuse;

  logic                   peek;
  logic                   pready_r;
  logic                   pslverr_r;
  logic [ APB_DATA_W-1:0] prdata_r;
  logic                   write_r;
  logic                   select_global_r;
  logic [  NUM_RAILS-1:0] select_rail_r;
  logic [  NUM_RAILS-1:0] select_coef_r;
  logic [ NUM_PHASES-1:0] select_phase_r;
  logic [            7:0] offset_r;
  logic [ APB_DATA_W-1:0] wdata_r;
  logic [            3:0] strb_r;
  logic                   access;

  // First access cycle
  assign first = i_psel && i_penable && !pready_r;
  assign aligned = (i_paddr[1:0] == 2'b00);
  assign block = i_paddr[APB_ADDR_W-1-:BLOCK_W];
  assign offset = i_paddr[7:0];
  assign phase_index = i_paddr[10:5];
  assign phase_offset = i_paddr[4:0];

  // Block decode
  assign global_hit = aligned && (block == BLOCK_GLOBAL) && (offset[7:2] < 6'(GLOBAL_WORDS));

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_hit[r] = aligned && (block == BLOCK_RAIL0 + BLOCK_W'(r))
          && (offset[7:2] < 6'(RAIL_WORDS));
      coef_rail[r] = (i_paddr[7] == 1'(r));
      coef_hit[r] = aligned && (block == BLOCK_COEF) && coef_rail[r]
          && (i_paddr[5:2] < 4'(NUM_COEFS));
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_hit[p] = aligned && i_paddr[11] && (phase_index == PHASE_SEL_W'(p))
          && (phase_offset[4:2] < 3'(PHASE_WORDS));
    end
  end

  assign mapped = global_hit || (|rail_hit) || (|coef_hit) || (|phase_hit);

  // Read-only registers
  always_comb begin
    read_only = 1'b0;
    if (global_hit) begin
      case (i_paddr)
        REG_ID, REG_BUILD, REG_FAULT_LOG, REG_TIME: read_only = 1'b1;
        REG_PHASE_RAIL: read_only = (NUM_RAILS < 2);
        default: read_only = 1'b0;
      endcase
    end
    if (|rail_hit) begin
      case (offset)
        RREG_STATUS, RREG_TELEM_V, RREG_TELEM_I, RREG_SLEW_VALUE, RREG_OVERRUN,
        RREG_FAULT_STATUS, RREG_WINDOW:
        read_only = 1'b1;
        default: ;
      endcase
    end
    if (|phase_hit) begin
      case (phase_offset)
        PREG_STATUS, PREG_CURRENT, PREG_OC_COUNT, PREG_TRIM: read_only = 1'b1;
        default: ;
      endcase
    end
  end

  assign refuse = !mapped || (i_pwrite && (read_only || i_refuse));

  // Unit checks see only mapped writes
  assign o_check_global = first && i_pwrite && global_hit;
  assign o_check_rail = (first && i_pwrite) ? rail_hit : '0;
  assign o_check_coef = (first && i_pwrite) ? coef_hit : '0;

  // Read selects of the first cycle, the block words meet in i_rdata
  assign peek = first && !i_pwrite;
  assign o_peek_global = peek && global_hit;
  assign o_peek_rail = peek ? rail_hit : '0;
  assign o_peek_coef = peek ? coef_hit : '0;
  assign o_peek_phase = peek ? phase_hit : '0;

  // Access state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r <= '0;
      write_r <= 1'b0;
      select_global_r <= 1'b0;
      select_rail_r <= '0;
      select_coef_r <= '0;
      select_phase_r <= '0;
    end else begin
      pready_r  <= first;
      pslverr_r <= first && refuse;
      prdata_r  <= (peek && mapped) ? i_rdata : '0;
      if (first) begin
        write_r <= i_pwrite;
        select_global_r <= global_hit && !refuse;
        select_rail_r <= refuse ? '0 : rail_hit;
        select_coef_r <= refuse ? '0 : coef_hit;
        select_phase_r <= refuse ? '0 : phase_hit;
      end else begin
        select_global_r <= 1'b0;
        select_rail_r   <= '0;
        select_coef_r   <= '0;
        select_phase_r  <= '0;
      end
    end
  end

  // Address and data of the access, no reset needed
  always_ff @(posedge i_clk) begin
    if (first) begin
      offset_r <= offset;
      wdata_r  <= i_pwdata;
      strb_r   <= i_pstrb;
    end
  end

  // Second access cycle
  assign access = pready_r && !pslverr_r && i_psel && i_penable;
  assign o_write = access && write_r;
  assign o_read = access && !write_r;
  assign o_select_global = select_global_r;
  assign o_select_rail = select_rail_r;
  assign o_select_coef = select_coef_r;
  assign o_select_phase = select_phase_r;
  assign o_offset = pready_r ? offset_r : offset;
  assign o_wdata = wdata_r;
  assign o_strb = strb_r;

  assign o_pready = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata = prdata_r;

`ifndef SYNTHESIS
  // The flops hold random values until the first reset edge, so every check of registered
  // state is disabled in reset, and the reset check looks one edge ahead.

  // Ready only in the second access cycle
  a_ready_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> $past(i_rst_n && first));

  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  // No transfer completes in reset
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);

  a_refused_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> !o_write && !o_read && (o_prdata == '0));

  // Read data only with ready, and exactly the word of the first cycle
  a_prdata_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_pready |-> (o_prdata == '0));

  a_prdata_captured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && peek && mapped
  ) |-> o_pready && (o_prdata == $past(
      i_rdata
  )));

  a_peek_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_peek_global, o_peek_rail, o_peek_coef, o_peek_phase}
  ));

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_select_global, o_select_rail, o_select_coef, o_select_phase}
  ));
`endif

endmodule
