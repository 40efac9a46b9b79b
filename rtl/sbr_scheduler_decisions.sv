// Decision store of T0 final decisions for the upper sub-detector. Lanes
// write one bit a cycle, which is assembled into 16-bit words per context and
// written to a banked single-port store. A lower window writes its core words
// in order, so completion is kept as a count of written words per window (a
// watermark) rather than a flag per word. Reads wait per requester until
// their word is below its window's watermark, and the known edge words are
// written at the start of every pass.
module sbr_scheduler_decisions
  import sbr_pkg::*;
#(
    parameter int COUNT_W = 10
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_clear,
    input  logic                                          i_sector_start_valid,
    // Only the slot, length and edge bits of the start record are kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sector_start_t                                 i_sector_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NUM_SLOTS-1:0]                 i_pass_start,
    input  logic          [NUM_SLOTS-1:0]                 i_abort_known,
    input  logic          [NUM_SLOTS-1:0][    STEP_W-1:0] i_end_step,
    // Lane writes
    input  logic          [NUM_LANES-1:0]                 i_write_valid,
    input  logic          [NUM_LANES-1:0][    SLOT_W-1:0] i_write_slot,
    input  logic          [NUM_LANES-1:0][    STEP_W-1:0] i_write_step,
    input  logic          [NUM_LANES-1:0]                 i_write_bit,
    // Lane reads
    input  logic          [  NUM_REQ-1:0]                 i_rd_valid,
    input  logic          [  NUM_REQ-1:0][    SLOT_W-1:0] i_rd_slot,
    input  logic          [  NUM_REQ-1:0][    WORD_W-1:0] i_rd_word,
    output logic          [  NUM_REQ-1:0]                 o_rd_ready,
    output logic          [  NUM_REQ-1:0]                 o_rdata_valid,
    output logic          [  NUM_REQ-1:0][WORD_STEPS-1:0] o_rdata,
    input  logic          [  NUM_REQ-1:0]                 i_rdata_pop,
    // Completion of the words the next upper window starts with
    input  logic          [NUM_SLOTS-1:0][   COUNT_W-1:0] i_query_window,
    input  logic          [NUM_SLOTS-1:0]                 i_query_clear,
    output logic          [NUM_SLOTS-1:0]                 o_query_ok,
    output logic          [NUM_SLOTS-1:0]                 o_slot_busy,
    output logic                                          o_idle
);

  localparam int DEC_WORDS = (STEP_BIAS + MAX_DATA_STEPS + EDGE_STEPS) / WORD_STEPS;
  localparam int DEPTH = NUM_SLOTS * DEC_WORDS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int REQ_W = $clog2(NUM_REQ);
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int WORD_SHIFT = $clog2(WORD_STEPS);
  localparam int BIT_W = WORD_SHIFT;
  localparam int NUM_EDGE = 5;
  localparam int RESP_DEPTH = 2;
  localparam int CREDIT_W = $clog2(RESP_DEPTH + 1);
  localparam int BANK_WORDS = 1024;
  localparam int BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int NUM_BANKS = (DEPTH + BANK_WORDS - 1) / BANK_WORDS;
  localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  // Lower window cores start on word boundaries and hold WIN_WORDS words each
  localparam int WIN_WORDS = WIN_CORE / WORD_STEPS;
  localparam int CORE_WORD = STEP_BIAS / WORD_STEPS;
  localparam int MAX_WINDOWS = (MAX_DATA_STEPS + WIN_CORE - 1) / WIN_CORE;
  localparam int WIN_W = $clog2(MAX_WINDOWS);
  localparam int FILL_W = $clog2(WIN_WORDS + 1);
  localparam int PRE_WORD = (STEP_BIAS - NBR_EDGE_PRE) / WORD_STEPS;

  // Word to window by a multiply with the rounded-up reciprocal. It is exact
  // while every word index times RECIP_ERROR stays below 2^RECIP_SHIFT.
  localparam int RECIP_SHIFT = 16;
  localparam int RECIP = ((1 << RECIP_SHIFT) + WIN_WORDS - 1) / WIN_WORDS;
  localparam int RECIP_ERROR = RECIP * WIN_WORDS - (1 << RECIP_SHIFT);
  localparam int RECIP_W = $clog2(RECIP + 1);

  // Words that the next upper window needs: first_step - 2 and first_step,
  // as offsets in lower window w for w > 0 and as edge words for w = 0
  localparam int QUERY_FILL = (UPPER_OFFSET - WIN_WARM) / WORD_STEPS + 1;
  localparam int QUERY_EDGE_LOW = (STEP_BIAS - WIN_WARM - 2) / WORD_STEPS - PRE_WORD;
  localparam int QUERY_EDGE_HIGH = (STEP_BIAS - WIN_WARM) / WORD_STEPS - PRE_WORD;

  if (RECIP_ERROR * ((1 << WORD_W) - 1) >= (1 << RECIP_SHIFT)) begin : g_recip_check
    $error("sbr_scheduler_decisions: reciprocal of %0d words is not exact", WIN_WORDS);
  end

  typedef enum logic [1:0] {
    LOC_NONE,
    LOC_CORE,
    LOC_EDGE
  } loc_kind_e;

  // Where a word sits: a core word of a lower window, or one of the edge words
  typedef struct packed {
    loc_kind_e         kind;
    logic [WIN_W-1:0]  window;
    logic [FILL_W-1:0] offset;
  } word_loc_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [WORD_W-1:0]     word;
    logic [WORD_STEPS-1:0] bits;
  } dec_word_t;

  logic                                                           active_r;

  // Write side
  logic       [       NUM_LANES-1:0][            1:0]             asm_valid_r;
  dec_word_t  [       NUM_LANES-1:0][            1:0]             asm_r;
  logic       [       NUM_LANES-1:0][            1:0]             queue_valid_r;
  dec_word_t  [       NUM_LANES-1:0][            1:0]             queue_r;
  logic       [       NUM_LANES-1:0]                              queue_pop;
  logic       [       NUM_LANES-1:0]                              word_done;
  dec_word_t  [       NUM_LANES-1:0]                              word_out;
  edge_bits_t [       NUM_SLOTS-1:0]                              edge_r;
  logic       [       NUM_SLOTS-1:0][     STEP_W-1:0]             len_r;
  logic       [       NUM_SLOTS-1:0][   NUM_EDGE-1:0]             edge_pend_r;
  logic       [          LANE_W-1:0]                              lane_rr_r;
  logic                                                           write_valid;
  dec_word_t                                                      write_word;
  logic                                                           write_from_lane;
  logic       [          LANE_W-1:0]                              write_lane;
  logic                                                           edge_found;
  logic       [          SLOT_W-1:0]                              edge_slot;
  logic       [$clog2(NUM_EDGE)-1:0]                              edge_index;

  // Completion
  logic       [       NUM_SLOTS-1:0][MAX_WINDOWS-1:0][FILL_W-1:0] fill_r;
  logic       [       NUM_SLOTS-1:0][   NUM_EDGE-1:0]             edge_done_r;
  logic       [       NUM_SLOTS-1:0][     WORD_W-1:0]             post_word;
  logic                                                           written_valid_r;
  logic       [          SLOT_W-1:0]                              written_slot_r;
  logic       [          WORD_W-1:0]                              written_word_r;
  logic                                                           done_valid_r;
  logic       [          SLOT_W-1:0]                              done_slot_r;
  logic       [          WORD_W-1:0]                              done_word_r;
  word_loc_t                                                      done_loc_r;
  logic       [          SLOT_W-1:0]                              query_slot_r;
  logic       [       NUM_SLOTS-1:0]                              query_ok_r;

  // Read side
  logic       [         NUM_REQ-1:0]                              req_valid_r;
  logic       [         NUM_REQ-1:0][     SLOT_W-1:0]             req_slot_r;
  logic       [         NUM_REQ-1:0][     WORD_W-1:0]             req_word_r;
  word_loc_t  [         NUM_REQ-1:0]                              req_loc_r;
  logic       [         NUM_REQ-1:0]                              blocked_r;
  logic       [         NUM_REQ-1:0][   CREDIT_W-1:0]             credit_used_r;
  logic       [         NUM_REQ-1:0]                              rd_accept;
  logic       [         NUM_REQ-1:0]                              resp_full;
  logic       [           REQ_W-1:0]                              rr_next_r;
  logic                                                           pick_found;
  logic       [           REQ_W-1:0]                              pick;
  logic                                                           probe_valid_r;
  logic       [           REQ_W-1:0]                              probe_id_r;
  logic                                                           probe_present;
  logic       [         NUM_REQ-1:0]                              req_past_end;
  logic                                                           check_valid_r;
  logic       [           REQ_W-1:0]                              check_id_r;
  logic                                                           check_present_r;
  logic                                                           check_absent_r;
  logic       [          ADDR_W-1:0]                              check_addr_r;
  logic                                                           read_now;
  logic                                                           read_valid_r;
  logic       [           REQ_W-1:0]                              read_id_r;
  logic       [          BANK_W-1:0]                              read_bank_r;
  logic                                                           data_valid_r;
  logic       [           REQ_W-1:0]                              data_id_r;
  logic       [          BANK_W-1:0]                              data_bank_r;
  logic       [      WORD_STEPS-1:0]                              ram_rdata;
  logic                                                           ram_en;
  logic       [          ADDR_W-1:0]                              ram_addr;
  logic       [          BANK_W-1:0]                              ram_bank;

  // Store banks
  logic       [       NUM_BANKS-1:0]                              bank_en_r;
  logic       [       NUM_BANKS-1:0]                              bank_we_r;
  logic       [       NUM_BANKS-1:0][BANK_ADDR_W-1:0]             bank_addr_r;
  logic       [       NUM_BANKS-1:0][ WORD_STEPS-1:0]             bank_wdata_r;
  logic       [       NUM_BANKS-1:0][ WORD_STEPS-1:0]             bank_rdata;

  function automatic logic [ADDR_W-1:0] store_addr(input logic [SLOT_W-1:0] slot,
                                                   input logic [WORD_W-1:0] word);
    return ADDR_W'(32'(slot) * DEC_WORDS) + ADDR_W'(word);
  endfunction

  function automatic word_loc_t locate(input logic [WORD_W-1:0] word,
                                       input logic [WORD_W-1:0] post);
    logic      [        WORD_W-1:0] core;
    logic      [WORD_W+RECIP_W-1:0] product;
    logic      [         WIN_W-1:0] window;
    word_loc_t                      loc;
    core       = word - WORD_W'(CORE_WORD);
    product    = (WORD_W + RECIP_W)'(core) * (WORD_W + RECIP_W)'(RECIP);
    window     = WIN_W'(product >> RECIP_SHIFT);
    loc.kind   = LOC_NONE;
    loc.window = window;
    loc.offset = FILL_W'(core - WORD_W'(32'(window) * WIN_WORDS));
    if (word >= WORD_W'(CORE_WORD) && word < post) begin
      loc.kind = LOC_CORE;
    end else if (word >= WORD_W'(PRE_WORD) && word < WORD_W'(CORE_WORD)) begin
      loc.kind   = LOC_EDGE;
      loc.window = WIN_W'(word - WORD_W'(PRE_WORD));
    end else if (word == post || word == post + 1'b1) begin
      loc.kind   = LOC_EDGE;
      loc.window = WIN_W'(CORE_WORD - PRE_WORD) + WIN_W'(word - post);
    end
    return loc;
  endfunction

  function automatic logic complete(input logic [SLOT_W-1:0] slot, input word_loc_t loc);
    case (loc.kind)
      LOC_CORE: return fill_r[slot][loc.window] > loc.offset;
      LOC_EDGE: return edge_done_r[slot][loc.window[$clog2(NUM_EDGE)-1:0]];
      default:  return 1'b0;
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else active_r <= 1'b1;
  end

  // Word assembly per lane, one open word per context
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [WORD_W-1:0] word;
      logic [BIT_W-1:0] index;
      logic [1:0] match;
      int sel;
      word  = WORD_W'(i_write_step[lane] >> WORD_SHIFT);
      index = BIT_W'(i_write_step[lane]);
      for (int entry = 0; entry < 2; entry++) begin
        match[entry] = asm_valid_r[lane][entry] && asm_r[lane][entry].slot == i_write_slot[lane] &&
            asm_r[lane][entry].word == word;
      end
      sel                        = match[0] ? 0 : match[1] ? 1 : !asm_valid_r[lane][0] ? 0 : 1;
      word_out[lane].slot        = i_write_slot[lane];
      word_out[lane].word        = word;
      word_out[lane].bits        = (match != '0) ? asm_r[lane][sel].bits : '0;
      word_out[lane].bits[index] = i_write_bit[lane];
      word_done[lane]            = i_write_valid[lane] && 32'(index) == WORD_STEPS - 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      asm_valid_r   <= '0;
      queue_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [1:0] match;
        int sel;
        logic [1:0] queue_next;
        dec_word_t [1:0] queue_data;
        for (int entry = 0; entry < 2; entry++) begin
          match[entry] = asm_valid_r[lane][entry] &&
              asm_r[lane][entry].slot == i_write_slot[lane] &&
              asm_r[lane][entry].word == word_out[lane].word;
        end
        sel = match[0] ? 0 : match[1] ? 1 : !asm_valid_r[lane][0] ? 0 : 1;
        if (i_write_valid[lane]) begin
          asm_valid_r[lane][sel] <= !word_done[lane];
          asm_r[lane][sel]       <= word_out[lane];
        end

        // Two-entry queue, entry 0 is the head
        queue_next = queue_valid_r[lane];
        queue_data = queue_r[lane];
        if (queue_pop[lane]) begin
          queue_next    = {1'b0, queue_next[1]};
          queue_data[0] = queue_data[1];
        end
        if (word_done[lane]) begin
          if (!queue_next[0]) begin
            queue_next[0] = 1'b1;
            queue_data[0] = word_out[lane];
          end else begin
            queue_next[1] = 1'b1;
            queue_data[1] = word_out[lane];
          end
        end
        queue_valid_r[lane] <= queue_next;
        queue_r[lane]       <= queue_data;
      end
    end
  end

  // Edge words of each slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      edge_pend_r <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (i_pass_start[slot]) edge_pend_r[slot] <= '1;
        else if (write_valid && !write_from_lane && edge_slot == SLOT_W'(slot)) begin
          edge_pend_r[slot][edge_index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sector_start_valid) begin
      edge_r[i_sector_start.slot] <= i_sector_start.edge_bits;
      len_r[i_sector_start.slot]  <= i_sector_start.cmd.data_len;
    end
  end

  always_comb begin
    edge_found = 1'b0;
    edge_slot  = '0;
    edge_index = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (edge_pend_r[slot] != '0) begin
        edge_found = 1'b1;
        edge_slot  = SLOT_W'(slot);
      end
    end
    for (int index = NUM_EDGE - 1; index >= 0; index--) begin
      if (edge_pend_r[edge_slot][index]) edge_index = ($clog2(NUM_EDGE))'(index);
    end
  end

  // Write arbitration, lanes in turn, edge words when no lane waits
  always_comb begin
    logic [2*NUM_LANES-1:0] wide;
    logic [STEP_W-1:0] post_step;
    write_from_lane = 1'b0;
    write_lane      = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wide[lane]           = queue_valid_r[lane][0];
      wide[lane+NUM_LANES] = queue_valid_r[lane][0];
    end
    for (int index = 2 * NUM_LANES - 1; index >= 0; index--) begin
      if (wide[index] && index >= 32'(lane_rr_r) && index < 32'(lane_rr_r) + NUM_LANES) begin
        write_from_lane = 1'b1;
        write_lane      = LANE_W'(index % NUM_LANES);
      end
    end
    queue_pop = '0;
    if (write_from_lane) queue_pop[write_lane] = 1'b1;

    post_step       = STEP_W'(STEP_BIAS) + len_r[edge_slot];
    write_word.slot = edge_slot;
    write_word.bits = '0;
    case (edge_index)
      0: begin
        write_word.word                  = WORD_W'((STEP_BIAS - NBR_EDGE_PRE) / WORD_STEPS);
        write_word.bits[WORD_STEPS-1-:2] = edge_r[edge_slot].pre[1:0];
      end
      1: begin
        write_word.word = WORD_W'((STEP_BIAS - NBR_EDGE_PRE) / WORD_STEPS + 1);
        write_word.bits = edge_r[edge_slot].pre[2+:WORD_STEPS];
      end
      2: begin
        write_word.word = WORD_W'((STEP_BIAS - NBR_EDGE_PRE) / WORD_STEPS + 2);
        write_word.bits = edge_r[edge_slot].pre[2+WORD_STEPS+:WORD_STEPS];
      end
      3: begin
        write_word.word = WORD_W'(post_step >> WORD_SHIFT);
        write_word.bits = edge_r[edge_slot].post[0+:WORD_STEPS];
      end
      default: begin
        write_word.word = WORD_W'(post_step >> WORD_SHIFT) + 1'b1;
        write_word.bits = edge_r[edge_slot].post[WORD_STEPS+:WORD_STEPS];
      end
    endcase
    if (write_from_lane) write_word = queue_r[write_lane][0];
    write_valid = write_from_lane || edge_found;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lane_rr_r <= '0;
    end else if (write_from_lane) begin
      lane_rr_r <= (32'(write_lane) == NUM_LANES - 1) ? '0 : write_lane + 1'b1;
    end
  end

  // Completion, one cycle behind the bank write. A lower window's core words
  // arrive in order, so its fill count is the number of its words written.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_post
    assign post_word[slot] = WORD_W'((STEP_W'(STEP_BIAS) + len_r[slot]) >> WORD_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      written_valid_r <= 1'b0;
      done_valid_r    <= 1'b0;
    end else begin
      written_valid_r <= write_valid;
      done_valid_r    <= written_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    written_slot_r <= write_word.slot;
    written_word_r <= write_word.word;
    done_slot_r    <= written_slot_r;
    done_word_r    <= written_word_r;
    done_loc_r     <= locate(written_word_r, post_word[written_slot_r]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fill_r      <= '0;
      edge_done_r <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (i_pass_start[slot]) begin
          fill_r[slot]      <= '0;
          edge_done_r[slot] <= '0;
        end
      end
      if (done_valid_r && done_loc_r.kind == LOC_CORE) begin
        fill_r[done_slot_r][done_loc_r.window] <= fill_r[done_slot_r][done_loc_r.window] + 1'b1;
      end
      if (done_valid_r && done_loc_r.kind == LOC_EDGE) begin
        edge_done_r[done_slot_r][done_loc_r.window[$clog2(NUM_EDGE)-1:0]] <= 1'b1;
      end
    end
  end

  // Upper-window check, one slot a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      query_slot_r <= '0;
      query_ok_r   <= '0;
    end else begin
      query_slot_r <= query_slot_r + 1'b1;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (i_query_clear[slot] || i_pass_start[slot]) begin
          query_ok_r[slot] <= 1'b0;
        end else if (query_slot_r == SLOT_W'(slot)) begin
          if (i_query_window[slot] == '0) begin
            query_ok_r[slot] <= edge_done_r[slot][QUERY_EDGE_LOW] &&
                edge_done_r[slot][QUERY_EDGE_HIGH];
          end else if (32'(i_query_window[slot]) < MAX_WINDOWS) begin
            query_ok_r[slot] <= 32'(fill_r[slot][WIN_W'(i_query_window[slot])]) >= QUERY_FILL;
          end else begin
            // Every upper window of the pass has gone
            query_ok_r[slot] <= 1'b0;
          end
        end
      end
    end
  end

  assign o_query_ok = query_ok_r;

  // Read requests
  for (genvar req = 0; req < NUM_REQ; req++) begin : g_req
    assign o_rd_ready[req] = i_rst_n && active_r && !req_valid_r[req] && 32'(credit_used_r[req]) < RESP_DEPTH;
    assign rd_accept[req] = i_rd_valid[req] && o_rd_ready[req];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        req_valid_r[req]   <= 1'b0;
        blocked_r[req]     <= 1'b0;
        credit_used_r[req] <= '0;
      end else begin
        if (rd_accept[req]) begin
          req_valid_r[req] <= 1'b1;
          blocked_r[req]   <= 1'b0;
        end else if (read_now && check_id_r == REQ_W'(req)) begin
          req_valid_r[req] <= 1'b0;
        end else if (check_valid_r && check_id_r == REQ_W'(req) && check_absent_r &&
                     !write_valid && !done_valid_r) begin
          blocked_r[req] <= 1'b1;
        end else if ((done_valid_r && done_slot_r == req_slot_r[req] &&
                      done_word_r == req_word_r[req]) || req_past_end[req]) begin
          blocked_r[req] <= 1'b0;
        end
        credit_used_r[req] <= credit_used_r[req] + CREDIT_W'(rd_accept[req]) -
            CREDIT_W'(i_rdata_pop[req]);
      end
    end

    // Words wholly past the end of an aborted sector are never written, and
    // the lane erases their steps, so they are answered with whatever is stored.
    assign req_past_end[req] = i_abort_known[req_slot_r[req]] &&
        {req_word_r[req], WORD_SHIFT'(0)} >= i_end_step[req_slot_r[req]];

    // The location is ready one cycle after the accept, before the first probe
    always_ff @(posedge i_clk) begin
      if (rd_accept[req]) begin
        req_slot_r[req] <= i_rd_slot[req];
        req_word_r[req] <= i_rd_word[req];
      end
      req_loc_r[req] <= locate(req_word_r[req], post_word[req_slot_r[req]]);
    end

    sbr_sample_buffer_fifo #(
        .WIDTH(WORD_STEPS),
        .DEPTH(RESP_DEPTH)
    ) u_resp_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (data_valid_r && data_id_r == REQ_W'(req)),
        .i_data (ram_rdata),
        .i_pop  (i_rdata_pop[req]),
        .o_valid(o_rdata_valid[req]),
        .o_data (o_rdata[req]),
        .o_full (resp_full[req])
    );
  end

  // Probe order: round robin over waiting requests that are not blocked
  always_comb begin
    logic [2*NUM_REQ-1:0] wide;
    logic [  NUM_REQ-1:0] mask;
    mask = req_valid_r & ~blocked_r;
    if (probe_valid_r) mask[probe_id_r] = 1'b0;
    if (check_valid_r) mask[check_id_r] = 1'b0;
    wide       = {mask, mask};
    pick_found = 1'b0;
    pick       = '0;
    for (int index = 2 * NUM_REQ - 1; index >= 0; index--) begin
      if (wide[index] && index >= 32'(rr_next_r) && index < 32'(rr_next_r) + NUM_REQ) begin
        pick_found = 1'b1;
        pick       = REQ_W'(index % NUM_REQ);
      end
    end
  end

  assign probe_present = complete(
      req_slot_r[probe_id_r], req_loc_r[probe_id_r]
  ) || req_past_end[probe_id_r];
  assign read_now = check_valid_r && check_present_r && !write_valid;

  // The completion lookup of a probe is registered, and the read is made from
  // that result in the next cycle. A word completed in either cycle does not
  // block its request, because its unblock event could be missed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      probe_valid_r <= 1'b0;
      check_valid_r <= 1'b0;
      rr_next_r     <= '0;
      read_valid_r  <= 1'b0;
      data_valid_r  <= 1'b0;
    end else begin
      probe_valid_r <= pick_found;
      check_valid_r <= probe_valid_r;
      if (pick_found) rr_next_r <= (32'(pick) == NUM_REQ - 1) ? '0 : pick + 1'b1;
      read_valid_r <= read_now;
      data_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_found) probe_id_r <= pick;
    if (probe_valid_r) begin
      check_id_r      <= probe_id_r;
      check_present_r <= probe_present;
      check_absent_r  <= !probe_present && !done_valid_r;
      check_addr_r    <= store_addr(req_slot_r[probe_id_r], req_word_r[probe_id_r]);
    end
    if (read_now) begin
      read_id_r   <= check_id_r;
      read_bank_r <= ram_bank;
    end
    if (read_valid_r) begin
      data_id_r   <= read_id_r;
      data_bank_r <= read_bank_r;
    end
  end

  // Store, writes first
  // Every bank of BANK_WORDS has its own copy of the enable, address and write
  // data, registered one cycle before the RAM. Synthesis keeps the RAM wrapper
  // as a module and never buffers its ports, so one register cannot reach the
  // enables and addresses of all 144 macros within a cycle.
  assign ram_en   = write_valid || read_now;
  assign ram_addr = write_valid ? store_addr(write_word.slot, write_word.word) : check_addr_r;
  assign ram_bank = BANK_W'(ram_addr >> BANK_ADDR_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bank_en_r <= '0;
      bank_we_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_en_r[bank] <= ram_en && ram_bank == BANK_W'(bank);
        bank_we_r[bank] <= write_valid && ram_bank == BANK_W'(bank);
      end
    end
  end

  // A bank takes its address and data only when it is chosen. Copies with the
  // same input would be merged back into one register by synthesis.
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (ram_en && ram_bank == BANK_W'(bank)) bank_addr_r[bank] <= BANK_ADDR_W'(ram_addr);
      if (write_valid && ram_bank == BANK_W'(bank)) bank_wdata_r[bank] <= write_word.bits;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam int BANK_DEPTH = (bank == NUM_BANKS - 1) ? DEPTH - bank * BANK_WORDS : BANK_WORDS;
    localparam int BANK_DEPTH_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

    sbr_ram_sp #(
        .WIDTH(WORD_STEPS),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en_r[bank]),
        .i_we   (bank_we_r[bank]),
        .i_addr (bank_addr_r[bank][BANK_DEPTH_W-1:0]),
        .i_wdata(bank_wdata_r[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign ram_rdata = bank_rdata[data_bank_r];

  // Busy slots hold back their next pass
  always_comb begin
    o_idle = (edge_pend_r == '0) && !written_valid_r && !done_valid_r;
    for (int slot = 0; slot < NUM_SLOTS; slot++) o_slot_busy[slot] = edge_pend_r[slot] != '0;
    if (written_valid_r) o_slot_busy[written_slot_r] = 1'b1;
    if (done_valid_r) o_slot_busy[done_slot_r] = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int entry = 0; entry < 2; entry++) begin
        if (asm_valid_r[lane][entry]) begin
          o_idle                               = 1'b0;
          o_slot_busy[asm_r[lane][entry].slot] = 1'b1;
        end
        if (queue_valid_r[lane][entry]) begin
          o_idle                                 = 1'b0;
          o_slot_busy[queue_r[lane][entry].slot] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    a_assembler_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_write_valid[lane] |->
        asm_valid_r[lane] != 2'b11 ||
        (asm_r[lane][0].slot == i_write_slot[lane] &&
         asm_r[lane][0].word == WORD_W'(i_write_step[lane] >> WORD_SHIFT)) ||
        (asm_r[lane][1].slot == i_write_slot[lane] &&
         asm_r[lane][1].word == WORD_W'(i_write_step[lane] >> WORD_SHIFT)))
    else $error("sbr_scheduler_decisions: lane %0d writes a third open word", lane);

    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      word_done[lane] |-> !queue_valid_r[lane][1] || queue_pop[lane])
    else $error("sbr_scheduler_decisions: write queue of lane %0d overflows", lane);

    a_write_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_write_valid[lane] |-> 32'(i_write_step[lane]) < DEC_WORDS * WORD_STEPS)
    else
      $error(
          "sbr_scheduler_decisions: lane %0d writes step %0d past the store",
          lane,
          i_write_step[lane]
      );
  end

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_req_check
    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rd_valid[req] && !o_rd_ready[req] |=>
        i_rd_valid[req] && $stable(
        i_rd_slot[req]
    ) && $stable(
        i_rd_word[req]
    ))
    else $error("sbr_scheduler_decisions: requester %0d dropped or changed a waiting request", req);

    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rdata_pop[req] |-> o_rdata_valid[req])
    else $error("sbr_scheduler_decisions: requester %0d pops an empty response FIFO", req);

    a_resp_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      data_valid_r && data_id_r == REQ_W'(req) |-> !resp_full[req])
    else $error("sbr_scheduler_decisions: response for requester %0d without room", req);

    a_read_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      rd_accept[req] |-> 32'(i_rd_word[req]) < DEC_WORDS)
    else
      $error(
          "sbr_scheduler_decisions: requester %0d reads word %0d past the store",
          req,
          i_rd_word[req]
      );
  end

  function automatic logic blocked_incomplete();
    for (int req = 0; req < NUM_REQ; req++) begin
      if (req_valid_r[req] && blocked_r[req] && complete(req_slot_r[req], req_loc_r[req])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_blocked_incomplete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) blocked_incomplete())
  else $error("sbr_scheduler_decisions: request waits on a word that is complete");

  // An abort can put a waiting word past the end, and the request goes a cycle later
  for (genvar req = 0; req < NUM_REQ; req++) begin : g_past_end_check
    a_blocked_past_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      blocked_r[req] && req_past_end[req] |=> !blocked_r[req])
    else $error("sbr_scheduler_decisions: request %0d waits on a word past the end", req);
  end

  a_window_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    done_valid_r && done_loc_r.kind == LOC_CORE |->
      done_loc_r.offset == fill_r[done_slot_r][done_loc_r.window])
  else
    $error(
        "sbr_scheduler_decisions: word %0d of slot %0d written out of order",
        done_word_r,
        done_slot_r
    );

  a_locate_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    done_valid_r && done_loc_r.kind == LOC_CORE |->
      32'(done_loc_r.window) < MAX_WINDOWS && 32'(done_loc_r.offset) < WIN_WORDS &&
      32'(done_loc_r.window) * WIN_WORDS + 32'(done_loc_r.offset) + CORE_WORD == 32'(done_word_r))
  else $error("sbr_scheduler_decisions: word %0d placed in the wrong window", done_word_r);
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n && !i_clear) assert (blocked_incomplete());
  end
`endif

endmodule
