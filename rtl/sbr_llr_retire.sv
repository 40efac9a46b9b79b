// Retirement slots and the LLR stream. Finished words of the twenty contexts
// are written round robin into one slot store. Windows are queued as the
// scheduler announces them, first passes apart from later ones, and a window
// whose slot is complete is read out one track packet after another through
// a four-beat output FIFO, so consecutive packets leave with no idle cycle.
module sbr_llr_retire
  import sbr_pkg::*;
  import sbr_llr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic                          i_drain,
    output logic                          o_drained,
    input  logic         [   NUM_REQ-1:0] i_word_valid,
    input  retire_word_t [   NUM_REQ-1:0] i_word,
    output logic         [   NUM_REQ-1:0] o_word_grant,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tag, epoch and abort state of a sector are used here.
    input  sector_cfg_t  [ NUM_SLOTS-1:0] i_sector_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_retire_valid,
    input  win_desc_t                     i_retire_desc,
    output logic                          o_rslot_free_valid,
    output logic         [   RSLOT_W-1:0] o_rslot_free,
    output logic                          o_window_sent_valid,
    output win_desc_t                     o_window_sent_desc,
    output logic         [ QUALITY_W-1:0] o_window_quality,
    output logic                          o_llr_tvalid,
    input  logic                          i_llr_tready,
    output logic         [  STREAM_W-1:0] o_llr_tdata,
    output logic                          o_llr_tlast,
    output logic         [LLR_USER_W-1:0] o_llr_tuser
);

  localparam int REQ_W = $clog2(NUM_REQ);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int QUEUE_LEVEL_W = $clog2(RETIRE_SLOTS + 1);
  localparam int QUEUE_FIRST = 0;
  localparam int QUEUE_LATER = 1;

  // Beat as it waits for TREADY
  typedef struct packed {
    logic [STREAM_W-1:0] data;
    logic                last;
    llr_user_t           user;
    logic                window_end;
    logic [RSLOT_W-1:0]  rslot;
  } beat_t;

  // Write arbitration
  logic [REQ_W-1:0] rr_r;
  logic grant_any;
  logic [REQ_W-1:0] grant_index;

  always_comb begin
    grant_any   = 1'b0;
    grant_index = '0;
    for (int offset = NUM_REQ - 1; offset >= 0; offset--) begin
      logic [REQ_W:0] index;
      index = {1'b0, rr_r} + unsigned'((REQ_W + 1)'(offset));
      if (index >= unsigned'((REQ_W + 1)'(NUM_REQ)))
        index = index - unsigned'((REQ_W + 1)'(NUM_REQ));
      if (i_word_valid[index[REQ_W-1:0]]) begin
        grant_any   = 1'b1;
        grant_index = index[REQ_W-1:0];
      end
    end
  end

  always_comb begin
    o_word_grant = '0;
    if (grant_any) o_word_grant[grant_index] = 1'b1;
  end

  function automatic logic [STORE_ADDR_W-1:0] slot_base(input logic [RSLOT_W-1:0] rslot);
    return STORE_ADDR_W'(rslot) * unsigned'(STORE_ADDR_W'(SLOT_WORDS));
  endfunction

  // Store address of every offered word, formed beside the arbiter so that
  // the grant only selects one
  logic [NUM_REQ-1:0][STORE_ADDR_W-1:0] word_addr;

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_word_addr
    assign word_addr[req] = slot_base(i_word[req].rslot) + STORE_ADDR_W'(i_word[req].word);
  end

  logic write_r;
  retire_word_t write_word_r;
  logic [STORE_ADDR_W-1:0] write_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rr_r    <= '0;
      write_r <= 1'b0;
    end else begin
      write_r <= grant_any;
      if (grant_any)
        rr_r <= (grant_index == unsigned'(REQ_W'(NUM_REQ - 1))) ? '0 : grant_index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_any) begin
      write_word_r <= i_word[grant_index];
      write_addr_r <= word_addr[grant_index];
    end
  end

  // Slot state
  logic [RETIRE_SLOTS-1:0] complete_r;
  logic [RETIRE_SLOTS-1:0][QUALITY_W-1:0] quality_r;
  win_desc_t [RETIRE_SLOTS-1:0] desc_r;
  logic free_now;
  logic [RSLOT_W-1:0] free_rslot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      complete_r <= '0;
    end else begin
      if (free_now) complete_r[free_rslot] <= 1'b0;
      if (write_r && write_word_r.last) complete_r[write_word_r.rslot] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_r && write_word_r.last) quality_r[write_word_r.rslot] <= write_word_r.quality;
    if (i_retire_valid) desc_r[i_retire_desc.rslot] <= i_retire_desc;
  end

  // Window queues, first passes and later passes
  logic [1:0] queue_push;
  logic [1:0] queue_pop;
  logic [1:0][RSLOT_W-1:0] queue_head;
  logic [1:0] queue_empty;
  logic [1:0] queue_full;
  logic [1:0][QUEUE_LEVEL_W-1:0] queue_level;

  assign queue_push[QUEUE_FIRST] = i_retire_valid && i_retire_desc.pass == PASS_FIRST;
  assign queue_push[QUEUE_LATER] = i_retire_valid && i_retire_desc.pass != PASS_FIRST;

  for (genvar queue = 0; queue < 2; queue++) begin : g_queue
    sbr_fifo #(
        .WIDTH(RSLOT_W),
        .DEPTH(RETIRE_SLOTS)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (queue_push[queue]),
        .i_wdata(i_retire_desc.rslot),
        .i_pop  (queue_pop[queue]),
        .o_rdata(queue_head[queue]),
        .o_full (queue_full[queue]),
        .o_empty(queue_empty[queue]),
        .o_level(queue_level[queue])
    );
  end

  // Sender
  logic busy_r;
  logic [RSLOT_W-1:0] rslot_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sender reads a few fields of the full descriptor and sector entry.
  win_desc_t desc;
  win_desc_t start_desc;
  sector_cfg_t start_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bit_r;
  logic second_r;
  logic [SLOT_WORD_W-1:0] word_r;
  logic [SLOT_WORD_W-1:0] last_word_r;
  logic final_r;
  logic abort_r;
  logic [1:0] head_ready;
  logic read;
  logic start;
  logic [RSLOT_W-1:0] start_rslot;
  logic read_end;
  logic read_last;
  logic draining_r;
  logic out_room;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic out_empty;
  logic out_full;
  logic read_r;

  assign desc = desc_r[rslot_r];

  for (genvar queue = 0; queue < 2; queue++) begin : g_head
    assign head_ready[queue] = !queue_empty[queue] && complete_r[queue_head[queue]];
  end

  // Output tracks of a window as trellis bits
  function automatic logic [1:0] out_bits(input sub_e sub, input logic [1:0] track_low,
                                          input logic [NUM_TRACKS-1:0] out_tracks);
    logic [1:0] bits;
    bits[0] = out_tracks[track_low];
    bits[1] = sub != SUB_SINGLE && track_low != 2'd2 && out_tracks[track_low+2'd1];
    return bits;
  endfunction

  logic [1:0] start_bits;
  logic start_ended;

  assign start_desc = desc_r[start_rslot];
  assign start_cfg = i_sector_cfg[start_desc.slot];
  assign start_bits = out_bits(start_desc.sub, start_desc.track_low, start_desc.out_tracks);
  assign start_ended = start_cfg.aborted && start_cfg.end_step <= start_desc.core_last + 1'b1;

  assign out_room = out_level + OUT_LEVEL_W'(read_r) < unsigned'(OUT_LEVEL_W'(OUT_DEPTH));
  assign read = busy_r && out_room && !draining_r && !i_drain;
  assign read_end = read && word_r == last_word_r;
  assign read_last = read_end && !second_r;
  assign start = (!busy_r || read_last) && |head_ready && !draining_r && !i_drain;
  assign start_rslot = head_ready[QUEUE_FIRST] ? queue_head[QUEUE_FIRST] : queue_head[QUEUE_LATER];
  assign queue_pop[QUEUE_FIRST] = start && head_ready[QUEUE_FIRST];
  assign queue_pop[QUEUE_LATER] = start && !head_ready[QUEUE_FIRST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) busy_r <= 1'b0;
    else if (start) busy_r <= 1'b1;
    else if (read_last) busy_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      rslot_r <= start_rslot;
      word_r <= '0;
      last_word_r <= SLOT_WORD_W'((start_desc.core_last - start_desc.core_first) >> $clog2(
          WORD_STEPS
      ));
      bit_r <= !start_bits[0];
      second_r <= start_bits == 2'b11;
      final_r <= start_desc.last_window || start_ended;
      abort_r <= start_cfg.aborted && (start_desc.last_window || start_ended);
    end else if (read) begin
      if (read_end) begin
        word_r   <= '0;
        bit_r    <= 1'b1;
        second_r <= 1'b0;
      end else begin
        word_r <= word_r + 1'b1;
      end
    end
  end

  // Store
  // The store is read in every busy cycle at the sender's current word, which
  // read_addr_r tracks, so that the read pins are driven by flops. A read
  // that finds no room in the output FIFO, or that a drain stops, only
  // refreshes the RAM's read register and pushes no beat.
  logic [STORE_ADDR_W-1:0] read_addr_r;
  logic [STORE_W-1:0] read_data;

  always_ff @(posedge i_clk) begin
    if (start) read_addr_r <= slot_base(start_rslot);
    else if (read_end) read_addr_r <= slot_base(rslot_r);
    else if (read) read_addr_r <= read_addr_r + 1'b1;
  end

  sbr_ram_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (write_r),
      .i_waddr(write_addr_r),
      .i_wdata(STORE_W'(write_word_r.llr)),
      .i_re   (busy_r),
      .i_raddr(read_addr_r),
      .o_rdata(read_data)
  );

  // Read pipeline
  beat_t pending_r;
  logic  read_upper_r;
  beat_t beat_in;
  beat_t beat_out;
  logic  out_push;
  logic  out_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) read_r <= 1'b0;
    else read_r <= read;
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      read_upper_r <= bit_r;
      pending_r.data <= '0;
      pending_r.last <= read_end;
      pending_r.window_end <= read_last;
      pending_r.rslot <= rslot_r;
      pending_r.user.tag <= i_sector_cfg[desc.slot].tag;
      pending_r.user.epoch <= i_sector_cfg[desc.slot].epoch;
      pending_r.user.track <= desc.track_low + 2'(bit_r);
      pending_r.user.pass <= desc.pass;
      pending_r.user.iteration <= desc.iteration;
      pending_r.user.step         <= desc.core_first - unsigned'(STEP_W'(STEP_BIAS)) + STEP_W'({word_r, 4'b0});
      pending_r.user.first <= word_r == '0;
      pending_r.user.abort <= abort_r;
      pending_r.user.final_packet <= final_r;
    end
  end

  always_comb begin
    beat_in      = pending_r;
    beat_in.data = read_upper_r ? read_data[STORE_W-1:STREAM_W] : read_data[STREAM_W-1:0];
  end

  // Closing beat after a drain that cut a packet
  logic close_needed_r;
  logic close_sent_r;
  llr_user_t close_user_r;
  beat_t close_beat;

  always_comb begin
    close_beat                   = '0;
    close_beat.last              = 1'b1;
    close_beat.user              = close_user_r;
    close_beat.user.first        = 1'b0;
    close_beat.user.abort        = 1'b1;
    close_beat.user.final_packet = 1'b1;
    close_beat.user.step         = close_user_r.step + unsigned'(STEP_W'(WORD_STEPS));
  end

  assign out_push = read_r || (draining_r && close_needed_r && !close_sent_r && out_empty && !read_r);

  sbr_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (out_push),
      .i_wdata(read_r ? beat_in : close_beat),
      .i_pop  (out_pop),
      .o_rdata(beat_out),
      .o_full (out_full),
      .o_empty(out_empty),
      .o_level(out_level)
  );

  assign o_llr_tvalid = !out_empty && i_rst_n;
  assign o_llr_tdata  = beat_out.data;
  assign o_llr_tlast  = beat_out.last;
  assign o_llr_tuser  = beat_out.user;
  assign out_pop      = o_llr_tvalid && i_llr_tready;

  // Window sent, slot free
  assign free_now     = out_pop && beat_out.window_end;
  assign free_rslot   = beat_out.rslot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_window_sent_valid <= 1'b0;
      o_rslot_free_valid  <= 1'b0;
    end else begin
      o_window_sent_valid <= free_now;
      o_rslot_free_valid  <= free_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_now) begin
      o_window_sent_desc <= desc_r[free_rslot];
      o_window_quality   <= quality_r[free_rslot];
      o_rslot_free       <= free_rslot;
    end
  end

  // Drain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      draining_r     <= 1'b0;
      close_needed_r <= 1'b0;
      close_sent_r   <= 1'b0;
      close_user_r   <= '0;
    end else begin
      if (i_drain) draining_r <= 1'b1;
      if (out_pop) begin
        close_needed_r <= !beat_out.last;
        close_user_r   <= beat_out.user;
      end
      if (out_push && !read_r) close_sent_r <= 1'b1;
    end
  end

  assign o_drained = draining_r && out_empty && !read_r && (!close_needed_r || close_sent_r);

