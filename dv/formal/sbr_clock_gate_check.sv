// Clock gate model state for proofs: after a falling edge the sampled enable
// equals the enable, which the gate's inputs keep stable until the rising edge
module sbr_clock_gate_check (
    input logic i_clk,
    input logic i_enable,
    input logic i_enable_sampled
);

  always_comb begin
    if (!i_clk) assert (i_enable_sampled == i_enable);
  end

endmodule

bind sbr_clock_gate sbr_clock_gate_check u_gate_check (
    .i_clk           (i_clk),
    .i_enable        (i_enable),
    .i_enable_sampled(enable_r)
);
