// Stimulus-file harness for one LLR conversion lane
//
// Run with +stim=<file> +out=<file> +seed=<n>. One command per cycle:
//
//   window CTX SUB TRACK_LOW OUT_TRACKS RSLOT SLOT CORE_FIRST SCALE FIRST CORE_LAST LAST
//   issue CTX SUB TRACK_LOW OUT_TRACKS RSLOT SLOT CORE_FIRST SCALE
//   cycle SV SCTX SERASE SAPR0 SAPR1 EV ECTX ELAST SYMBOL REL0 REL1 REL2 REL3
//   idle N
//
// "window" issues a window with its full step range and also sets the LLR
// scale of SLOT. "issue" is the short form for a stimulus that sends sideband
// for core steps only: the range is taken as CORE_FIRST to the end of the step
// space, and the window's last BMU step as its first. "cycle" drives i_side (SV set) and
// i_engine_out (EV set) for one cycle. Pending words are granted after a
// random delay of 0 to 12 cycles. The output file gets one line per event:
//
//   word CTX RSLOT WORD LAST QUALITY LLR_T0_0 .. LLR_T0_15 LLR_T1_0 .. LLR_T1_15
//   dec SLOT STEP BIT
//   done CTX
//
// LLRs are signed decimal. A failing assertion ends the run with an error.
module sbr_llr_lane_tb;

  import sbr_pkg::*;
  import sbr_llr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 64;

  logic clk;
  logic rst_n;
  logic issue_valid;
  logic issue_ctx;
  win_desc_t issue_desc;
  logic [NUM_SLOTS-1:0][3:0] llr_scale;
  eng_out_t engine_out;
  side_t side;
  logic [NUM_CONTEXTS-1:0] word_valid;
  retire_word_t [NUM_CONTEXTS-1:0] word;
  logic [NUM_CONTEXTS-1:0] word_grant;
  logic [NUM_CONTEXTS-1:0] ctx_done;
  logic dec_valid;
  logic [SLOT_W-1:0] dec_slot;
  logic [STEP_W-1:0] dec_step;
  logic dec_bit;

  int stim_fd;
  int out_fd;
  int seed;
  int wait_cycles[NUM_CONTEXTS];
  logic signed [LLR_W-1:0] llr_value;

  sbr_llr_lane u_lane (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_clear          (1'b0),
      .i_issue_valid    (issue_valid),
      .i_issue_ctx      (issue_ctx),
      .i_issue_desc     (issue_desc),
      .i_llr_scale      (llr_scale),
      .i_engine_out     (engine_out),
      .i_side           (side),
      .o_word_valid     (word_valid),
      .o_word           (word),
      .i_word_grant     (word_grant),
      .o_ctx_done       (ctx_done),
      .o_dec_write_valid(dec_valid),
      .o_dec_write_slot (dec_slot),
      .o_dec_write_step (dec_step),
      .o_dec_write_bit  (dec_bit)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Grants after a random delay
  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      if (!rst_n || !word_valid[ctx] || word_grant[ctx]) begin
        word_grant[ctx]  <= 1'b0;
        wait_cycles[ctx] <= $urandom_range(12, 0);
      end else if (wait_cycles[ctx] == 0) begin
        word_grant[ctx] <= 1'b1;
      end else begin
        wait_cycles[ctx] <= wait_cycles[ctx] - 1;
      end
    end
  end

  // Event log
  always @(negedge clk) begin
    if (rst_n) begin
      for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
        if (word_grant[ctx]) begin
          $fwrite(out_fd, "word %0d %0d %0d %0d %0d", ctx, word[ctx].rslot, word[ctx].word,
                  word[ctx].last, word[ctx].quality);
          for (int track = 0; track < 2; track++) begin
            for (int lane = 0; lane < WORD_STEPS; lane++) begin
              llr_value = word[ctx].llr[track][lane];
              $fwrite(out_fd, " %0d", llr_value);
            end
          end
          $fwrite(out_fd, "\n");
        end
        if (ctx_done[ctx]) $fdisplay(out_fd, "done %0d", ctx);
      end
      if (dec_valid) $fdisplay(out_fd, "dec %0d %0d %0d", dec_slot, dec_step, dec_bit);
    end
  end

  task automatic quiet();
    issue_valid = 1'b0;
    side        = '0;
    engine_out  = '0;
  endtask

  initial begin
    string stim_name;
    string out_name;
    string command;
    int fields[13];
    int count;

    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stim_fd = $fopen(stim_name, "r");
    out_fd  = $fopen(out_name, "w");
    if (stim_fd == 0 || out_fd == 0) $fatal(1, "cannot open stimulus or output");

    rst_n      = 1'b0;
    llr_scale  = '0;
    issue_desc = '0;
    issue_ctx  = 1'b0;
    quiet();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        stim_fd, "%s", command
    ) == 1) begin
      quiet();
      if (command == "issue" || command == "window") begin
        int fields_in;
        fields_in = (command == "window") ? 11 : 8;
        for (int index = 0; index < fields_in; index++)
        count = $fscanf(stim_fd, "%d", fields[index]);
        issue_valid           = 1'b1;
        issue_ctx             = fields[0][0];
        issue_desc            = '0;
        issue_desc.sub        = sub_e'(fields[1]);
        issue_desc.track_low  = 2'(fields[2]);
        issue_desc.out_tracks = 3'(fields[3]);
        issue_desc.rslot      = RSLOT_W'(fields[4]);
        issue_desc.slot       = SLOT_W'(fields[5]);
        issue_desc.core_first = STEP_W'(fields[6]);
        llr_scale[fields[5]]  = 4'(fields[7]);
        if (command == "window") begin
          issue_desc.first_step = STEP_W'(fields[8]);
          issue_desc.core_last  = STEP_W'(fields[9]);
          issue_desc.last_step  = STEP_W'(fields[10]);
        end else begin
          issue_desc.first_step = STEP_W'(fields[6]);
          issue_desc.core_last  = '1;
          issue_desc.last_step  = STEP_W'(fields[6]);
        end
        @(negedge clk);
      end else if (command == "cycle") begin
        for (int index = 0; index < 13; index++) count = $fscanf(stim_fd, "%d", fields[index]);
        side.valid        = fields[0][0];
        side.ctx          = fields[1][0];
        side.erase        = fields[2][0];
        side.apriori[0]   = 7'(fields[3]);
        side.apriori[1]   = 7'(fields[4]);
        engine_out.valid  = fields[5][0];
        engine_out.ctx    = fields[6][0];
        engine_out.last   = fields[7][0];
        engine_out.symbol = 2'(fields[8]);
        for (int mu = 0; mu < NUM_SYMBOLS; mu++) engine_out.rel[mu] = REL_W'(fields[9+mu]);
        @(negedge clk);
      end else if (command == "idle") begin
        count = $fscanf(stim_fd, "%d", fields[0]);
        repeat (fields[0]) @(negedge clk);
      end else begin
        $fatal(1, "unknown command %s", command);
      end
    end

    quiet();
    repeat (DRAIN_CYCLES) @(negedge clk);
    $fclose(out_fd);
    $finish;
  end

endmodule
