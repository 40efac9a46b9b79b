// A-priori input stream and ring. Beats of the one sector being received are
// written in arrival order into a ring of two banks, so a read of two
// adjacent tracks takes one word from each bank. Lane reads pass a skid each
// and are granted one a cycle, and ring space is freed up to the lowest word
// that a running window, or the next window of a kind, still reads.
module sbr_llr_apr
  import sbr_pkg::*;
  import sbr_llr_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_clear,
    input  logic                                           i_drain,
    output logic                                           o_drained,
    /* verilator lint_off UNUSEDSIGNAL */
    // The ring uses the tag, epoch, mode, length and a-priori fields only.
    input  sector_cfg_t [ NUM_SLOTS-1:0]                   i_sector_cfg,
    input  win_desc_t                                      i_issue_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ NUM_LANES-1:0]                   i_issue_valid,
    input  logic                                           i_issue_ctx,
    input  logic        [ NUM_LANES-1:0][NUM_CONTEXTS-1:0] i_ctx_done,
    output logic        [ NUM_SLOTS-1:0][      STEP_W-1:0] o_apr_avail,
    input  logic        [   NUM_REQ-1:0]                   i_apr_rd_valid,
    input  logic        [   NUM_REQ-1:0][      SLOT_W-1:0] i_apr_rd_slot,
    input  logic        [   NUM_REQ-1:0][             1:0] i_apr_rd_track,
    input  logic        [   NUM_REQ-1:0][      WORD_W-1:0] i_apr_rd_word,
    output logic        [   NUM_REQ-1:0]                   o_apr_rd_ready,
    output logic        [   NUM_REQ-1:0]                   o_apr_rdata_valid,
    output apr_word_t   [   NUM_REQ-1:0]                   o_apr_rdata,
    input  logic        [   NUM_REQ-1:0]                   i_apr_rdata_pop,
    input  logic                                           i_final_beat,
    input  logic                                           i_retry_accept,
    input  logic                                           i_apr_tvalid,
    output logic                                           o_apr_tready,
    input  logic        [  STREAM_W-1:0]                   i_apr_tdata,
    input  logic                                           i_apr_tlast,
    input  logic        [APR_USER_W-1:0]                   i_apr_tuser,
    output logic                                           o_ev_apr_discard
);

  localparam int RING_W = $clog2(APR_RING_WORDS);
  localparam int PTR_W = RING_W + 1;
  localparam int BANK_DEPTH = APR_RING_WORDS / 2;
  localparam int REQ_W = $clog2(NUM_REQ);
  localparam int RESP_DEPTH = 2;
  localparam int RESP_LEVEL_W = $clog2(RESP_DEPTH + 1);
  localparam int RESP_W = $bits(apr_word_t);
  localparam logic [WORD_W-1:0] DATA_FIRST_WORD = unsigned'(WORD_W'(STEP_BIAS / WORD_STEPS));

  apr_user_t user;

  assign user = i_apr_tuser;

  // Tracks of a sector's mode
  function automatic logic [1:0] track_count(input mode_e mode);
    case (mode)
      MODE_ONE:   return 2'd1;
      MODE_TWO:   return 2'd2;
      MODE_THREE: return 2'd3;
      default:    return 2'd3;
    endcase
  endfunction

  function automatic logic [PTR_W-1:0] times_tracks(input logic [WORD_W-1:0] word,
                                                    input logic [1:0] count);
    case (count)
      2'd1:    return PTR_W'(word);
      2'd2:    return PTR_W'({word, 1'b0});
      default: return PTR_W'({word, 1'b0} + {1'b0, word});
    endcase
  endfunction

  // Per-slot stream state
  logic [NUM_SLOTS-1:0] started_r;
  logic [NUM_SLOTS-1:0] complete_r;
  logic [NUM_SLOTS-1:0][WORD_W-1:0] groups_r;
  logic [NUM_SLOTS-1:0][PTR_W-1:0] base_r;
  logic [NUM_SLOTS-1:0][PTR_W-1:0] base_next_r;
  logic [NUM_SLOTS-1:0][1:0] seen_iterations_r;
  logic [NUM_SLOTS-1:0] seen_pending_r;
  logic [NUM_SLOTS-1:0][1:0] tracks;
  logic [NUM_SLOTS-1:0][WORD_W-1:0] data_words;
  logic [NUM_SLOTS-1:0] restart;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign tracks[slot] = track_count(i_sector_cfg[slot].mode);
    assign data_words[slot] = WORD_W'(i_sector_cfg[slot].data_len >> $clog2(WORD_STEPS));
    assign restart[slot] = !i_sector_cfg[slot].valid
        || i_sector_cfg[slot].iterations_done != seen_iterations_r[slot]
        || (seen_pending_r[slot] && !i_sector_cfg[slot].apr_pending);
  end

  // Stream acceptance
  logic tready_r;
  logic draining_r;
  logic draining;
  logic in_packet_r;
  logic active_r;
  logic [SLOT_W-1:0] active_slot_r;
  logic [WORD_W-1:0] expect_word_r;
  logic [1:0] expect_track_r;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] release_ptr_r;
  logic beat;
  logic match;
  logic [SLOT_W-1:0] match_slot;
  logic fresh;
  logic in_order;
  logic take;
  logic begin_stream;

  assign beat = i_apr_tvalid && o_apr_tready;

  always_comb begin
    match      = 1'b0;
    match_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (i_sector_cfg[slot].valid && i_sector_cfg[slot].apr_pending
          && i_sector_cfg[slot].tag == user.tag && i_sector_cfg[slot].epoch == user.epoch
          && i_sector_cfg[slot].apr_retry == user.retry) begin
        match      = 1'b1;
        match_slot = slot[SLOT_W-1:0];
      end
    end
  end

  // A sector's first beat opens its stream, the others must follow in order.
  assign fresh = !started_r[match_slot] && !restart[match_slot] && user.step == '0 && user.track == '0;
  assign in_order = active_r && match_slot == active_slot_r
      && user.step == {expect_word_r, 4'b0} && user.track == expect_track_r;
  assign begin_stream = !active_r && fresh;
  assign take = beat && !draining && match && (begin_stream || in_order);

  logic last_track;
  logic last_word;

  assign last_track = (begin_stream ? 2'd0 : expect_track_r) == tracks[match_slot] - 2'd1;
  assign last_word  = (begin_stream ? '0 : expect_word_r) == data_words[match_slot] - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r       <= 1'b0;
      active_slot_r  <= '0;
      expect_word_r  <= '0;
      expect_track_r <= '0;
      write_ptr_r    <= '0;
    end else if (take) begin
      write_ptr_r   <= write_ptr_r + 1'b1;
      active_slot_r <= match_slot;
      if (last_track && last_word) begin
        active_r <= 1'b0;
      end else begin
        active_r <= 1'b1;
      end
      if (last_track) begin
        expect_track_r <= '0;
        expect_word_r  <= (begin_stream ? '0 : expect_word_r) + 1'b1;
      end else begin
        expect_track_r <= (begin_stream ? 2'd0 : expect_track_r) + 2'd1;
        expect_word_r  <= begin_stream ? '0 : expect_word_r;
      end
    end
  end

  // Slot bookkeeping

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      started_r         <= '0;
      complete_r        <= '0;
      groups_r          <= '0;
      base_r            <= '0;
      base_next_r       <= {NUM_SLOTS{PTR_W'(1)}};
      seen_iterations_r <= '0;
      seen_pending_r    <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        seen_iterations_r[slot] <= i_sector_cfg[slot].iterations_done;
        seen_pending_r[slot]    <= i_sector_cfg[slot].apr_pending;
        if (restart[slot]) begin
          started_r[slot]  <= 1'b0;
          complete_r[slot] <= 1'b0;
          groups_r[slot]   <= '0;
        end else if (take && match_slot == slot[SLOT_W-1:0]) begin
          if (begin_stream) begin
            started_r[slot]   <= 1'b1;
            base_r[slot]      <= write_ptr_r;
            base_next_r[slot] <= write_ptr_r + 1'b1;
          end
          if (last_track) groups_r[slot] <= groups_r[slot] + 1'b1;
          if (last_track && last_word) complete_r[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_apr_avail <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (!started_r[slot]) o_apr_avail[slot] <= '0;
        else if (complete_r[slot]) begin
          o_apr_avail[slot] <= unsigned'(STEP_W'(STEP_BIAS + EDGE_STEPS)) + i_sector_cfg[slot].data_len;
        end else begin
          o_apr_avail[slot] <= unsigned'(STEP_W'(STEP_BIAS)) + {groups_r[slot], 4'b0};
        end
      end
    end
  end

  // Ring full, hold, drain and discards
  // The answer to a pass can start right after the pass's last LLR beat, before
  // the scheduler has marked the sector as waiting. TREADY is held low over
  // that gap, so such a beat waits instead of being dropped. A retry with
  // a-priori input shows on i_sector_cfg in the cycle after its handshake, so
  // TREADY is also low in the handshake cycle.
  localparam int HOLD_W = $clog2(APR_HOLD + 1);

  logic [PTR_W-1:0] write_ptr_nxt;
  logic [PTR_W-1:0] release_ptr_nxt;
  logic [HOLD_W-1:0] hold_count_r;
  logic hold;

  assign write_ptr_nxt = write_ptr_r + PTR_W'(take);
  assign hold          = i_final_beat || hold_count_r != '0;

  // TREADY for the drain's first cycle was decided before it, so a beat is
  // judged against the drain as it is now, and TREADY is kept low in that
  // cycle unless a packet is in progress.
  assign draining      = draining_r || i_drain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tready_r         <= 1'b0;
      draining_r       <= 1'b0;
      in_packet_r      <= 1'b0;
      o_ev_apr_discard <= 1'b0;
      hold_count_r     <= '0;
    end else begin
      if (i_drain) draining_r <= 1'b1;
      if (beat) in_packet_r <= !i_apr_tlast;
      o_ev_apr_discard <= beat && !draining && !take;
      if (i_final_beat) hold_count_r <= HOLD_W'(APR_HOLD - 1);
      else if (hold_count_r != '0) hold_count_r <= hold_count_r - 1'b1;
      if (draining) tready_r <= in_packet_r && !(beat && i_apr_tlast);
      else tready_r <= !hold && write_ptr_nxt - release_ptr_r < unsigned'(PTR_W'(APR_RING_WORDS));
    end
  end

  // The retry input is not registered, since a registered hold would come a cycle late.
  assign o_apr_tready = tready_r && i_rst_n && !i_retry_accept && !(i_drain && !in_packet_r);
  assign o_drained    = draining_r && !in_packet_r;

  // Ring banks, even and odd addresses
  logic [1:0] bank_write_r;
  logic [RING_W-2:0] write_row_r;
  logic [STREAM_W-1:0] write_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bank_write_r <= '0;
    end else begin
      bank_write_r[0] <= take && !write_ptr_r[0];
      bank_write_r[1] <= take && write_ptr_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      write_row_r  <= write_ptr_r[RING_W-1:1];
      write_data_r <= i_apr_tdata;
    end
  end

  logic grant_r;
  logic read_r;
  logic [1:0][RING_W-2:0] bank_row;
  logic [1:0][STREAM_W-1:0] bank_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    sbr_ram_1r1w #(
        .WIDTH(STREAM_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (bank_write_r[bank]),
        .i_waddr(write_row_r),
        .i_wdata(write_data_r),
        .i_re   (grant_r),
        .i_raddr(bank_row[bank]),
        .o_rdata(bank_data[bank])
    );
  end

  // Request skid, one entry a requester
  // Ready comes from a flop, so no path runs from the request ports to
  // o_apr_rd_ready. A request that is not granted in the cycle it is taken
  // waits in the skid, and ready stays low until the skid's grant.
  logic [NUM_REQ-1:0] grant_onehot;
  logic [NUM_REQ-1:0] ready_r;
  logic [NUM_REQ-1:0] held_r;
  logic [NUM_REQ-1:0][SLOT_W-1:0] held_slot_r;
  logic [NUM_REQ-1:0][1:0] held_track_r;
  logic [NUM_REQ-1:0][WORD_W-1:0] held_word_r;
  logic [NUM_REQ-1:0] request_valid;
  logic [NUM_REQ-1:0][SLOT_W-1:0] request_slot;
  logic [NUM_REQ-1:0][1:0] request_track;
  logic [NUM_REQ-1:0][WORD_W-1:0] request_word;
  logic [NUM_REQ-1:0] held_nxt;

  assign request_valid = held_r | (i_apr_rd_valid & ready_r);
  assign held_nxt      = request_valid & ~grant_onehot;

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_request
    assign request_slot[req]  = held_r[req] ? held_slot_r[req] : i_apr_rd_slot[req];
    assign request_track[req] = held_r[req] ? held_track_r[req] : i_apr_rd_track[req];
    assign request_word[req]  = held_r[req] ? held_word_r[req] : i_apr_rd_word[req];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ready_r <= '0;
      held_r  <= '0;
    end else begin
      ready_r <= ~held_nxt;
      held_r  <= held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int req = 0; req < NUM_REQ; req++) begin
      if (!held_r[req]) begin
        held_slot_r[req]  <= i_apr_rd_slot[req];
        held_track_r[req] <= i_apr_rd_track[req];
        held_word_r[req]  <= i_apr_rd_word[req];
      end
    end
  end

  assign o_apr_rd_ready = ready_r;

  // Read grants, one a cycle, round robin over requesters with room
  logic [NUM_REQ-1:0] eligible;
  logic [NUM_REQ-1:0][RESP_LEVEL_W-1:0] resp_level;
  logic [NUM_REQ-1:0][1:0] in_flight_r;
  logic [NUM_REQ-1:0] resp_full;
  logic [NUM_REQ-1:0] resp_empty;
  logic [NUM_REQ-1:0][RESP_W-1:0] resp_data;
  logic [REQ_W-1:0] rr_r;
  logic grant_any;
  logic [REQ_W-1:0] grant_index;

  // Ring address of every request, formed before the grant so that the grant
  // only selects one. The even bank's row is the address plus one, halved.
  // It is summed from base_next_r beside the address rather than incremented
  // after the grant, which would put an adder on the macro's address pins.
  logic [NUM_REQ-1:0][RING_W-1:0] request_addr;
  logic [NUM_REQ-1:0][RING_W-2:0] request_even_row;
  logic [NUM_REQ-1:0] request_pair;

  // The requested word is compared with the ring limit of every slot at once,
  // and the slot only selects a result.
  logic [NUM_SLOTS-1:0][WORD_W-1:0] word_limit;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_word_limit
    assign word_limit[slot] = groups_r[slot] + DATA_FIRST_WORD;
  end

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_eligible
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] data_word;
    logic [NUM_SLOTS-1:0] word_in;

    assign slot      = request_slot[req];
    assign data_word = request_word[req] - DATA_FIRST_WORD;
    for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_word_in
      assign word_in[index] = complete_r[index] || (request_word[req] >= DATA_FIRST_WORD
          && request_word[req] < word_limit[index]);
    end
    assign eligible[req] = request_valid[req] && started_r[slot] && !restart[slot]
        && word_in[slot]
        && {1'b0, resp_level[req]} + {1'b0, in_flight_r[req]} < unsigned'((RESP_LEVEL_W + 1)'(RESP_DEPTH));
    assign request_addr[req] = RING_W'(base_r[slot] + times_tracks(
        data_word, tracks[slot]
    ) + PTR_W'(request_track[req]));
    assign request_even_row[req] = (RING_W - 1)'((base_next_r[slot] + times_tracks(
        data_word, tracks[slot]
    ) + PTR_W'(request_track[req])) >> 1);
    assign request_pair[req] = request_track[req] + 2'd1 < tracks[slot];
  end

  // Round robin as two lowest-first picks, one over the requesters at or
  // above the pointer and one over all of them
  function automatic logic [NUM_REQ-1:0] lowest_one(input logic [NUM_REQ-1:0] bits);
    logic [NUM_REQ-1:0] lowest;
    logic seen;
    seen = 1'b0;
    for (int req = 0; req < NUM_REQ; req++) begin
      lowest[req] = bits[req] && !seen;
      seen        = seen || bits[req];
    end
    return lowest;
  endfunction

  logic [NUM_REQ-1:0] rr_mask;
  logic [NUM_REQ-1:0] eligible_high;

  always_comb begin
    for (int req = 0; req < NUM_REQ; req++) rr_mask[req] = unsigned'(REQ_W'(req)) >= rr_r;
    eligible_high = eligible & rr_mask;
    grant_onehot  = (eligible_high != '0) ? lowest_one(eligible_high) : lowest_one(eligible);
    grant_any     = eligible != '0;
    grant_index   = '0;
    for (int req = 0; req < NUM_REQ; req++) begin
      if (grant_onehot[req]) grant_index = grant_index | unsigned'(REQ_W'(req));
    end
  end

  // Grant, RAM read, response push
  logic [REQ_W-1:0] grant_req_r;
  logic [RING_W-1:0] grant_addr_r;
  logic [RING_W-2:0] grant_even_row_r;
  logic grant_pair_r;
  logic [REQ_W-1:0] read_req_r;
  logic read_odd_r;
  logic read_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rr_r    <= '0;
      grant_r <= 1'b0;
      read_r  <= 1'b0;
    end else begin
      grant_r <= grant_any;
      read_r  <= grant_r;
      if (grant_any)
        rr_r <= (grant_index == unsigned'(REQ_W'(NUM_REQ - 1))) ? '0 : grant_index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_any) begin
      grant_req_r      <= grant_index;
      grant_addr_r     <= request_addr[grant_index];
      grant_even_row_r <= request_even_row[grant_index];
      grant_pair_r     <= request_pair[grant_index];
    end
    if (grant_r) begin
      read_req_r  <= grant_req_r;
      read_odd_r  <= grant_addr_r[0];
      read_pair_r <= grant_pair_r;
    end
  end

  // The odd word of an even start shares its row, the even word of an odd
  // start is in the next row.
  assign bank_row[0] = grant_even_row_r;
  assign bank_row[1] = grant_addr_r[RING_W-1:1];

  typedef logic [WORD_STEPS-1:0][LLR_W-1:0] apr_lanes_t;

  apr_word_t read_word;

  assign read_word[0] = apr_lanes_t'(read_odd_r ? bank_data[1] : bank_data[0]);
  assign read_word[1] = apr_lanes_t'(!read_pair_r ? '0 : (read_odd_r ? bank_data[0] : bank_data[1]));

  // Response FIFOs
  for (genvar req = 0; req < NUM_REQ; req++) begin : g_resp
    logic push;

    assign push = read_r && read_req_r == unsigned'(REQ_W'(req));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) in_flight_r[req] <= '0;
      else begin
        in_flight_r[req] <= in_flight_r[req] + 2'(grant_onehot[req]) - 2'(push);
      end
    end

    sbr_fifo #(
        .WIDTH(RESP_W),
        .DEPTH(RESP_DEPTH)
    ) u_resp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (push),
        .i_wdata(RESP_W'(read_word)),
        .i_pop  (i_apr_rdata_pop[req]),
        .o_rdata(resp_data[req]),
        .o_full (resp_full[req]),
        .o_empty(resp_empty[req]),
        .o_level(resp_level[req])
    );

    assign o_apr_rdata_valid[req] = !resp_empty[req];
    assign o_apr_rdata[req]       = apr_word_t'(resp_data[req]);

