// Clock, reset, error count, watchdog and verdict of the self-checking unit benches.
// The including module sets ERROR_LIMIT and CYCLE_LIMIT.

logic   clk = 1'b0;
logic   rst_n = 1'b0;
int     errors = 0;
longint clock_cycles = 0;

always #5 clk = !clk;

task automatic fail(input string text);
  errors++;
  $display("TB ERROR at %0t: %s", $time, text);
  if (errors > ERROR_LIMIT) $fatal(1, "TB FAIL too many errors");
endtask

// Cycle watchdog
always @(posedge clk) begin
  clock_cycles <= clock_cycles + 1;
  if (clock_cycles == CYCLE_LIMIT) begin
    $fatal(1, "TB FAIL watchdog: no verdict after %0d cycles", clock_cycles);
  end
end

// Drive and sample one time unit after a rising edge, so the design and the
// clocked processes of the bench see stable values at every edge
task automatic step();
  @(posedge clk);
  #1;
endtask

task automatic finish_run();
  if (errors == 0) $display("TB PASS after %0d cycles", clock_cycles);
  else $display("TB FAIL %0d errors after %0d cycles", errors, clock_cycles);
  $finish;
endtask
