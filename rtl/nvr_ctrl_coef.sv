// Two coefficient banks of one rail, written through APB and guarded against banks in use
module nvr_ctrl_coef
  import nvr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // First access cycle
    input  logic       i_check,
    input  logic       i_check_bank,
    input  logic       i_active_select,
    input  logic       i_swap_pending,
    input  logic [1:0] i_bank_in_use,
    input  logic       i_swap_done,
    output logic       o_refuse,

    // Reads in the first access cycle, writes in the second
    input  logic                  i_peek,
    input  logic                  i_write,
    input  logic                  i_bank,
    input  logic [           3:0] i_index,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic [           3:0] i_strb,
    output logic [APB_DATA_W-1:0] o_rdata,

    output coef_bank_t [1:0] o_coef
);

  localparam int BYTES = COEF_W / 8;

  coef_bank_t [1:0] coef_r;
  coef_t            current;

  // Both banks are closed from a commit request until the swap is done
  assign o_refuse = i_check
      && ((i_check_bank == i_active_select) || i_bank_in_use[i_check_bank]
          || i_swap_pending || !i_swap_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r <= '0;
    end else if (i_write) begin
      for (int b = 0; b < BYTES; b++) begin
        if (i_strb[b]) begin
          coef_r[i_bank][i_index[2:0]][b*8+:8] <= i_wdata[b*8+:8];
        end
      end
    end
  end

  assign current = coef_r[i_bank][i_index[2:0]];
  assign o_rdata = i_peek ? APB_DATA_W'(current) : '0;
  assign o_coef  = coef_r;

`ifndef SYNTHESIS
  a_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_peek || i_write) |-> (i_index < 4'(NUM_COEFS)));

  // The active bank is never written
  a_active_bank_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> (i_bank != i_active_select));

  a_banks_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_write
  ) |-> (coef_r == $past(
      coef_r
  )));
`endif

endmodule
