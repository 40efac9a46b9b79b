// Every variance through the scale unit
//
// Run with +out=<file>. Variances 0 to 65535 enter one a cycle, and each output
// line holds a variance and the scale that came out for it two cycles later.
module sbr_bmu_weight_tb;

  import sbr_pkg::*;
  import sbr_bmu_pkg::*;

  localparam int LATENCY = 2;
  localparam int COUNT = 1 << VAR_W;

  logic clk;
  logic [VAR_W-1:0] variance;
  logic [SCALE_W-1:0] scale;
  int cycle;
  int out_fd;
  string out_name;

  sbr_bmu_weight u_weight (
      .i_clk     (clk),
      .i_variance(variance),
      .o_scale   (scale)
  );

  initial clk = 1'b0;

  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    out_fd = $fopen(out_name, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_name);
    variance = '0;
    for (cycle = 0; cycle < COUNT + LATENCY; cycle++) begin
      @(posedge clk);
      if (cycle >= LATENCY) $fdisplay(out_fd, "%0d %0d", cycle - LATENCY, scale);
      #1 variance = VAR_W'(cycle + 1);
    end
    $fclose(out_fd);
    $display("TB PASS");
    $finish;
  end

endmodule
