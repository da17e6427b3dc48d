// APB4 slave of the DPC with one wait state.
// The first access cycle decodes the address, decides every refusal and registers the read word,
// so o_prdata, o_pready and o_pslverr come straight from flops. An accepted write leaves here as a
// one-cycle strobe in the second access cycle with its registered address, data and byte mask.
module nvr_dpc_ctrl_apb
  import nvr_dpc_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter int SENSORS_PER_DOMAIN = 4,
    parameter int NUM_EVENTS = 8,
    parameter int NUM_RAILS = 2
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

    // First access cycle
    input  logic                                      i_commit_pending,
    input  logic                                      i_window_low,
    input  logic [                    APB_DATA_W-1:0] i_rdata,
    output logic                                      o_peek,
    output logic [NUM_DOMAINS*SENSORS_PER_DOMAIN-1:0] o_lowest_read,

    // Second access cycle
    output logic                  o_write,
    output logic [APB_ADDR_W-1:0] o_addr,
    output logic [APB_DATA_W-1:0] o_wdata,
    output logic [APB_DATA_W-1:0] o_wmask
);

  localparam int NUM_SENSORS = NUM_DOMAINS * SENSORS_PER_DOMAIN;

  // Address layout
  localparam int PAGE_W = 4;
  localparam int TABLE_W = 5;
  localparam int INDEX_W = 5;
  localparam int DOMAIN_INDEX_W = 2;
  localparam int DOMAIN_OFFSET_W = 6;
  localparam logic [PAGE_W-1:0] PAGE_GLOBAL = PAGE_W'(0);
  localparam logic [PAGE_W-1:0] PAGE_DOMAIN = PAGE_W'(DOMAIN_BASE >> 8);
  localparam logic [TABLE_W-1:0] TABLE_SENSOR_CFG = TABLE_W'(SENSOR_CFG_BASE >> 7);
  localparam logic [TABLE_W-1:0] TABLE_LOWEST = TABLE_W'(LOWEST_BASE >> 7);
  localparam logic [TABLE_W-1:0] TABLE_WEIGHT = TABLE_W'(WEIGHT_BASE >> 7);

  logic                       first;
  logic                       aligned;
  logic [         PAGE_W-1:0] page;
  logic [        TABLE_W-1:0] table_select;
  logic [        INDEX_W-1:0] index;
  logic [ DOMAIN_INDEX_W-1:0] domain_index;
  logic [DOMAIN_OFFSET_W-1:0] domain_offset;

  logic                       global_hit;
  logic                       global_fixed;
  logic                       global_setting;
  logic [    NUM_DOMAINS-1:0] domain_hit;
  logic                       domain_fixed;
  logic                       domain_setting;
  logic [    NUM_SENSORS-1:0] sensor_cfg_hit;
  logic [    NUM_SENSORS-1:0] lowest_hit;
  logic                       weight_hit;
  logic                       mapped;
  logic                       read_only;
  logic                       setting;
  logic                       window_hit;
  logic                       refuse;

  logic                       pready_r;
  logic                       pslverr_r;
  logic [     APB_DATA_W-1:0] prdata_r;
  logic                       write_r;
  logic [     APB_ADDR_W-1:0] addr_r;
  logic [     APB_DATA_W-1:0] wdata_r;
  logic [     APB_DATA_W-1:0] wmask_r;

  // First access cycle
  assign first         = i_psel && i_penable && !pready_r;
  assign aligned       = (i_paddr[1:0] == 2'b00);
  assign page          = i_paddr[APB_ADDR_W-1-:PAGE_W];
  assign table_select  = i_paddr[APB_ADDR_W-1-:TABLE_W];
  assign index         = i_paddr[2+:INDEX_W];
  assign domain_index  = i_paddr[DOMAIN_OFFSET_W+:DOMAIN_INDEX_W];
  assign domain_offset = i_paddr[DOMAIN_OFFSET_W-1:0];

  // Global page
  always_comb begin
    global_hit     = 1'b0;
    global_fixed   = 1'b0;
    global_setting = 1'b0;
    if (aligned && (page == PAGE_GLOBAL)) begin
      case (i_paddr) inside
        REG_ID, REG_CONFIG: begin
          global_hit   = 1'b1;
          global_fixed = 1'b1;
        end
        REG_CTRL, [REG_WINDOW : REG_SENSOR_TIMEOUT]: begin
          global_hit     = 1'b1;
          global_setting = 1'b1;
        end
        REG_COMMIT, REG_STATUS, REG_IRQ_MASK, REG_SENSOR_LOST: begin
          global_hit = 1'b1;
        end
        [REG_THROTTLE_COUNT : REG_WINDOW_MEAS]: begin
          global_hit   = 1'b1;
          global_fixed = 1'b1;
        end
        default: ;
      endcase
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (i_paddr == APB_ADDR_W'(REG_ICC_MAX + 4 * r)) begin
          global_hit     = 1'b1;
          global_setting = 1'b1;
        end
      end
    end
  end

  // Domain pages
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      domain_hit[d] = aligned && (page == PAGE_DOMAIN) && (domain_index == DOMAIN_INDEX_W'(d))
          && (domain_offset <= DREG_EDGES_HI);
    end
  end

  assign domain_fixed   = (|domain_hit) && (domain_offset >= DREG_RATIO);
  assign domain_setting = (|domain_hit) && (domain_offset <= DREG_LEAKAGE);

  // Sensor and weight tables
  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      sensor_cfg_hit[s] = aligned && (table_select == TABLE_SENSOR_CFG) && (index == INDEX_W'(s));
      lowest_hit[s] = aligned && (table_select == TABLE_LOWEST) && (index == INDEX_W'(s));
    end
    weight_hit = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (aligned && (table_select == TABLE_WEIGHT)
            && (index == INDEX_W'(d * MAX_EVENTS + e))) begin
          weight_hit = 1'b1;
        end
      end
    end
  end

  // Refusals
  assign mapped = global_hit || (|domain_hit) || (|sensor_cfg_hit) || (|lowest_hit) || weight_hit;
  assign read_only = global_fixed || domain_fixed || (|lowest_hit);
  assign setting = global_setting || domain_setting || (|sensor_cfg_hit) || weight_hit;
  assign window_hit = (i_paddr == REG_WINDOW);
  assign refuse = !mapped || (i_pwrite && (read_only || (setting && i_commit_pending)
      || (window_hit && i_window_low)));

  // Reads with side effects
  assign o_peek = first && !i_pwrite && mapped;
  assign o_lowest_read = (first && !i_pwrite) ? lowest_hit : '0;

  // Access state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
      write_r   <= 1'b0;
    end else begin
      pready_r  <= first;
      pslverr_r <= first && refuse;
      prdata_r  <= o_peek ? i_rdata : '0;
      write_r   <= first && i_pwrite && !refuse;
    end
  end

  // Address and data need no reset, write_r qualifies them
  always_ff @(posedge i_clk) begin
    if (first) begin
      addr_r  <= i_paddr;
      wdata_r <= i_pwdata;
      wmask_r <= {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
    end
  end

  // Second access cycle
  assign o_write   = pready_r && write_r && i_psel && i_penable;
  assign o_addr    = addr_r;
  assign o_wdata   = wdata_r;
  assign o_wmask   = wmask_r;

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

`ifndef SYNTHESIS
  a_ready_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> $past(i_rst_n && first));

  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready && !o_pslverr && (o_prdata == '0));

  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_refused_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> !o_write && (o_prdata == '0));

  a_prdata_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_pready |-> (o_prdata == '0));

  a_write_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |-> o_pready && !o_pslverr);

  a_lowest_read_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_lowest_read));

  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {global_hit, domain_hit, sensor_cfg_hit, lowest_hit, weight_hit}
  ));
`endif

endmodule
