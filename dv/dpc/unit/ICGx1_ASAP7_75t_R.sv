// Testbench model of the function of the ASAP7 clock-gate cell, for the clock unit testbench

// Follows the Liberty statetable of ICGx1_ASAP7_75t_R (latch_posedge_precontrol). The internal
// node IQ takes ENA or SE while CLK is low and holds while CLK is high, and GCLK is CLK and IQ.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic iq;

  always_latch begin
    if (!CLK) iq = ENA | SE;
  end

  assign GCLK = CLK & iq;

endmodule
