// Proof harness for sbr_llr_retire with its retirement checker
module sbr_llr_retire_formal
  import sbr_pkg::*;
  import sbr_llr_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_clear,
    input logic                         i_drain,
    input logic         [  NUM_REQ-1:0] i_word_valid,
    input retire_word_t [  NUM_REQ-1:0] i_word,
    input sector_cfg_t  [NUM_SLOTS-1:0] i_sector_cfg,
    input logic                         i_retire_valid,
    input win_desc_t                    i_retire_desc,
    input logic                         i_llr_tready
);

  logic                      drained;
  logic      [  NUM_REQ-1:0] word_grant;
  logic                      rslot_free_valid;
  logic      [  RSLOT_W-1:0] rslot_free;
  logic                      window_sent_valid;
  win_desc_t                 window_sent_desc;
  logic      [QUALITY_W-1:0] window_quality;
  logic                      llr_tvalid;
  logic      [ STREAM_W-1:0] llr_tdata;
  logic                      llr_tlast;
  llr_user_t                 llr_tuser;

  sbr_llr_retire u_retire (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_drain            (i_drain),
      .o_drained          (drained),
      .i_word_valid       (i_word_valid),
      .i_word             (i_word),
      .o_word_grant       (word_grant),
      .i_sector_cfg       (i_sector_cfg),
      .i_retire_valid     (i_retire_valid),
      .i_retire_desc      (i_retire_desc),
      .o_rslot_free_valid (rslot_free_valid),
      .o_rslot_free       (rslot_free),
      .o_window_sent_valid(window_sent_valid),
      .o_window_sent_desc (window_sent_desc),
      .o_window_quality   (window_quality),
      .o_llr_tvalid       (llr_tvalid),
      .i_llr_tready       (i_llr_tready),
      .o_llr_tdata        (llr_tdata),
      .o_llr_tlast        (llr_tlast),
      .o_llr_tuser        (llr_tuser)
  );

  localparam int STALL_LIMIT = 36;
  localparam int READY_BOUND = 2 * SLOT_WORDS + 4;

  sbr_llr_retire_check #(
      .STALL_LIMIT(STALL_LIMIT),
      .READY_BOUND(READY_BOUND)
  ) u_check (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_drain            (i_drain),
      .i_word_valid       (i_word_valid),
      .i_word             (i_word),
      .i_word_grant       (word_grant),
      .i_retire_valid     (i_retire_valid),
      .i_retire_desc      (i_retire_desc),
      .i_rslot_free_valid (rslot_free_valid),
      .i_rslot_free       (rslot_free),
      .i_window_sent_valid(window_sent_valid),
      .i_window_sent_desc (window_sent_desc),
      .i_llr_tvalid       (llr_tvalid),
      .i_llr_tready       (i_llr_tready),
      .i_llr_tlast        (llr_tlast),
      .i_llr_tuser        (llr_tuser)
  );

  // Descriptor fields that the unit passes along are held at zero, and steps
  // are kept below 1,024, to keep the state small.
  always_comb begin
    assume (i_retire_desc.slot == '0 && i_retire_desc.iti == ITI_NONE && !i_retire_desc.apriori);
    assume (i_retire_desc.first_step == '0 && i_retire_desc.last_step == '0);
    assume (!i_retire_desc.last_window && i_retire_desc.core_last < STEP_W'(1024));
  end

  // Strengthening for induction
  // The checker's order lists are tied to the unit's slot state, its window
  // queues and every beat in flight. The walk below replays the checker's
  // stream parser over the output FIFO, the read stage and the sender, in
  // stream order, and counts the windows of each class it passes.
  localparam int OUT_DEPTH = 4;
  localparam int FLIGHT = OUT_DEPTH + 1;
  localparam int COUNT_W = $clog2(RETIRE_SLOTS + 1);
  localparam int QPTR_W = $clog2(RETIRE_SLOTS);
  localparam int OPTR_W = $clog2(OUT_DEPTH);

  // The unit's beat_t is local to it, so this copy must keep its layout
  typedef struct packed {
    logic [STREAM_W-1:0] data;
    logic                last;
    llr_user_t           user;
    logic                window_end;
    logic [RSLOT_W-1:0]  rslot;
  } beat_t;

  // Queue position, kept narrow so that no wide index reaches the solver
  function automatic logic [QPTR_W-1:0] queue_index(input logic [QPTR_W-1:0] base,
                                                    input logic [COUNT_W-1:0] offset);
    logic [QPTR_W:0] sum;
    sum = {1'b0, base} + (QPTR_W + 1)'(offset);
    return (32'(sum) >= RETIRE_SLOTS) ? QPTR_W'(32'(sum) - RETIRE_SLOTS) : QPTR_W'(sum);
  endfunction

  // Per-slot window facts
  logic [RETIRE_SLOTS-1:0]                  slot_later;
  logic [RETIRE_SLOTS-1:0]                  slot_lower;
  logic [RETIRE_SLOTS-1:0]                  slot_upper;
  logic [RETIRE_SLOTS-1:0][SLOT_WORD_W-1:0] slot_last_word;
  logic [RETIRE_SLOTS-1:0][     STEP_W-1:0] slot_base;

  always_comb begin
    for (int rslot = 0; rslot < RETIRE_SLOTS; rslot++) begin
      win_desc_t desc;
      desc = u_check.desc_r[rslot];
      slot_later[rslot] = desc.pass != PASS_FIRST;
      slot_lower[rslot] = desc.out_tracks[desc.track_low];
      slot_upper[rslot] = desc.sub != SUB_SINGLE && desc.track_low != 2'd2 &&
          desc.out_tracks[desc.track_low+2'd1];
      slot_last_word[rslot] = SLOT_WORD_W'((desc.core_last - desc.core_first) >> 4);
      slot_base[rslot] = desc.core_first - STEP_W'(STEP_BIAS);
    end
  end

  logic inv_slots;
  logic inv_order;
  logic inv_queue;
  logic inv_walk;
  logic inv_sender;
  logic inv_count;

  // Slot state and the order lists
  always_comb begin
    inv_slots = 1'b1;
    for (int rslot = 0; rslot < RETIRE_SLOTS; rslot++) begin
      logic writing_last;
      writing_last = u_retire.write_r && u_retire.write_word_r.last &&
          32'(u_retire.write_word_r.rslot) == rslot;
      if (u_check.held_r[rslot] && (u_retire.desc_r[rslot] != u_check.desc_r[rslot] ||
          !u_check.shape_ok(
              u_check.desc_r[rslot]
          ) || u_check.desc_r[rslot].rslot != RSLOT_W'(rslot)))
        inv_slots = 1'b0;
      if (u_retire.complete_r[rslot] !=
          (u_check.held_r[rslot] && u_check.filled_r[rslot] && !writing_last))
        inv_slots = 1'b0;
      if (!u_check.held_r[rslot] && u_check.filled_r[rslot]) inv_slots = 1'b0;
    end
    if (u_retire.draining_r || u_check.draining_r) inv_slots = 1'b0;
    if (u_retire.write_r) begin
      if (32'(u_retire.write_word_r.rslot) >= RETIRE_SLOTS ||
          !u_check.held_r[u_retire.write_word_r.rslot] ||
          u_check.filled_r[u_retire.write_word_r.rslot] != u_retire.write_word_r.last)
        inv_slots = 1'b0;
    end

    // Every held slot is listed once, in the list of its class
    inv_order = 1'b1;
    if (32'(u_check.count_r[0]) + 32'(u_check.count_r[1]) != $countones(u_check.held_r))
      inv_order = 1'b0;
    for (int class_index = 0; class_index < 2; class_index++) begin
      for (int index = 0; index < RETIRE_SLOTS; index++) begin
        logic [RSLOT_W-1:0] listed;
        listed = u_check.order_r[class_index][index];
        if (COUNT_W'(index) < u_check.count_r[class_index]) begin
          if (32'(listed) >= RETIRE_SLOTS || !u_check.held_r[listed] ||
              int'(slot_later[listed]) != class_index)
            inv_order = 1'b0;
          for (int other = index + 1; other < RETIRE_SLOTS; other++) begin
            if (COUNT_W'(other) < u_check.count_r[class_index] &&
                u_check.order_r[class_index][other] == listed)
              inv_order = 1'b0;
          end
        end
      end
    end
  end

  // Window queues hold the newest windows of their class, oldest first
  logic [1:0][COUNT_W-1:0] queue_level;

  assign queue_level[0] = u_retire.g_queue[0].u_queue.level_r;
  assign queue_level[1] = u_retire.g_queue[1].u_queue.level_r;

  always_comb begin
    inv_queue = 1'b1;
    for (int class_index = 0; class_index < 2; class_index++) begin
      logic [ QPTR_W-1:0] rptr;
      logic [ QPTR_W-1:0] wptr;
      logic [COUNT_W-1:0] level;
      logic [COUNT_W-1:0] count;
      rptr  = (class_index == 0) ? u_retire.g_queue[0].u_queue.rptr_r :
          u_retire.g_queue[1].u_queue.rptr_r;
      wptr  = (class_index == 0) ? u_retire.g_queue[0].u_queue.wptr_r :
          u_retire.g_queue[1].u_queue.wptr_r;
      level = queue_level[class_index];
      count = u_check.count_r[class_index];
      if (32'(rptr) >= RETIRE_SLOTS || level > count) inv_queue = 1'b0;
      if (wptr != queue_index(rptr, level)) inv_queue = 1'b0;
      for (int offset = 0; offset < RETIRE_SLOTS; offset++) begin
        logic [RSLOT_W-1:0] entry;
        entry = (class_index == 0) ?
            u_retire.g_queue[0].u_queue.mem[queue_index(rptr, COUNT_W'(offset))] :
            u_retire.g_queue[1].u_queue.mem[queue_index(rptr, COUNT_W'(offset))];
        if (COUNT_W'(offset) < level &&
            entry != u_check.order_r[class_index][QPTR_W'(count - level + COUNT_W'(offset))])
          inv_queue = 1'b0;
      end
    end
  end

  // Beats in flight against the parser
  always_comb begin
    logic                                on;
    logic [    RSLOT_W-1:0]              cur;
    logic                                second;
    logic [SLOT_WORD_W-1:0]              word;
    logic [            1:0][COUNT_W-1:0] taken;
    logic [     OPTR_W-1:0]              out_rptr;
    logic [            2:0]              out_level;
    inv_walk   = 1'b1;
    inv_sender = 1'b1;
    inv_count  = 1'b1;
    on         = u_check.on_r;
    cur        = u_check.cur_r;
    second     = u_check.second_r;
    word       = u_check.word_r;
    taken      = '0;
    out_rptr   = u_retire.u_out.rptr_r;
    out_level  = u_retire.u_out.level_r;
    if (32'(out_level) + 32'(u_retire.read_r) > OUT_DEPTH) inv_walk = 1'b0;
    if (u_retire.u_out.wptr_r != out_rptr + OPTR_W'(out_level)) inv_walk = 1'b0;
    if (on && (u_check.count_r[slot_later[cur]] == '0 ||
        u_check.order_r[slot_later[cur]][0] != cur || !u_retire.complete_r[cur]))
      inv_walk = 1'b0;

    for (int position = 0; position < FLIGHT; position++) begin
      logic present;
      beat_t flight;
      logic later;
      logic [RSLOT_W-1:0] rslot;
      win_desc_t desc;
      logic packet_end;
      logic window_end;
      if (position < OUT_DEPTH) begin
        present = 3'(position) < out_level;
        flight  = u_retire.u_out.mem[out_rptr+OPTR_W'(position)];
      end else begin
        present = u_retire.read_r;
        flight  = u_retire.pending_r;
      end
      if (present) begin
        rslot = flight.rslot;
        later = slot_later[rslot];
        if (32'(rslot) >= RETIRE_SLOTS || !u_retire.complete_r[rslot]) inv_walk = 1'b0;
        if (on && rslot != cur) inv_walk = 1'b0;
        if (!on) begin
          if (taken[later] >= u_check.count_r[later] ||
              u_check.order_r[later][QPTR_W'(taken[later])] != rslot)
            inv_walk = 1'b0;
          word   = '0;
          second = 1'b0;
        end
        desc       = u_check.desc_r[rslot];
        packet_end = word == slot_last_word[rslot];
        window_end = packet_end && (second || !(slot_lower[rslot] && slot_upper[rslot]));
        if (flight.last != packet_end || flight.window_end != window_end ||
            flight.user.track != desc.track_low + 2'(second || !slot_lower[rslot]) ||
            flight.user.pass != desc.pass || flight.user.iteration != desc.iteration ||
            flight.user.step != slot_base[rslot] + STEP_W'({word, 4'b0000}) ||
            flight.user.first != (word == '0))
          inv_walk = 1'b0;
        on     = !window_end;
        cur    = rslot;
        second = second || (packet_end && !window_end);
        word   = packet_end ? '0 : word + 1'b1;
        if (window_end) taken[later] = taken[later] + 1'b1;
      end
    end

    // Sender
    if (on) taken[slot_later[cur]] = taken[slot_later[cur]] + 1'b1;
    if (!u_retire.busy_r) begin
      if (on) inv_sender = 1'b0;
    end else begin
      logic later;
      logic [RSLOT_W-1:0] rslot;
      rslot = u_retire.rslot_r;
      later = slot_later[rslot];
      if (32'(rslot) >= RETIRE_SLOTS || !u_retire.complete_r[rslot]) inv_sender = 1'b0;
      if (on && rslot != cur) inv_sender = 1'b0;
      if (!on) begin
        if (taken[later] >= u_check.count_r[later] ||
            u_check.order_r[later][QPTR_W'(taken[later])] != rslot)
          inv_sender = 1'b0;
        word         = '0;
        second       = 1'b0;
        taken[later] = taken[later] + 1'b1;
      end
      if (u_retire.word_r != word || u_retire.last_word_r != slot_last_word[rslot] ||
          u_retire.bit_r != (second || !slot_lower[rslot]) ||
          u_retire.second_r != (!second && slot_lower[rslot] && slot_upper[rslot]))
        inv_sender = 1'b0;
    end

    // Started windows and queued windows make up each list
    for (int class_index = 0; class_index < 2; class_index++) begin
      if (taken[class_index] + queue_level[class_index] != u_check.count_r[class_index])
        inv_count = 1'b0;
    end
  end

`ifdef SBR_RETIRE_PROGRESS
  // Cycles with TREADY high before the next window end, if TREADY stays high
  logic [7:0] distance;
  logic       inv_progress;

  always_comb begin
    logic [       7:0] level;
    logic [OPTR_W-1:0] rptr;
    logic              found;
    level    = 8'(u_retire.u_out.level_r);
    rptr     = u_retire.u_out.rptr_r;
    found    = 1'b0;
    distance = '0;
    for (int position = OUT_DEPTH - 1; position >= 0; position--) begin
      beat_t flight;
      flight = u_retire.u_out.mem[rptr+OPTR_W'(position)];
      if (8'(position) < level && flight.window_end) begin
        found    = 1'b1;
        distance = 8'(position);
      end
    end
    if (!found && u_retire.read_r && u_retire.pending_r.window_end) begin
      found    = 1'b1;
      distance = (level == '0) ? 8'd1 : level;
    end
    if (!found && u_retire.busy_r) begin
      logic [7:0] queued;
      queued   = level + 8'(u_retire.read_r);
      distance = queued + 8'(u_retire.last_word_r - u_retire.word_r);
      if (u_retire.second_r) distance = distance + 8'(u_retire.last_word_r) + 8'd1;
      if (queued < 8'd2) distance = distance + 8'd2 - queued;
      found = 1'b1;
    end
    if (!found) distance = 8'(2 * SLOT_WORDS + 2 + ((u_retire.head_ready != '0) ? 0 : 1));

    inv_progress = 1'b1;
    if (u_check.on_r && u_check.word_r > slot_last_word[u_check.cur_r]) inv_progress = 1'b0;
    if (u_retire.busy_r && u_retire.word_r > u_retire.last_word_r) inv_progress = 1'b0;
    if (!u_check.ready) begin
      if (u_check.wait_r != '0 || u_check.low_r != '0 || u_check.high_r != '0) inv_progress = 1'b0;
    end else if (32'(u_check.high_r) + 32'(distance) >= READY_BOUND) begin
      inv_progress = 1'b0;
    end
    if (32'(u_check.low_r) <= STALL_LIMIT &&
        32'(u_check.wait_r) != 32'(u_check.high_r) + 32'(u_check.low_r))
      inv_progress = 1'b0;
  end

  always_comb begin
    if (i_rst_n && !u_check.init_r) assert (inv_progress);
  end
`endif

  always_comb begin
    if (i_rst_n && !u_check.init_r) begin
      assert (inv_slots);
      assert (inv_order);
      assert (inv_queue);
      assert (inv_walk);
      assert (inv_sender);
      assert (inv_count);
    end
  end

endmodule