`ifndef SYNTHESIS
  // Checks
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(o_word_grant))
  else $error("more than one retirement write granted");

  a_write_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    write_r |-> !complete_r[write_word_r.rslot])
  else $error("word written into a complete retirement slot");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_retire_valid |-> !queue_full[QUEUE_FIRST] && !queue_full[QUEUE_LATER])
  else $error("retire queue overflow");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) out_push |-> !out_full)
  else $error("LLR output FIFO overflow");

  a_tvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_llr_tvalid && !i_llr_tready |=> o_llr_tvalid && $stable(
      o_llr_tdata
  ) && $stable(
      o_llr_tlast
  ) && $stable(
      o_llr_tuser
  ))
  else $error("LLR beat changed before it was accepted");

  a_no_beat_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_llr_tvalid)
  else $error("LLR TVALID during reset");

  a_window_has_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) start |-> start_bits != '0)
  else $error("window with no output track");

  a_read_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    busy_r |-> read_addr_r == slot_base(
      rslot_r
  ) + STORE_ADDR_W'(word_r))
  else $error("store read address %0d is not the sender's word", read_addr_r);

  a_store_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    write_r && busy_r |-> write_addr_r != read_addr_r)
  else $error("store word %0d read and written in one cycle", read_addr_r);

  a_write_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    write_r |-> write_addr_r == slot_base(
      write_word_r.rslot
  ) + STORE_ADDR_W'(write_word_r.word))
  else $error("store write address %0d is not the granted word's", write_addr_r);

  a_queue_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    queue_level[QUEUE_FIRST] + queue_level[QUEUE_LATER] <= unsigned'(QUEUE_LEVEL_W'(RETIRE_SLOTS)))
  else $error("more windows queued than retirement slots");
`endif

endmodule
