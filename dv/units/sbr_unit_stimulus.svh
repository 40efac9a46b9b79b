// Clock and files of the stimulus-file harnesses, included in the module body

logic   clk;
string  stim_name;
string  out_name;
string  keyword;
integer stim;
integer out;

initial clk = 1'b0;
always #1 clk = ~clk;

task automatic open_files();
  if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim=<file>");
  if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out=<file>");
  stim = $fopen(stim_name, "r");
  out  = $fopen(out_name, "w");
  if (stim == 0 || out == 0) $fatal(1, "cannot open the stimulus or output file");
endtask

function automatic bit next_keyword();
  return $fscanf(stim, "%s", keyword) == 1;
endfunction

// Clock in the last cycle line, then stop
task automatic close_files();
  @(negedge clk);
  $fclose(stim);
  $fclose(out);
  $finish;
endtask
