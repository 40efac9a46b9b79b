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

  // Checks
  // The checks run only with the model, from the first falling edge, before
  // which the sampled enable is undefined. An enable that moved while the
  // clock was low would reach the cell's latch but not the model, so it is
  // flagged.
  logic checks_armed;
  logic enable_at_rise;

  initial checks_armed = 1'b0;

  always @(negedge i_clk) checks_armed <= 1'b1;

  always @(posedge i_clk) enable_at_rise <= i_enable;

  a_enable_settled :
  assert property (@(posedge i_clk) disable iff (!checks_armed) i_enable == enable_r)
  else $error("sbr_clock_gate: enable changed while the clock was low");

  a_rise_enabled :
  assert property (@(posedge o_clk) disable iff (!checks_armed) i_enable)
  else $error("sbr_clock_gate: gated clock rose with the enable low");

  a_pulse_enabled :
  assert property (@(negedge i_clk) disable iff (!checks_armed) o_clk == enable_at_rise)
  else $error("sbr_clock_gate: gated clock high phase differs from the enable at its edge");
`endif

endmodule
