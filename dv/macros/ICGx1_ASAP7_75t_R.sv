// Simulation model of the ASAP7 ICGx1 clock gate cell
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  // The enable is sampled on the falling edge rather than through a latch, to
  // keep latches out of the elaborated design.
  logic enable_r;

  always_ff @(negedge CLK) begin
    enable_r <= ENA || SE;
  end

  assign GCLK = CLK && enable_r;

endmodule
