// Settings and status registers of one phase
module nvr_ctrl_phase
  import nvr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Reads in the first access cycle, writes in the second
    input  logic                  i_peek,
    input  logic                  i_write,
    input  logic [           4:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic [           3:0] i_strb,
    output logic [APB_DATA_W-1:0] o_rdata,

    output phase_cfg_t o_cfg,

    // Phase status
    input logic                          i_avg_valid,
    input logic signed  [     CUR_W-1:0] i_avg,
    input logic signed  [    TRIM_W-1:0] i_share_trim,
    input phase_state_e                  i_state,
    input logic         [           3:0] i_iso_cause,
    input logic         [OC_COUNT_W-1:0] i_oc_count
);

  logic        [   ICODE_W-1:0] ioffset_r;
  logic        [   IGAIN_W-1:0] igain_r;
  logic        [   ICODE_W-1:0] oc_limit_r;
  logic        [  WEIGHT_W-1:0] weight_r;
  logic signed [     CUR_W-1:0] current_r;
  logic        [APB_DATA_W-1:0] word;
  logic        [APB_DATA_W-1:0] mask;
  logic        [APB_DATA_W-1:0] merged;

  // Read mux
  always_comb begin
    word = '0;
    case (i_offset)
      PREG_ITRIM: begin
        word[ITRIM_ZERO_LSB+:ITRIM_ZERO_W] = ioffset_r;
        word[ITRIM_GAIN_LSB+:ITRIM_GAIN_W] = igain_r;
      end
      PREG_OC_LIMIT: word[OC_LIMIT_VALUE_LSB+:OC_LIMIT_VALUE_W] = oc_limit_r;
      PREG_WEIGHT: word[WEIGHT_VALUE_LSB+:WEIGHT_VALUE_W] = weight_r;
      PREG_STATUS: begin
        word[PH_STATUS_STATE_LSB+:PH_STATUS_STATE_W] = i_state;
        word[PH_STATUS_CAUSE_LSB+:PH_STATUS_CAUSE_W] = i_iso_cause;
      end
      PREG_CURRENT: word[CURRENT_VALUE_LSB+:CURRENT_VALUE_W] = current_r;
      PREG_OC_COUNT: word[OC_COUNT_VALUE_LSB+:OC_COUNT_VALUE_W] = i_oc_count;
      PREG_TRIM: word[TRIM_VALUE_LSB+:TRIM_VALUE_W] = i_share_trim;
      default: word = '0;
    endcase
  end

  assign mask   = {{8{i_strb[3]}}, {8{i_strb[2]}}, {8{i_strb[1]}}, {8{i_strb[0]}}};
  assign merged = (i_wdata & mask) | (word & ~mask);

  // Settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ioffset_r <= RST_ITRIM[ITRIM_ZERO_LSB+:ITRIM_ZERO_W];
      igain_r <= RST_ITRIM[ITRIM_GAIN_LSB+:ITRIM_GAIN_W];
      oc_limit_r <= RST_OC_LIMIT[OC_LIMIT_VALUE_LSB+:OC_LIMIT_VALUE_W];
      weight_r <= RST_WEIGHT[WEIGHT_VALUE_LSB+:WEIGHT_VALUE_W];
    end else if (i_write) begin
      case (i_offset)
        PREG_ITRIM: begin
          ioffset_r <= merged[ITRIM_ZERO_LSB+:ITRIM_ZERO_W];
          igain_r   <= merged[ITRIM_GAIN_LSB+:ITRIM_GAIN_W];
        end
        PREG_OC_LIMIT: oc_limit_r <= merged[OC_LIMIT_VALUE_LSB+:OC_LIMIT_VALUE_W];
        PREG_WEIGHT: weight_r <= merged[WEIGHT_VALUE_LSB+:WEIGHT_VALUE_W];
        default: ;
      endcase
    end
  end

  // Latest period average
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= '0;
    end else if (i_avg_valid) begin
      current_r <= i_avg;
    end
  end

  assign o_rdata = i_peek ? word : '0;
  assign o_cfg.ioffset = ioffset_r;
  assign o_cfg.igain = igain_r;
  assign o_cfg.oc_limit = oc_limit_r;
  assign o_cfg.weight = weight_r;

`ifndef SYNTHESIS
  // A read word is taken in a first access cycle, never beside a write
  a_peek_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peek |-> !i_write);
`endif

endmodule
