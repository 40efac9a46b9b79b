// Stimulus-file harness for one SOVA engine
//
// Run with +stim=<file> +out=<file>. The stimulus is read as whitespace
// separated words, one command per cycle:
//
//   step CTX PAIR START CORE LAST BM_0 ... BM_63   one step, bm[s][m] is BM_(4*s+m)
//   idle N                                         N cycles without a step
//   clear                                          one cycle with i_clear high
//   # ...                                          comment to the end of the line
//
// Cycle 0 is the cycle of the first command after reset. Every cycle with
// o_step.valid set writes one line to the output file:
//
//   CYCLE CTX LAST SYMBOL REL_0 REL_1 REL_2 REL_3
//
// all in decimal. After the last command the harness runs DRAIN_CYCLES idle
// cycles so that every step in flight comes out. A failing assertion ends the
// run with a non-zero exit status.
module sbr_sova_engine_tb;

  import sbr_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic clear;
  eng_in_t step;
  eng_out_t result;

  int stim_fd;
  int out_fd;
  int cycle;
  int steps;
  int outputs;

  sbr_sova_engine u_engine (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_clear(clear),
      .i_step (step),
      .o_step (result)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Drive one cycle, then log the outputs of the next one mid-cycle
  task automatic run_cycle(input eng_in_t drive, input logic drive_clear);
    step  = drive;
    clear = drive_clear;
    @(negedge clk);
    cycle++;
    if (result.valid) begin
      $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d", cycle, result.ctx, result.last,
                result.symbol, result.rel[0], result.rel[1], result.rel[2], result.rel[3]);
      outputs++;
    end
  endtask

  task automatic read_int(output int value);
    if ($fscanf(stim_fd, "%d", value) != 1) $fatal(1, "stimulus ends inside a command");
  endtask

  task automatic read_flag(output logic flag);
    int field;
    read_int(field);
    if (field != 0 && field != 1) $fatal(1, "flag %0d is not 0 or 1", field);
    flag = field == 1;
  endtask

  task automatic read_step(output eng_in_t value);
    int field;
    value       = '0;
    value.valid = 1'b1;
    read_flag(value.ctx);
    read_flag(value.pair);
    read_flag(value.start);
    read_flag(value.core);
    read_flag(value.last);
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int m = 0; m < MAX_BRANCHES; m++) begin
        read_int(field);
        if (field < 0 || field >= 2 ** BM_W) $fatal(1, "branch metric %0d out of range", field);
        value.bm[state][m] = BM_W'(unsigned'(field));
      end
    end
  endtask

  initial begin
    string stim_path;
    string out_path;
    string word;
    int count;
    int ch;
    eng_in_t command;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=<file>");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "missing +out=<file>");
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s", stim_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_path);

    // Reset, released at the start of cycle 0
    rst_n = 1'b0;
    clear = 1'b0;
    step  = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    // Commands
    while ($fscanf(
        stim_fd, "%s", word
    ) == 1) begin
      if (word.substr(0, 0) == "#") begin
        do ch = $fgetc(stim_fd); while (ch != int'("\n") && ch != -1);
      end else if (word == "step") begin
        read_step(command);
        steps++;
        run_cycle(command, 1'b0);
      end else if (word == "idle") begin
        read_int(count);
        repeat (count) run_cycle('0, 1'b0);
      end else if (word == "clear") begin
        run_cycle('0, 1'b1);
      end else begin
        $fatal(1, "unknown stimulus command '%s'", word);
      end
    end

    // Drain
    repeat (DRAIN_CYCLES) run_cycle('0, 1'b0);

    $fclose(out_fd);
    $display("sova harness: %0d steps, %0d outputs, %0d cycles", steps, outputs, cycle);
    $finish;
  end

endmodule
