// Stimulus-file harness for the whole LLR unit
//
// Run with +stim=<file> +out=<file> +seed=<n> +ready=<percent>. Commands set
// the inputs of the current cycle until "tick N" runs N cycles:
//
//   cfg SLOT VALID TAG EPOCH MODE DATA_LEN SCALE ABORTED END_STEP APR_PENDING ITER_DONE
//   issue LANE CTX SLOT PASS ITER SUB TRACK_LOW OUT_TRACKS APRIORI CORE_FIRST CORE_LAST RSLOT LAST
//   side LANE CTX ERASE APR0 APR1
//   eng LANE CTX LAST SYMBOL REL0 REL1 REL2 REL3
//   apr TAG EPOCH TRACK STEP LAST LLR0 .. LLR15     queued for the a-priori stream
//   apr_retry SLOT N                                sector_cfg[SLOT].apr_retry
//   beat_retry N                                    retry field of later apr beats
//   read REQ SLOT TRACK WORD                        queued for a requester
//   await SLOT STEP                                 wait until o_apr_avail[SLOT] >= STEP
//   answer FINALS DELAY                             queued a-priori beats wait, see below
//   pass_end SLOT WINDOWS APR_PENDING ITER_DONE     pass completion, see below
//   retry SLOT N DELAY                              retry handshake, see below
//   drain
//   clear                                           i_clear for one cycle
//   reset N                                         i_rst_n low for N cycles, queues emptied
//   tick N
//
// "issue" repeats the descriptor on the retire port one cycle later, as the
// scheduler does. The stream sink takes beats with probability READY percent
// and the a-priori source offers queued beats with gaps. After "answer" the
// source offers them one a cycle from DELAY cycles after the handshake of the
// FINALS-th next LLR beat with TLAST and final_packet set. "pass_end" sets the
// two fields of SLOT when WINDOWS more of its windows have been sent, two
// cycles after the last o_window_sent_valid, which is when the scheduler's
// sector table shows a completed pass. "retry" drives i_retry_accept in the
// next cycle and sets apr_pending and apr_retry N of SLOT in the cycle after
// it, as the scheduler does, and the source offers queued beats one a cycle
// from DELAY cycles after that handshake. Output lines:
//
//   llr CYCLE TAG EPOCH TRACK PASS ITER STEP FIRST ABORT FINAL LAST LLR0 .. LLR15
//   sent RSLOT QUALITY
//   free RSLOT
//   done LANE CTX CYCLE
//   issued CYCLE LANE CTX
//   ring CYCLE RELEASE WRITE  ring pointers, on every change of the release
//   avail SLOT VALUE          on every change
//   rdata REQ A0_0 .. A0_15 A1_0 .. A1_15
//   take CYCLE REQ            a read request taken (valid and ready)
//   discard
//   accept CYCLE              an a-priori beat taken (valid and ready)
//   tready CYCLE VALUE        a-priori TREADY, on every change
//   stall                     a cycle with a-priori TVALID high and TREADY low
//   wait CYCLE                the same, with its cycle
//   retry CYCLE               a retry handshake
//   drain CYCLE               the first cycle of a drain
//   drained
//   reset                     when a reset or clear starts
module sbr_llr_tb;

  import sbr_pkg::*;

  localparam int RESET_CYCLES = 4;

  typedef struct {
    logic [STREAM_W-1:0] data;
    logic                last;
    apr_user_t           user;
  } apr_beat_t;

  typedef struct {
    int slot;
    int track;
    int word;
  } read_t;

  logic clk;
  logic rst_n;
  logic drain;
  logic clear;
  logic drained;
  eng_out_t [NUM_LANES-1:0] engine_out;
  side_t [NUM_LANES-1:0] side;
  logic [NUM_LANES-1:0] issue_valid;
  logic issue_ctx;
  win_desc_t issue_desc;
  sector_cfg_t [NUM_SLOTS-1:0] sector_cfg;
  logic retire_valid;
  win_desc_t retire_desc;
  logic rslot_free_valid;
  logic [RSLOT_W-1:0] rslot_free;
  logic [NUM_LANES-1:0][NUM_CONTEXTS-1:0] ctx_done;
  logic window_sent_valid;
  win_desc_t window_sent_desc;
  logic [15:0] window_quality;
  logic [NUM_LANES-1:0] dec_write_valid;
  logic [NUM_LANES-1:0][SLOT_W-1:0] dec_write_slot;
  logic [NUM_LANES-1:0][STEP_W-1:0] dec_write_step;
  logic [NUM_LANES-1:0] dec_write_bit;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] apr_avail;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] apr_avail_seen;
  logic [NUM_REQ-1:0] rd_valid;
  logic [NUM_REQ-1:0][SLOT_W-1:0] rd_slot;
  logic [NUM_REQ-1:0][1:0] rd_track;
  logic [NUM_REQ-1:0][WORD_W-1:0] rd_word;
  logic [NUM_REQ-1:0] rd_ready;
  logic [NUM_REQ-1:0] rdata_valid;
  apr_word_t [NUM_REQ-1:0] rdata;
  logic [NUM_REQ-1:0] rdata_pop;
  logic llr_tvalid;
  logic llr_tready;
  logic [STREAM_W-1:0] llr_tdata;
  logic llr_tlast;
  llr_user_t llr_tuser;
  logic apr_tvalid;
  logic apr_tready;
  logic [STREAM_W-1:0] apr_tdata;
  logic apr_tlast;
  apr_user_t apr_tuser;
  logic ev_discard;

  apr_beat_t apr_queue[$];
  int beat_retry;
  int answer_finals;
  int answer_delay;
  int answer_cycle;
  logic answer_timed;
  int pass_slot;
  int pass_windows;
  int pass_cycle;
  int pass_pending;
  int pass_done;
  logic tready_seen;
  logic retry_accept;
  int retry_cycle;
  int retry_slot;
  int retry_number;
  read_t read_queue[NUM_REQ][$];
  int out_fd;
  int ready_percent;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;
  logic signed [LLR_W-1:0] value;

  sbr_llr u_llr (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_clear            (clear),
      .i_drain            (drain),
      .o_drained          (drained),
      .i_ctrl             ('0),
      .i_engine_out       (engine_out),
      .i_side             (side),
      .i_issue_valid      (issue_valid),
      .i_issue_ctx        (issue_ctx),
      .i_issue_desc       (issue_desc),
      .i_sector_cfg       (sector_cfg),
      .i_retry_accept     (retry_accept),
      .i_retire_valid     (retire_valid),
      .i_retire_desc      (retire_desc),
      .o_rslot_free_valid (rslot_free_valid),
      .o_rslot_free       (rslot_free),
      .o_ctx_done         (ctx_done),
      .o_window_sent_valid(window_sent_valid),
      .o_window_sent_desc (window_sent_desc),
      .o_window_quality   (window_quality),
      .o_dec_write_valid  (dec_write_valid),
      .o_dec_write_slot   (dec_write_slot),
      .o_dec_write_step   (dec_write_step),
      .o_dec_write_bit    (dec_write_bit),
      .o_apr_avail        (apr_avail),
      .i_apr_rd_valid     (rd_valid),
      .i_apr_rd_slot      (rd_slot),
      .i_apr_rd_track     (rd_track),
      .i_apr_rd_word      (rd_word),
      .o_apr_rd_ready     (rd_ready),
      .o_apr_rdata_valid  (rdata_valid),
      .o_apr_rdata        (rdata),
      .i_apr_rdata_pop    (rdata_pop),
      .o_llr_tvalid       (llr_tvalid),
      .i_llr_tready       (llr_tready),
      .o_llr_tdata        (llr_tdata),
      .o_llr_tlast        (llr_tlast),
      .o_llr_tuser        (llr_tuser),
      .i_apr_tvalid       (apr_tvalid),
      .o_apr_tready       (apr_tready),
      .i_apr_tdata        (apr_tdata),
      .i_apr_tlast        (apr_tlast),
      .i_apr_tuser        (apr_tuser),
      .o_ev_apr_discard   (ev_discard)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Retire repeats the issue one cycle later
  always_ff @(posedge clk) begin
    retire_valid <= rst_n && |issue_valid;
    retire_desc  <= issue_desc;
  end

  // Stream sink, a-priori source and read requesters at the edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (apr_tvalid && apr_tready) begin
        $fdisplay(out_fd, "accept %0d", cycle);
        void'(apr_queue.pop_front());
      end
      if (apr_tready !== tready_seen) $fdisplay(out_fd, "tready %0d %0d", cycle, apr_tready);
      tready_seen = apr_tready;
      if (apr_tvalid && !apr_tready) $fdisplay(out_fd, "wait %0d", cycle);
      if (retry_accept) $fdisplay(out_fd, "retry %0d", cycle);
      if (llr_tvalid && llr_tready && llr_tlast && llr_tuser.final_packet && answer_finals > 0)
      begin
        answer_finals = answer_finals - 1;
        if (answer_finals == 0) answer_cycle = cycle + answer_delay;
      end
      for (int req = 0; req < NUM_REQ; req++) begin
        if (rd_valid[req] && rd_ready[req]) begin
          $fdisplay(out_fd, "take %0d %0d", cycle, req);
          void'(read_queue[req].pop_front());
        end
      end
    end
  end

  always @(negedge clk) begin
    llr_tready <= $urandom_range(99, 0) < ready_percent;
    // TREADY here is already that of the next cycle, so a beat taken at the
    // last edge can look refused. With the queue empty no beat is left to hold.
    if (apr_tvalid && !apr_tready && apr_queue.size() > 0) begin
      apr_tvalid <= 1'b1;
    end else if (answer_timed) begin
      apr_tvalid <= apr_queue.size() > 0 && answer_finals == 0 && cycle >= answer_cycle;
    end else if (apr_queue.size() > 0 && $urandom_range(9, 0) < 8) begin
      apr_tvalid <= 1'b1;
    end else begin
      apr_tvalid <= 1'b0;
    end
    for (int req = 0; req < NUM_REQ; req++) begin
      rdata_pop[req] <= 1'b0;
    end
  end

  // Queue heads are presented between edges.
  always @(negedge clk) begin
    apr_tdata <= '0;
    apr_tlast <= 1'b0;
    apr_tuser <= '0;
    if (apr_queue.size() > 0) begin
      apr_tdata <= apr_queue[0].data;
      apr_tlast <= apr_queue[0].last;
      apr_tuser <= apr_queue[0].user;
    end
    for (int req = 0; req < NUM_REQ; req++) begin
      rd_valid[req] <= read_queue[req].size() > 0;
      rd_slot[req]  <= '0;
      rd_track[req] <= '0;
      rd_word[req]  <= '0;
      if (read_queue[req].size() > 0) begin
        rd_slot[req]  <= SLOT_W'(read_queue[req][0].slot);
        rd_track[req] <= 2'(read_queue[req][0].track);
        rd_word[req]  <= WORD_W'(read_queue[req][0].word);
      end
    end
  end

  // Beats are logged with the values sampled at the edge.
  always @(posedge clk) begin
    if (rst_n && llr_tvalid && llr_tready) begin
      $fwrite(out_fd, "llr %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, llr_tuser.tag,
              llr_tuser.epoch, llr_tuser.track, llr_tuser.pass, llr_tuser.iteration,
              llr_tuser.step, llr_tuser.first, llr_tuser.abort, llr_tuser.final_packet, llr_tlast);
      for (int lane = 0; lane < BEAT_LLRS; lane++) begin
        value = llr_tdata[LLR_W*lane+:LLR_W];
        $fwrite(out_fd, " %0d", value);
      end
      $fwrite(out_fd, "\n");
    end
  end

  // Log, and pop response words as they are logged
  always @(negedge clk) begin
    if (rst_n) begin
      if (window_sent_valid)
        $fdisplay(out_fd, "sent %0d %0d", window_sent_desc.rslot, window_quality);
      if (rslot_free_valid) $fdisplay(out_fd, "free %0d", rslot_free);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
          if (ctx_done[lane][ctx]) $fdisplay(out_fd, "done %0d %0d %0d", lane, ctx, cycle);
        end
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (apr_avail[slot] != apr_avail_seen[slot]) begin
          $fdisplay(out_fd, "avail %0d %0d", slot, apr_avail[slot]);
        end
      end
      apr_avail_seen <= apr_avail;
      for (int req = 0; req < NUM_REQ; req++) begin
        if (rdata_valid[req]) begin
          $fwrite(out_fd, "rdata %0d", req);
          for (int track = 0; track < 2; track++) begin
            for (int lane = 0; lane < WORD_STEPS; lane++) begin
              value = rdata[req][track][lane];
              $fwrite(out_fd, " %0d", value);
            end
          end
          $fwrite(out_fd, "\n");
          rdata_pop[req] <= 1'b1;
        end
      end
      if (ev_discard) $fdisplay(out_fd, "discard");
      if (apr_tvalid && !apr_tready) $fdisplay(out_fd, "stall");
    end
  end

  always @(posedge drained) $fdisplay(out_fd, "drained");

  logic drain_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && drain && !drain_seen) $fdisplay(out_fd, "drain %0d", cycle);
    drain_seen = drain;
  end

  // Ring pointers are read from inside the unit to check what it frees.
  logic [15:0] release_seen;

  always @(negedge clk) begin
    if (rst_n && 16'(u_llr.u_apr.release_ptr_r) != release_seen) begin
      $fdisplay(out_fd, "ring %0d %0d %0d", cycle, u_llr.u_apr.release_ptr_r,
                u_llr.u_apr.write_ptr_r);
    end
    release_seen <= 16'(u_llr.u_apr.release_ptr_r);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (issue_valid[lane]) $fdisplay(out_fd, "issued %0d %0d %0d", cycle, lane, issue_ctx);
      end
    end
  end

  task automatic quiet();
    issue_valid  = '0;
    engine_out   = '0;
    side         = '0;
    retry_accept = 1'b0;
  endtask

  // Pass completion, two cycles after the sent window that ends the pass
  task automatic pass_watch();
    if (pass_windows > 0 && window_sent_valid && int'(window_sent_desc.slot) == pass_slot) begin
      pass_windows = pass_windows - 1;
      if (pass_windows == 0) pass_cycle = cycle + 2;
    end
    if (pass_cycle >= 0 && cycle == pass_cycle) begin
      sector_cfg[pass_slot].apr_pending     = pass_pending[0];
      sector_cfg[pass_slot].iterations_done = 2'(pass_done);
      pass_cycle                            = -1;
    end
  endtask

  // Retry taken, and shown on sector_cfg one cycle later
  task automatic retry_watch();
    if (retry_cycle >= 0 && cycle == retry_cycle) retry_accept = 1'b1;
    if (retry_cycle >= 0 && cycle == retry_cycle + 1) begin
      sector_cfg[retry_slot].apr_pending = 1'b1;
      sector_cfg[retry_slot].apr_retry   = 2'(retry_number);
      retry_cycle                        = -1;
    end
  endtask

  initial begin
    string stim_name;
    string out_name;
    string command;
    int seed;
    int v[32];
    int count;
    int fd;

    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    void'($urandom(seed));
    fd     = $fopen(stim_name, "r");
    out_fd = $fopen(out_name, "w");
    if (fd == 0 || out_fd == 0) $fatal(1, "cannot open stimulus or output");

    cycle          = 0;
    rst_n          = 1'b0;
    drain          = 1'b0;
    clear          = 1'b0;
    sector_cfg     = '0;
    issue_ctx      = 1'b0;
    issue_desc     = '0;
    apr_tvalid     = 1'b0;
    apr_tdata      = '0;
    apr_tlast      = 1'b0;
    apr_tuser      = '0;
    rd_valid       = '0;
    rd_slot        = '0;
    rd_track       = '0;
    rd_word        = '0;
    rdata_pop      = '0;
    llr_tready     = 1'b0;
    apr_avail_seen = '0;
    release_seen   = '0;
    beat_retry     = 0;
    answer_finals  = 0;
    answer_delay   = 0;
    answer_cycle   = 0;
    answer_timed   = 1'b0;
    pass_slot      = 0;
    pass_windows   = 0;
    pass_cycle     = -1;
    pass_pending   = 0;
    pass_done      = 0;
    tready_seen    = 1'b0;
    retry_cycle    = -1;
    retry_slot     = 0;
    retry_number   = 0;
    quiet();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        fd, "%s", command
    ) == 1) begin
      if (command == "cfg") begin
        for (int index = 0; index < 11; index++) count = $fscanf(fd, "%d", v[index]);
        sector_cfg[v[0]].valid           = v[1][0];
        sector_cfg[v[0]].tag             = TAG_W'(v[2]);
        sector_cfg[v[0]].epoch           = EPOCH_W'(v[3]);
        sector_cfg[v[0]].mode            = mode_e'(v[4]);
        sector_cfg[v[0]].data_len        = STEP_W'(v[5]);
        sector_cfg[v[0]].llr_scale       = 4'(v[6]);
        sector_cfg[v[0]].aborted         = v[7][0];
        sector_cfg[v[0]].end_step        = STEP_W'(v[8]);
        sector_cfg[v[0]].apr_pending     = v[9][0];
        sector_cfg[v[0]].iterations_done = 2'(v[10]);
      end else if (command == "issue") begin
        for (int index = 0; index < 13; index++) count = $fscanf(fd, "%d", v[index]);
        issue_valid[v[0]]      = 1'b1;
        issue_ctx              = v[1][0];
        issue_desc             = '0;
        issue_desc.slot        = SLOT_W'(v[2]);
        issue_desc.pass        = pass_e'(v[3]);
        issue_desc.iteration   = 2'(v[4]);
        issue_desc.sub         = sub_e'(v[5]);
        issue_desc.track_low   = 2'(v[6]);
        issue_desc.out_tracks  = 3'(v[7]);
        issue_desc.apriori     = v[8][0];
        issue_desc.core_first  = STEP_W'(v[9]);
        issue_desc.core_last   = STEP_W'(v[10]);
        issue_desc.first_step  = STEP_W'(v[9] - WIN_WARM);
        issue_desc.last_step   = STEP_W'(v[10] + WIN_WARM);
        issue_desc.rslot       = RSLOT_W'(v[11]);
        issue_desc.last_window = v[12][0];
      end else if (command == "side") begin
        for (int index = 0; index < 5; index++) count = $fscanf(fd, "%d", v[index]);
        side[v[0]].valid      = 1'b1;
        side[v[0]].ctx        = v[1][0];
        side[v[0]].erase      = v[2][0];
        side[v[0]].apriori[0] = 7'(v[3]);
        side[v[0]].apriori[1] = 7'(v[4]);
      end else if (command == "eng") begin
        for (int index = 0; index < 8; index++) count = $fscanf(fd, "%d", v[index]);
        engine_out[v[0]].valid  = 1'b1;
        engine_out[v[0]].ctx    = v[1][0];
        engine_out[v[0]].last   = v[2][0];
        engine_out[v[0]].symbol = 2'(v[3]);
        for (int mu = 0; mu < NUM_SYMBOLS; mu++) engine_out[v[0]].rel[mu] = REL_W'(v[4+mu]);
      end else if (command == "apr") begin
        apr_beat_t beat;
        for (int index = 0; index < 21; index++) count = $fscanf(fd, "%d", v[index]);
        beat.user       = '0;
        beat.user.retry = 2'(beat_retry);
        beat.user.tag   = TAG_W'(v[0]);
        beat.user.epoch = EPOCH_W'(v[1]);
        beat.user.track = 2'(v[2]);
        beat.user.step  = STEP_W'(v[3]);
        beat.last       = v[4][0];
        for (int lane = 0; lane < BEAT_LLRS; lane++)
        beat.data[LLR_W*lane+:LLR_W] = LLR_W'(v[5+lane]);
        apr_queue.push_back(beat);
      end else if (command == "apr_retry") begin
        for (int index = 0; index < 2; index++) count = $fscanf(fd, "%d", v[index]);
        sector_cfg[v[0]].apr_retry = 2'(v[1]);
      end else if (command == "beat_retry") begin
        count = $fscanf(fd, "%d", beat_retry);
      end else if (command == "read") begin
        for (int index = 0; index < 4; index++) count = $fscanf(fd, "%d", v[index]);
        read_queue[v[0]].push_back('{slot: v[1], track: v[2], word: v[3]});
      end else if (command == "await") begin
        for (int index = 0; index < 2; index++) count = $fscanf(fd, "%d", v[index]);
        for (int wait_cycles = 0; apr_avail[v[0]] < STEP_W'(v[1]); wait_cycles++) begin
          if (wait_cycles == 100000)
            $fatal(1, "a-priori of slot %0d never reached %0d", v[0], v[1]);
          @(negedge clk);
          quiet();
          pass_watch();
          retry_watch();
        end
      end else if (command == "answer") begin
        for (int index = 0; index < 2; index++) count = $fscanf(fd, "%d", v[index]);
        answer_finals = v[0];
        answer_delay  = v[1];
        answer_timed  = 1'b1;
      end else if (command == "pass_end") begin
        for (int index = 0; index < 4; index++) count = $fscanf(fd, "%d", v[index]);
        pass_slot    = v[0];
        pass_windows = v[1];
        pass_pending = v[2];
        pass_done    = v[3];
        pass_cycle   = -1;
      end else if (command == "retry") begin
        for (int index = 0; index < 3; index++) count = $fscanf(fd, "%d", v[index]);
        retry_slot    = v[0];
        retry_number  = v[1];
        retry_cycle   = cycle + 1;
        answer_finals = 0;
        answer_cycle  = cycle + 1 + v[2];
        answer_timed  = 1'b1;
      end else if (command == "drain") begin
        drain = 1'b1;
      end else if (command == "clear" || command == "reset") begin
        if (command == "reset") count = $fscanf(fd, "%d", v[0]);
        else v[0] = 1;
        $fdisplay(out_fd, "reset");
        apr_queue.delete();
        for (int req = 0; req < NUM_REQ; req++) read_queue[req].delete();
        answer_finals = 0;
        answer_timed  = 1'b0;
        pass_windows  = 0;
        pass_cycle    = -1;
        retry_cycle   = -1;
        drain         = 1'b0;
        if (command == "reset") rst_n = 1'b0;
        else clear = 1'b1;
        repeat (v[0]) begin
          @(negedge clk);
          quiet();
          if (llr_tvalid || apr_tready || rd_ready != '0) $fdisplay(out_fd, "handshake_in_reset");
        end
        rst_n = 1'b1;
        clear = 1'b0;
      end else if (command == "tick") begin
        count = $fscanf(fd, "%d", v[0]);
        repeat (v[0]) begin
          @(negedge clk);
          quiet();
          pass_watch();
          retry_watch();
        end
      end else begin
        $fatal(1, "unknown command %s", command);
      end
    end

    repeat (200) @(negedge clk);
    $fclose(out_fd);
    $finish;
  end

endmodule
