// Retirement order and progress on the LLR stream, bound into sbr_llr_retire
module sbr_llr_retire_check
  import sbr_pkg::*;
  import sbr_llr_pkg::*;
#(
    // TREADY low cycles a sector that the decoder contract allows at the
    // minimum format
    parameter int STALL_LIMIT = 36,
    // Cycles with TREADY high before a ready window has left
    parameter int READY_BOUND = 2 * SLOT_WORDS + 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_clear,
    input logic                       i_drain,
    input logic         [NUM_REQ-1:0] i_word_valid,
    input retire_word_t [NUM_REQ-1:0] i_word,
    input logic         [NUM_REQ-1:0] i_word_grant,
    input logic                       i_retire_valid,
    input win_desc_t                  i_retire_desc,
    input logic                       i_rslot_free_valid,
    input logic         [RSLOT_W-1:0] i_rslot_free,
    input logic                       i_window_sent_valid,
    input win_desc_t                  i_window_sent_desc,
    input logic                       i_llr_tvalid,
    input logic                       i_llr_tready,
    input logic                       i_llr_tlast,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tag, epoch and the final and abort flags are not part of the order.
    input llr_user_t                  i_llr_tuser
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int COUNT_W = $clog2(RETIRE_SLOTS + 1);
  localparam int WAIT_BOUND = STALL_LIMIT + READY_BOUND;
  localparam int WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam int CLASS_FIRST = 0;
  localparam int CLASS_LATER = 1;

  // Checking window
  // A drain cuts windows short on purpose, so the checks stop at a drain and
  // start again from empty after the clear that follows it.
  logic draining_r;
  logic checking;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) draining_r <= 1'b0;
    else if (i_drain) draining_r <= 1'b1;
  end

  assign checking = i_rst_n && !i_clear && !i_drain && !draining_r;

  // Windows handed over, and each pass class in handover order
  logic      [RETIRE_SLOTS-1:0]                                held_r;
  logic      [RETIRE_SLOTS-1:0]                                filled_r;
  win_desc_t [RETIRE_SLOTS-1:0]                                desc_r;
  logic      [             1:0][RETIRE_SLOTS-1:0][RSLOT_W-1:0] order_r;
  logic      [             1:0][     COUNT_W-1:0]              count_r;

  // Oldest unsent window of each pass class
  logic      [             1:0]                                head_found;
  logic      [             1:0][     RSLOT_W-1:0]              head;

  assign head_found[0] = count_r[0] != '0;
  assign head_found[1] = count_r[1] != '0;
  assign head[0]       = order_r[0][0];
  assign head[1]       = order_r[1][0];

  // Stream parser
  logic                        on_r;
  logic      [    RSLOT_W-1:0] cur_r;
  logic                        second_r;
  logic      [SLOT_WORD_W-1:0] word_r;
  logic                        sent_due_r;
  logic      [    RSLOT_W-1:0] sent_rslot_r;

  logic                        beat;
  logic                        beat_later;
  logic      [    RSLOT_W-1:0] beat_rslot;
  logic                        beat_known;
  /* verilator lint_off UNUSEDSIGNAL */
  win_desc_t                   expect_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        lower_out;
  logic                        upper_out;
  logic      [SLOT_WORD_W-1:0] last_word;
  logic      [            1:0] expect_track;
  logic      [     STEP_W-1:0] expect_step;
  logic                        packet_end;
  logic                        window_end;

  assign beat       = i_llr_tvalid && i_llr_tready;
  assign beat_later = i_llr_tuser.pass != PASS_FIRST;
  assign beat_rslot = on_r ? cur_r : head[beat_later];
  assign beat_known = on_r || (head_found[beat_later] && filled_r[head[beat_later]]);

  always_comb begin
    expect_desc = desc_r[beat_rslot];
    lower_out = expect_desc.out_tracks[expect_desc.track_low];
    upper_out    = expect_desc.sub != SUB_SINGLE && expect_desc.track_low != 2'd2 &&
        expect_desc.out_tracks[expect_desc.track_low+2'd1];
    last_word = SLOT_WORD_W'((expect_desc.core_last - expect_desc.core_first) >> 4);
    expect_track = expect_desc.track_low + 2'((second_r && on_r) || !lower_out);
    expect_step  = expect_desc.core_first - STEP_W'(STEP_BIAS) +
        STEP_W'({word_r, 4'b0000} & {STEP_W{on_r}});
    packet_end = (on_r ? word_r : '0) == last_word;
    window_end = beat && packet_end && ((on_r && second_r) || !(lower_out && upper_out));
  end

  // Reference updates
  logic handover_later;

  assign handover_later = i_retire_desc.pass != PASS_FIRST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      held_r     <= '0;
      filled_r   <= '0;
      count_r    <= '0;
      on_r       <= 1'b0;
      sent_due_r <= 1'b0;
    end else begin
      sent_due_r <= window_end;
      for (int request = 0; request < NUM_REQ; request++) begin
        if (i_word_valid[request] && i_word_grant[request] && i_word[request].last)
          filled_r[i_word[request].rslot] <= 1'b1;
      end

      if (beat) begin
        on_r     <= !window_end;
        cur_r    <= beat_rslot;
        second_r <= (on_r && second_r) || (packet_end && !window_end);
        word_r   <= packet_end ? '0 : (on_r ? word_r : '0) + 1'b1;
      end

      if (window_end) begin
        held_r[beat_rslot]   <= 1'b0;
        filled_r[beat_rslot] <= 1'b0;
        sent_rslot_r         <= beat_rslot;
      end

      if (i_retire_valid) begin
        held_r[i_retire_desc.rslot]   <= 1'b1;
        filled_r[i_retire_desc.rslot] <= 1'b0;
        desc_r[i_retire_desc.rslot]   <= i_retire_desc;
      end

      for (int class_index = 0; class_index < 2; class_index++) begin
        logic [RETIRE_SLOTS-1:0][RSLOT_W-1:0] order;
        logic [     COUNT_W-1:0]              count;
        order = order_r[class_index];
        count = count_r[class_index];
        if (window_end && int'(beat_later) == class_index) begin
          for (int index = 0; index < RETIRE_SLOTS - 1; index++) order[index] = order[index+1];
          count = count - 1'b1;
        end
        if (i_retire_valid && int'(handover_later) == class_index && 32'(count) < RETIRE_SLOTS)
        begin
          order[count] = i_retire_desc.rslot;
          count        = count + 1'b1;
        end
        order_r[class_index] <= order;
        count_r[class_index] <= count;
      end
    end
  end

  // Progress counters
  // A window is ready once its last word is in and it is the oldest of its
  // class. The count runs while one is ready and no window has left.
  logic              ready;
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] low_r;
  logic [WAIT_W-1:0] high_r;

  assign ready = (head_found[CLASS_FIRST] && filled_r[head[CLASS_FIRST]]) ||
      (head_found[CLASS_LATER] && filled_r[head[CLASS_LATER]]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !ready || window_end) begin
      wait_r <= '0;
      low_r  <= '0;
      high_r <= '0;
    end else begin
      if (wait_r != '1) wait_r <= wait_r + 1'b1;
      if (!i_llr_tready && low_r != '1) low_r <= low_r + 1'b1;
      if (i_llr_tready && high_r != '1) high_r <= high_r + 1'b1;
    end
  end

  // Rules on the inputs, which the scheduler and the lanes keep
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic shape_ok(input win_desc_t desc);
    return 32'(desc.track_low) < NUM_TRACKS && desc.core_last >= desc.core_first &&
        desc.core_first[3:0] == '0 && desc.core_last[3:0] == 4'hf &&
        32'(STEP_W'(desc.core_last - desc.core_first) >> 4) < SLOT_WORDS &&
        (desc.out_tracks[desc.track_low] || (desc.sub != SUB_SINGLE &&
        desc.track_low != 2'd2 && desc.out_tracks[desc.track_low+2'd1]));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic handover_ok;
  logic words_ok;

  always_comb begin
    handover_ok = !i_retire_valid || (32'(i_retire_desc.rslot) < RETIRE_SLOTS &&
        !held_r[i_retire_desc.rslot] && shape_ok(i_retire_desc));
    words_ok = 1'b1;
    for (int request = 0; request < NUM_REQ; request++) begin
      if (i_word_valid[request]) begin
        words_ok = words_ok && 32'(i_word[request].rslot) < RETIRE_SLOTS &&
            held_r[i_word[request].rslot] && !filled_r[i_word[request].rslot] &&
            32'(i_word[request].word) < SLOT_WORDS;
      end
    end
  end

  // Beat, report and progress rules
  logic beat_ok;
  logic sent_ok;
  logic progress_ok;
  logic ready_ok;

  assign beat_ok = !beat || (beat_known && i_llr_tuser.track == expect_track &&
      i_llr_tuser.pass == expect_desc.pass && i_llr_tuser.iteration == expect_desc.iteration &&
      i_llr_tuser.step == expect_step && i_llr_tuser.first == (!on_r || word_r == '0) &&
      i_llr_tlast == packet_end);
  assign sent_ok = i_window_sent_valid == sent_due_r && i_rslot_free_valid == sent_due_r &&
      (!sent_due_r || (i_window_sent_desc == desc_r[sent_rslot_r] &&
      i_rslot_free == sent_rslot_r));
  assign progress_ok = 32'(low_r) > STALL_LIMIT || 32'(wait_r) < WAIT_BOUND;
  assign ready_ok = 32'(high_r) < READY_BOUND;

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!i_clear);
    assume (!i_drain);
    if (i_rst_n) begin
      assume (handover_ok);
      assume (words_ok);
    end
  end

  always_comb begin
    if (checking && !init_r) begin
      assert (beat_ok);
      assert (sent_ok);
`ifdef SBR_RETIRE_PROGRESS
      assert (progress_ok);
      assert (ready_ok);
`endif
    end
  end
`else
  // Checks
  a_handover_free :
  assert property (@(posedge i_clk) disable iff (!checking) handover_ok)
  else $error("window handed to retirement on a held slot or with a bad shape");

  a_words_open :
  assert property (@(posedge i_clk) disable iff (!checking) words_ok)
  else $error("retirement word for a slot that is not open");

  a_window_in_order :
  assert property (@(posedge i_clk) disable iff (!checking) beat_ok)
  else $error("LLR beat out of window order or with wrong TUSER");

  a_window_sent_once :
  assert property (@(posedge i_clk) disable iff (!checking) sent_ok)
  else $error("window sent or slot freed out of step with the LLR stream");

  a_retire_progress :
  assert property (@(posedge i_clk) disable iff (!checking) progress_ok)
  else $error("no window retired within %0d cycles with TREADY in the contract", WAIT_BOUND);

  a_retire_ready :
  assert property (@(posedge i_clk) disable iff (!checking) ready_ok)
  else $error("no window retired within %0d ready cycles", READY_BOUND);
`endif

endmodule
