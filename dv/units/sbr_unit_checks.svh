// Clock, reset, error count and verdict of the self-checking unit benches.
// The including module sets ERROR_LIMIT.

logic clk = 1'b0;
logic rst_n = 1'b0;
int   errors = 0;

always #5 clk = !clk;

task automatic fail(input string text);
  errors++;
  $display("TB ERROR at %0t: %s", $time, text);
  if (errors > ERROR_LIMIT) $fatal(1, "TB FAIL too many errors");
endtask

// Drive and sample one time unit after a rising edge, so the design and the
// clocked processes of the bench see stable values at every edge
task automatic step();
  @(posedge clk);
  #1;
endtask

task automatic finish_run();
  if (errors == 0) $display("TB PASS");
  else $display("TB FAIL %0d errors", errors);
  $finish;
endtask
