// Neighbor buffer: K bits and error flags of every slot, read by the lanes and the stream
//
// Data beats land in four banks of two words each, so a beat is one write to
// every bank, and the banks serve up to four word reads a cycle. Each lane
// requester parks one request in a hold register, and a round-robin arbiter
// per bank picks among them after the stream, which always wins its bank.
// Edge words come from flops and words outside the sector read as zero, so
// every read takes the same three cycles from arbitration to data. Beats are
// registered once more before they are written, so the banks' pins all come
// from flops.
module sbr_axi_nbr_buffer
  import sbr_pkg::*;
#(
    parameter int MAX_BEATS  = MAX_DATA_STEPS / AXI_DATA_W,
    parameter int BEAT_W     = $clog2(MAX_BEATS),
    parameter int STREAM_TAG = 2
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_clear,
    input  logic                                         i_live,
    // Beat writes
    input  logic                                         i_beat_valid,
    input  logic      [    SLOT_W-1:0]                   i_beat_slot,
    input  logic      [    BEAT_W-1:0]                   i_beat_index,
    input  logic      [AXI_DATA_W-1:0]                   i_beat_data,
    input  logic                                         i_beat_error,
    // Sector shape and edge bits
    input  logic      [ NUM_SLOTS-1:0][      WORD_W-1:0] i_len_words,
    input  logic      [ NUM_SLOTS-1:0][NBR_EDGE_PRE-1:0] i_edge_pre,
    input  logic      [ NUM_SLOTS-1:0][  EDGE_STEPS-1:0] i_edge_post,
    // Lane requesters
    input  logic      [   NUM_REQ-1:0]                   i_rd_valid,
    input  logic      [   NUM_REQ-1:0][      SLOT_W-1:0] i_rd_slot,
    input  logic      [   NUM_REQ-1:0][      WORD_W-1:0] i_rd_word,
    output logic      [   NUM_REQ-1:0]                   o_rd_ready,
    output logic      [   NUM_REQ-1:0]                   o_rdata_valid,
    output nbr_word_t [   NUM_REQ-1:0]                   o_rdata,
    input  logic      [   NUM_REQ-1:0]                   i_rdata_pop,
    // Stream port
    input  logic                                         i_stream_valid,
    input  logic      [    SLOT_W-1:0]                   i_stream_slot,
    input  logic      [    WORD_W-1:0]                   i_stream_word,
    input  logic      [STREAM_TAG-1:0]                   i_stream_tag,
    output logic                                         o_stream_word_valid,
    output logic      [WORD_STEPS-1:0]                   o_stream_word,
    output logic      [STREAM_TAG-1:0]                   o_stream_word_tag
);

  localparam int NUM_BANKS = 4;
  localparam int WORD_SHIFT = $clog2(WORD_STEPS);
  localparam int BANK_SEL_W = $clog2(NUM_BANKS);
  localparam int BEAT_WORDS = AXI_DATA_W / WORD_STEPS;
  localparam int BANK_WORDS = BEAT_WORDS / NUM_BANKS;
  localparam int ENTRY_W = WORD_STEPS + 1;
  localparam int BANK_W = BANK_WORDS * ENTRY_W;
  localparam int BANK_DEPTH = NUM_SLOTS * MAX_BEATS;
  localparam int ADDR_W = $clog2(BANK_DEPTH);
  localparam int OWNER_W = $clog2(NUM_REQ + 1);
  localparam logic [OWNER_W-1:0] STREAM_OWNER = OWNER_W'(NUM_REQ);
  localparam int RESP_DEPTH = 4;
  localparam int RESERVE_W = $clog2(RESP_DEPTH + 1);
  localparam logic [RESERVE_W-1:0] RESP_FULL = RESERVE_W'(RESP_DEPTH);
  localparam logic [WORD_W-1:0] DATA_WORD0 = WORD_W'(STEP_BIAS / WORD_STEPS);
  localparam logic [WORD_W-1:0] PRE_WORD0 = WORD_W'((STEP_BIAS - NBR_EDGE_PRE) / WORD_STEPS);
  localparam int PRE_WORDS = (STEP_BIAS / WORD_STEPS) - (STEP_BIAS - NBR_EDGE_PRE) / WORD_STEPS;
  localparam int PRE_PAD = STEP_BIAS - NBR_EDGE_PRE - WORD_STEPS * int'(PRE_WORD0);
  localparam logic [WORD_W-1:0] RAM_WORDS = WORD_W'(MAX_BEATS * BEAT_WORDS);
  localparam logic [ADDR_W-1:0] SLOT_STRIDE = ADDR_W'(MAX_BEATS);
  localparam logic [OWNER_W-1:0] LAST_OWNER = OWNER_W'(NUM_REQ - 1);

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [WORD_W-1:0]     word;
    logic [BANK_SEL_W-1:0] bank;
    logic                  half;
    logic                  in_ram;
    logic [ADDR_W-1:0]     addr;
  } request_t;

  typedef struct packed {
    logic                  valid;
    logic [OWNER_W-1:0]    owner;
    logic [STREAM_TAG-1:0] tag;
    request_t              request;
  } read_t;

  function automatic request_t decode(input logic [SLOT_W-1:0] slot, input logic [WORD_W-1:0] word);
    request_t request;
    logic [WORD_W-1:0] data_word;
    data_word      = word - DATA_WORD0;
    request.slot   = slot;
    request.word   = word;
    request.bank   = data_word[1+:BANK_SEL_W];
    request.half   = data_word[0];
    request.in_ram = (word >= DATA_WORD0) && (data_word < RAM_WORDS);
    request.addr   = ADDR_W'(slot) * SLOT_STRIDE + ADDR_W'(data_word >> $clog2(BEAT_WORDS));
    return request;
  endfunction

  // Lane hold registers
  logic [NUM_REQ-1:0] hold_valid_r;
  request_t [NUM_REQ-1:0] hold_r;
  logic [NUM_REQ-1:0][RESERVE_W-1:0] reserved_r;
  logic [NUM_REQ-1:0] accept;
  logic [NUM_REQ-1:0] granted;

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_hold
    assign o_rd_ready[r] = i_live && !hold_valid_r[r] && (reserved_r[r] < RESP_FULL);
    assign accept[r]     = i_rd_valid[r] && o_rd_ready[r];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        hold_valid_r[r] <= 1'b0;
        reserved_r[r]   <= '0;
      end else begin
        if (accept[r]) hold_valid_r[r] <= 1'b1;
        else if (granted[r]) hold_valid_r[r] <= 1'b0;
        reserved_r[r] <= reserved_r[r] + RESERVE_W'(accept[r])
            - RESERVE_W'(i_rdata_pop[r] && o_rdata_valid[r]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (accept[r]) hold_r[r] <= decode(i_rd_slot[r], i_rd_word[r]);
    end
  end

  // Bank arbitration, the stream first
  request_t stream_request;
  read_t [NUM_BANKS-1:0] read_b_r;
  read_t [NUM_BANKS-1:0] read_c_r;
  logic [NUM_BANKS-1:0] read_enable_r;
  logic [NUM_BANKS-1:0][OWNER_W-1:0] pointer_r;
  logic [NUM_BANKS-1:0][NUM_REQ-1:0] bank_grant;

  assign stream_request = decode(i_stream_slot, i_stream_word);

  function automatic logic [NUM_REQ-1:0] round_robin(input logic [NUM_REQ-1:0] request,
                                                     input logic [OWNER_W-1:0] pointer);
    logic [NUM_REQ-1:0] upper;
    logic [NUM_REQ-1:0] pick;
    for (int r = 0; r < NUM_REQ; r++) upper[r] = request[r] && (OWNER_W'(unsigned'(r)) >= pointer);
    pick = '0;
    if (|upper) pick = upper & (~upper + 1'b1);
    else pick = request & (~request + 1'b1);
    return pick;
  endfunction

  function automatic logic [OWNER_W-1:0] index_of(input logic [NUM_REQ-1:0] one_hot);
    logic [OWNER_W-1:0] index;
    index = '0;
    for (int r = 0; r < NUM_REQ; r++) if (one_hot[r]) index = index | OWNER_W'(unsigned'(r));
    return index;
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_arbiter
    localparam logic [BANK_SEL_W-1:0] BANK = BANK_SEL_W'(b);
    logic stream_hit;
    logic [NUM_REQ-1:0] bank_request;
    logic [OWNER_W-1:0] winner;

    assign stream_hit = i_stream_valid && (stream_request.bank == BANK);
    for (genvar r = 0; r < NUM_REQ; r++) begin : g_request
      assign bank_request[r] = hold_valid_r[r] && (hold_r[r].bank == BANK);
    end
    assign bank_grant[b] = stream_hit ? '0 : round_robin(bank_request, pointer_r[b]);
    assign winner        = index_of(bank_grant[b]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        read_b_r[b].valid <= 1'b0;
        read_enable_r[b]  <= 1'b0;
        pointer_r[b]      <= '0;
      end else begin
        read_b_r[b].valid <= stream_hit || (|bank_grant[b]);
        read_enable_r[b]  <= stream_hit ? stream_request.in_ram
                                        : (|bank_grant[b]) && hold_r[winner].in_ram;
        if (|bank_grant[b]) begin
          pointer_r[b] <= (winner == LAST_OWNER) ? '0 : winner + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (stream_hit) begin
        read_b_r[b].owner   <= STREAM_OWNER;
        read_b_r[b].tag     <= i_stream_tag;
        read_b_r[b].request <= stream_request;
      end else begin
        read_b_r[b].owner   <= winner;
        read_b_r[b].tag     <= '0;
        read_b_r[b].request <= hold_r[winner];
      end
    end
  end

  always_comb begin
    granted = '0;
    for (int b = 0; b < NUM_BANKS; b++) granted = granted | bank_grant[b];
  end

  // Beat writes
  // A beat is written to its bank a cycle after its port, in the cycle its
  // progress count first shows it. A lane read asked for on that count
  // reaches the bank two cycles later at the earliest, so it finds the beat.
  logic write_valid_r;
  logic [ADDR_W-1:0] write_addr_r;
  logic [AXI_DATA_W-1:0] write_data_r;
  logic write_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) write_valid_r <= 1'b0;
    else write_valid_r <= i_beat_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      write_addr_r  <= ADDR_W'(i_beat_slot) * SLOT_STRIDE + ADDR_W'(i_beat_index);
      write_data_r  <= i_beat_data;
      write_error_r <= i_beat_error;
    end
  end

  // Banks
  logic [NUM_BANKS-1:0][BANK_W-1:0] bank_rdata;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [BANK_W-1:0] wdata;
    for (genvar h = 0; h < BANK_WORDS; h++) begin : g_half
      assign wdata[h*ENTRY_W+:ENTRY_W] = {
        write_error_r, write_data_r[(b*BANK_WORDS+h)*WORD_STEPS+:WORD_STEPS]
      };
    end

    sbr_ram_1r1w #(
        .WIDTH(BANK_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (write_valid_r),
        .i_waddr(write_addr_r),
        .i_wdata(wdata),
        .i_re   (read_enable_r[b]),
        .i_raddr(read_b_r[b].request.addr),
        .o_rdata(bank_rdata[b])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) read_c_r[b].valid <= 1'b0;
      else read_c_r[b].valid <= read_b_r[b].valid;
      read_c_r[b].owner   <= read_b_r[b].owner;
      read_c_r[b].tag     <= read_b_r[b].tag;
      read_c_r[b].request <= read_b_r[b].request;
    end
  end

  // Word assembly
  nbr_word_t [NUM_BANKS-1:0] bank_word;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assemble
    logic [ENTRY_W-1:0] entry;
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
    logic [WORD_W-1:0] data_word;
    logic [1:0] pre_word;
    logic [WORD_W-1:0] len_words;
    logic [PRE_WORDS*WORD_STEPS-1:0] pre_bits;

    assign slot = read_c_r[b].request.slot;
    assign word = read_c_r[b].request.word;
    assign entry     = read_c_r[b].request.half ? bank_rdata[b][ENTRY_W+:ENTRY_W]
                                                : bank_rdata[b][ENTRY_W-1:0];
    assign data_word = word - DATA_WORD0;
    assign pre_word = 2'(word - PRE_WORD0);
    assign len_words = i_len_words[slot];
    assign pre_bits = {i_edge_pre[slot], PRE_PAD'(0)};

    always_comb begin
      bank_word[b] = '0;
      if (word >= PRE_WORD0 && word < DATA_WORD0) begin
        bank_word[b].bits = pre_bits[{pre_word, WORD_SHIFT'(0)}+:WORD_STEPS];
      end else if (word >= DATA_WORD0 && data_word < len_words) begin
        bank_word[b].bits  = entry[WORD_STEPS-1:0];
        bank_word[b].error = {WORD_STEPS{entry[WORD_STEPS]}};
      end else if (word >= DATA_WORD0 && data_word == len_words) begin
        bank_word[b].bits = i_edge_post[slot][WORD_STEPS-1:0];
      end else if (word >= DATA_WORD0 && data_word == len_words + 1'b1) begin
        bank_word[b].bits = i_edge_post[slot][WORD_STEPS+:WORD_STEPS];
      end
    end
  end

  // Stream delivery
  always_comb begin
    o_stream_word_valid = 1'b0;
    o_stream_word       = '0;
    o_stream_word_tag   = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (read_c_r[b].valid && read_c_r[b].owner == STREAM_OWNER) begin
        o_stream_word_valid = 1'b1;
        o_stream_word       = bank_word[b].bits;
        o_stream_word_tag   = read_c_r[b].tag;
      end
    end
  end

  // Response queues
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_response
    logic push;
    nbr_word_t push_word;
    logic empty;
    logic unused_full;
    logic [RESERVE_W-1:0] unused_level;

    always_comb begin
      push      = 1'b0;
      push_word = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (read_c_r[b].valid && read_c_r[b].owner == OWNER_W'(unsigned'(r))) begin
          push      = 1'b1;
          push_word = bank_word[b];
        end
      end
    end

    sbr_fifo #(
        .WIDTH($bits(nbr_word_t)),
        .DEPTH(RESP_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (push),
        .i_wdata(push_word),
        .i_pop  (i_rdata_pop[r]),
        .o_rdata(o_rdata[r]),
        .o_full (unused_full),
        .o_empty(empty),
        .o_level(unused_level)
    );

    assign o_rdata_valid[r] = !empty;
  end

  // Checks
`ifndef SYNTHESIS
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_checks
    a_request_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     i_rd_valid[r] && !o_rd_ready[r] && !hold_valid_r[r] |=> i_rd_valid[r]);

    a_pop_when_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     i_rdata_pop[r] |-> o_rdata_valid[r])
    else $error("sbr_axi_nbr_buffer: requester %0d popped an empty response queue", r);

    a_reserve_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) reserved_r[r] <= RESP_FULL);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_grant[b]));

    a_read_enable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     read_enable_r[b] == (read_b_r[b].valid && read_b_r[b].request.in_ram));

    // A lane reads only words already counted, so a lane's data word is never
    // read in the cycle its beat is written, which would return the old word.
    // Edge and zero words can share a beat that is being written, but their
    // RAM data is not used. The stream is left out, because it runs on past
    // the words it is correct for.
    logic [WORD_W-1:0] read_data_word;
    logic read_data_used;
    assign read_data_word = read_b_r[b].request.word - DATA_WORD0;
    assign read_data_used = read_b_r[b].owner != STREAM_OWNER
        && read_data_word < i_len_words[read_b_r[b].request.slot];

    a_read_after_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     !(read_enable_r[b] && read_data_used && write_valid_r &&
                       read_b_r[b].request.addr == write_addr_r))
    else
      $error(
          "sbr_axi_nbr_buffer: bank %0d read slot %0d word %0d in the cycle it was written",
          b,
          read_b_r[b].request.slot,
          read_b_r[b].request.word
      );
  end

  // Every beat is written once, a cycle after its port
  a_beat_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_beat_valid |=> write_valid_r);

  a_no_extra_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   !i_beat_valid |=> !write_valid_r);

  // A requester waits on one bank only, so two banks never grant it together.
  logic [NUM_REQ-1:0] grant_overlap;
  always_comb begin
    logic [NUM_REQ-1:0] seen;
    seen          = '0;
    grant_overlap = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      grant_overlap = grant_overlap | (seen & bank_grant[b]);
      seen          = seen | bank_grant[b];
    end
  end

  a_grant_single_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_overlap == '0);
`endif

endmodule
