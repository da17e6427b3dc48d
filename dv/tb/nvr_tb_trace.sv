// Transaction trace for the reference model
module nvr_tb_trace
  import nvr_pkg::*;
#(
  parameter int NUM_RAILS = 2,
  parameter int NUM_PHASES = 12
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_psel,
  input  logic                                   i_penable,
  input  logic                                   i_pwrite,
  input  logic [11:0]                            i_paddr,
  input  logic [31:0]                            i_pwdata,
  input  logic [3:0]                             i_pstrb,
  input  logic                                   i_pready,
  input  logic                                   i_pslverr,
  input  logic [31:0]                            i_prdata,
  input  logic [NUM_RAILS-1:0]                   i_vadc_start,
  input  logic [NUM_RAILS-1:0]                   i_vadc_valid,
  input  logic [NUM_RAILS-1:0][VCODE_W-1:0]      i_vadc_data,
  input  logic [NUM_RAILS-1:0]                   i_vsample_valid,
  input  logic [NUM_RAILS-1:0][VCODE_W-1:0]      i_vsample,
  input  logic [NUM_RAILS-1:0][VCODE_W-1:0]      i_target,
  input  logic [NUM_RAILS-1:0]                   i_rail_current_valid,
  input  logic [NUM_RAILS-1:0][RAIL_CUR_W-1:0]   i_rail_current,
  input  logic [NUM_RAILS-1:0]                   i_duty_valid,
  input  logic [NUM_RAILS-1:0][DUTY_W-1:0]       i_duty,
  input  logic [NUM_RAILS-1:0]                   i_commit,
  input  logic [NUM_RAILS-1:0][2:0]              i_rail_state,
  input  logic [NUM_RAILS-1:0][COUNT_W-1:0]      i_active_count,
  input  logic [NUM_PHASES-1:0]                  i_iadc_valid,
  input  logic [NUM_PHASES-1:0][ICODE_W-1:0]     i_iadc_data,
  input  logic [NUM_PHASES-1:0]                  i_pwm_high,
  input  logic [NUM_PHASES-1:0]                  i_pwm_low,
  input  logic [NUM_PHASES-1:0]                  i_stage_en,
  input  logic [NUM_PHASES-1:0]                  i_stage_fault
);

  int fd = 0;
  longint cycle = 0;
  logic in_reset = 1'b1;
  logic [NUM_RAILS-1:0][2:0] state_q;
  logic [NUM_RAILS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_PHASES-1:0] high_q;
  logic [NUM_PHASES-1:0] low_q;
  logic [NUM_PHASES-1:0] enable_q;
  logic [NUM_PHASES-1:0] fault_q;

  initial begin
    string path;
    if ($value$plusargs("TRACE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $display("ERROR trace: cannot open %s", path);
    end
  end

  task automatic close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (!in_reset && fd != 0) $fdisplay(fd, "X %0d", cycle);
      in_reset = 1'b1;
      cycle = 0;
      state_q = '0;
      count_q = '0;
      high_q = '0;
      low_q = '0;
      enable_q = '0;
      fault_q = '0;
    end else begin
      in_reset = 1'b0;
      if (fd != 0) begin

        // APB completions
        if (i_psel && i_penable && i_pready) begin
          if (i_pwrite)
            $fdisplay(fd, "W %0d 0x%03h 0x%08h %0d %0d", cycle, i_paddr, i_pwdata, i_pstrb, i_pslverr);
          else
            $fdisplay(fd, "R %0d 0x%03h 0x%08h %0d", cycle, i_paddr, i_prdata, i_pslverr);
        end

        // Rail events
        for (int r = 0; r < NUM_RAILS; r++) begin
          if (i_vadc_start[r]) $fdisplay(fd, "Q %0d %0d", cycle, r);
          if (i_vadc_valid[r]) $fdisplay(fd, "V %0d %0d %0d", cycle, r, i_vadc_data[r]);
          if (i_vsample_valid[r]) $fdisplay(fd, "E %0d %0d %0d %0d", cycle, r, i_vsample[r], i_target[r]);
          if (i_rail_current_valid[r]) begin
            logic signed [RAIL_CUR_W-1:0] current;
            current = i_rail_current[r];
            $fdisplay(fd, "I %0d %0d %0d", cycle, r, current);
          end
          if (i_duty_valid[r]) $fdisplay(fd, "D %0d %0d %0d", cycle, r, i_duty[r]);
          if (i_commit[r]) $fdisplay(fd, "C %0d %0d", cycle, r);
          if (i_rail_state[r] != state_q[r]) $fdisplay(fd, "S %0d %0d %0d", cycle, r, i_rail_state[r]);
          if (i_active_count[r] != count_q[r]) $fdisplay(fd, "N %0d %0d %0d", cycle, r, i_active_count[r]);
        end

        // Phase events
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (i_pwm_high[p] != high_q[p] || i_pwm_low[p] != low_q[p] || i_stage_en[p] != enable_q[p])
            $fdisplay(fd, "P %0d %0d %0d %0d %0d", cycle, p, i_pwm_high[p], i_pwm_low[p], i_stage_en[p]);
          if (i_stage_fault[p] != fault_q[p]) $fdisplay(fd, "G %0d %0d %0d", cycle, p, i_stage_fault[p]);
          if (i_iadc_valid[p]) $fdisplay(fd, "A %0d %0d %0d", cycle, p, i_iadc_data[p]);
        end
      end
      state_q = i_rail_state;
      count_q = i_active_count;
      high_q = i_pwm_high;
      low_q = i_pwm_low;
      enable_q = i_stage_en;
      fault_q = i_stage_fault;
      cycle++;
    end
  end

endmodule