`ifndef SYNTHESIS
    a_resp_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) push |-> !resp_full[req])
    else $error("a-priori response FIFO %0d overflows", req);
`endif
  end

  // Ring release
  // Lower and upper windows of a three-track pass are issued interleaved, and
  // upper window w starts below lower window w + 1, so the ring is freed up to
  // the lowest first word still needed rather than in issue order. That is the
  // first word of every running a-priori window and of the next window of each
  // kind of every sector that has a stream in the ring.
  localparam int NUM_KINDS = 2;
  localparam int NUM_BOUNDS = NUM_REQ + NUM_SLOTS * NUM_KINDS;
  localparam int TREE_LEAVES = 1 << $clog2(NUM_BOUNDS);

  logic [NUM_REQ-1:0] live_r;
  logic [NUM_REQ-1:0][PTR_W-1:0] live_first_r;
  logic [NUM_SLOTS-1:0][NUM_KINDS-1:0][PTR_W-1:0] next_first_r;
  logic issue_apr;
  logic [REQ_W-1:0] issue_req;
  logic issue_kind;
  logic [WORD_W-1:0] issue_release_word;
  logic [PTR_W-1:0] issue_target;
  logic [STEP_W-1:0] next_first;

  always_comb begin
    issue_req = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (i_issue_valid[lane])
        issue_req = unsigned'(REQ_W'(lane * NUM_CONTEXTS)) + REQ_W'(i_issue_ctx);
    end
  end

  assign issue_apr = |i_issue_valid && i_issue_desc.apriori;
  assign issue_kind = i_issue_desc.sub == SUB_UPPER;
  assign next_first = i_issue_desc.core_last + 1'b1 - unsigned'(STEP_W'(WIN_WARM));
  assign issue_release_word = (next_first > unsigned'(STEP_W'(STEP_BIAS)))
      ? WORD_W'((next_first - unsigned'(STEP_W'(STEP_BIAS))) >> $clog2(
      WORD_STEPS
  )) : '0;

  // The next window's first word is fixed at issue, when the sector's stream
  // base is known, so a later stream of the same slot can't move it.
  assign issue_target = base_r[i_issue_desc.slot] + times_tracks(
      i_issue_desc.last_window ? data_words[i_issue_desc.slot] : issue_release_word,
      tracks[i_issue_desc.slot]
  );

  // Running windows, one entry per context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      live_r <= '0;
    end else begin
      for (int req = 0; req < NUM_REQ; req++) begin
        if (issue_apr && issue_req == unsigned'(REQ_W'(req))) begin
          live_r[req] <= 1'b1;
        end else if (i_ctx_done[req/NUM_CONTEXTS][req%NUM_CONTEXTS]) begin
          live_r[req] <= 1'b0;
        end
      end
    end
  end

  // Windows of one kind are issued in step order, so a window starts where
  // the previous one of its kind said the next would.
  always_ff @(posedge i_clk) begin
    if (issue_apr) begin
      live_first_r[issue_req]                     <= next_first_r[i_issue_desc.slot][issue_kind];
      next_first_r[i_issue_desc.slot][issue_kind] <= issue_target;
    end
    if (take && begin_stream) begin
      next_first_r[match_slot] <= {NUM_KINDS{write_ptr_r}};
    end
  end

  // Lowest bound, in two registered stages of the comparison tree. Bounds are
  // compared as distances ahead of the release pointer and carried as ring
  // positions. They only ever rise, so the release is one or two cycles late
  // and never early. Bounds that do not apply take the write pointer.
  typedef struct packed {
    logic [PTR_W-1:0] position;
    logic [PTR_W-1:0] distance;
  } bound_t;

  function automatic bound_t lower_bound(input bound_t left, input bound_t right);
    return (right.distance < left.distance) ? right : left;
  endfunction

  function automatic bound_t make_bound(input logic [PTR_W-1:0] position,
                                        input logic [PTR_W-1:0] release_ptr);
    bound_t bound;
    bound.position = position;
    bound.distance = position - release_ptr;
    return bound;
  endfunction

  localparam int GROUP_LEAVES = 4;
  localparam int NUM_GROUPS = TREE_LEAVES / GROUP_LEAVES;

  bound_t [TREE_LEAVES-1:0] leaf;
  bound_t [NUM_GROUPS-1:0] group_min;
  logic [NUM_GROUPS-1:0][PTR_W-1:0] group_position_r;
  bound_t [2*NUM_GROUPS-1:0] final_tree;
  logic [PTR_W-1:0] written_span;

  assign written_span = write_ptr_r - release_ptr_r;

  always_comb begin
    for (int index = 0; index < TREE_LEAVES; index++) begin
      leaf[index] = make_bound(write_ptr_r, release_ptr_r);
    end
    for (int req = 0; req < NUM_REQ; req++) begin
      if (live_r[req]) leaf[req] = make_bound(live_first_r[req], release_ptr_r);
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        if (started_r[slot] && !restart[slot] && (kind == 0 || tracks[slot] == 2'd3)) begin
          leaf[NUM_REQ+NUM_KINDS*slot+kind] = make_bound(next_first_r[slot][kind], release_ptr_r);
        end
      end
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_min[group] = lower_bound(
        lower_bound(
          leaf[GROUP_LEAVES*group], leaf[GROUP_LEAVES*group+1]
        ),
        lower_bound(
          leaf[GROUP_LEAVES*group+2], leaf[GROUP_LEAVES*group+3])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      group_position_r <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        group_position_r[group] <= group_min[group].position;
      end
    end
  end

  always_comb begin
    final_tree = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      final_tree[NUM_GROUPS+group] = make_bound(group_position_r[group], release_ptr_r);
    end
    for (int node = NUM_GROUPS - 1; node > 0; node--) begin
      final_tree[node] = lower_bound(final_tree[2*node], final_tree[2*node+1]);
    end
  end

  assign release_ptr_nxt = final_tree[1].position;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) release_ptr_r <= '0;
    else release_ptr_r <= release_ptr_nxt;
  end

`ifndef SYNTHESIS
  // Checks
  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    write_ptr_r - release_ptr_r <= unsigned'(PTR_W'(APR_RING_WORDS)))
  else $error("a-priori ring overfilled");

  a_no_beat_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apr_tready)
  else $error("a-priori TREADY during reset");

  logic [APR_HOLD-1:0] final_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) final_seen_r <= '0;
    else final_seen_r <= APR_HOLD'({final_seen_r, i_final_beat});
  end

  a_no_beat_at_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_retry_accept |-> !o_apr_tready)
  else $error("a-priori TREADY in the cycle of a retry handshake");

  a_hold_after_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || draining_r)
    |final_seen_r |-> !o_apr_tready)
  else $error("a-priori TREADY high within %0d cycles of a final LLR packet", APR_HOLD);

  a_release_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    release_ptr_nxt - release_ptr_r <= written_span)
  else $error("a-priori release beyond the written data");

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_live_check
    a_live_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      live_r[req] |-> live_first_r[req] - release_ptr_r <= written_span)
    else $error("a-priori ring freed words that window %0d still reads", req);
  end

  a_even_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    grant_r |-> grant_even_row_r == grant_addr_r[RING_W-1:1] + (RING_W - 1)'(grant_addr_r[0]))
  else $error("a-priori even bank row %0d for ring word %0d", grant_even_row_r, grant_addr_r);

  a_skid_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) (held_r & ready_r) == '0)
  else $error("a-priori read port ready with a request in its skid");

  // Every granted read must find its word between the release and write pointers
  logic [RING_W-1:0] grant_offset;

  assign grant_offset = request_addr[grant_index] - release_ptr_r[RING_W-1:0];

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    grant_any |-> {1'b0, grant_offset} < written_span)
  else
    $error(
        "a-priori read of ring word %0d outside %0d to %0d",
        request_addr[grant_index],
        release_ptr_r,
        write_ptr_r
    );

  a_issue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    issue_apr |-> next_first_r[i_issue_desc.slot][issue_kind] == base_r[i_issue_desc.slot] +
      times_tracks(
      (i_issue_desc.first_step > unsigned'(STEP_W'(STEP_BIAS))) ?
          WORD_W'((i_issue_desc.first_step - unsigned'(STEP_W'(STEP_BIAS))) >> $clog2(
          WORD_STEPS
      )) : '0,
      tracks[i_issue_desc.slot]
  ))
  else $error("a-priori window of slot %0d issued out of step order", i_issue_desc.slot);
`endif

endmodule
