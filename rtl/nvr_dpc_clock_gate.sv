// Clock gate of one domain
// Simulation, lint and the elaboration check use a latch and an AND gate. The layout flow defines
// NVR_ASAP7_ICG to map the wrapper to the platform's integrated clock-gate cell, so the gated
// clock gets a real glitch-free gate with known timing. SYNTHESIS cannot select the cell, because
// Yosys read_slang defines it for the elaboration check as well.
module nvr_dpc_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    output logic o_clk
);

`ifdef NVR_ASAP7_ICG
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (1'b0),
      .GCLK(o_clk)
  );
`else
  logic enable_latch;

  // Transparent while the clock is low
  always_latch begin
    if (!i_clk) enable_latch = i_enable;
  end

  assign o_clk = i_clk & enable_latch;
`endif

endmodule
