// Clock gate, the ASAP7 integrated gate cell in synthesis
module sbr_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    output logic o_clk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (1'b0),
      .GCLK(o_clk)
  );
`else
  // The model samples the enable on the falling edge instead of through a
  // latch. It matches the cell for every enable that settles in the first half
  // of the cycle, and it keeps latches out of the elaborated design.
  logic enable_r;

  always_ff @(negedge i_clk) begin
    enable_r <= i_enable;
  end

  assign o_clk = i_clk && enable_r;
`endif

endmodule
