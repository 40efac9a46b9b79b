// Clock for proofs with gated clocks, one edge every solver step
module sbr_formal_clock (
    output reg o_clk
);
  initial o_clk = 1'b1;
  always @($global_clock) o_clk <= !o_clk;
endmodule
