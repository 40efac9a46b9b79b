// K-bit stream for the equalizer, four steps a cycle at a fixed latency
//
// A start names a slot and a first step. The unit reads the neighbor words
// from that step on through the buffer's priority port, keeps up to four of
// them, and shifts out four bits a cycle. Reads have priority over the lanes
// and a fixed latency, so the word queue never runs dry. A new start abandons
// the old stream, and words still in flight for it are dropped by their tag.
module sbr_axi_stream
  import sbr_pkg::*;
#(
    parameter int LATENCY  = 6,
    parameter int TAG_BITS = 2
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic                  i_start,
    input  logic [    SLOT_W-1:0] i_slot,
    input  logic [    STEP_W-1:0] i_step,
    // Word reads
    output logic                  o_req_valid,
    output logic [    SLOT_W-1:0] o_req_slot,
    output logic [    WORD_W-1:0] o_req_word,
    output logic [  TAG_BITS-1:0] o_req_tag,
    input  logic                  i_word_valid,
    input  logic [WORD_STEPS-1:0] i_word,
    input  logic [  TAG_BITS-1:0] i_word_tag,
    // Bits out
    output logic [     LANES-1:0] o_bits
);

  localparam int QUEUE_DEPTH = 4;
  localparam int POS_W = $clog2(WORD_STEPS);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int WAIT_W = $clog2(LATENCY + 1);
  localparam logic [COUNT_W-1:0] FULL_CREDIT = COUNT_W'(QUEUE_DEPTH);
  localparam logic [WAIT_W-1:0] FIRST_EMIT = WAIT_W'(LATENCY - 2);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam logic [POS_W-1:0] POS_STEP = POS_W'(LANES);
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(WORD_STEPS - LANES);
  localparam logic [COUNT_W-1:0] MIN_QUEUE = COUNT_W'(2);

  logic active_r;
  logic [TAG_BITS-1:0] tag_r;
  logic [SLOT_W-1:0] slot_r;
  logic [WORD_W-1:0] next_word_r;
  logic [COUNT_W-1:0] credit_r;
  logic [WAIT_W-1:0] wait_r;
  logic [POS_W-1:0] pos_r;
  logic [LANES-1:0] bits_r;
  logic emitting;
  logic word_in;
  logic word_out;
  logic [QUEUE_DEPTH-1:0][WORD_STEPS-1:0] queue_r;
  logic [QUEUE_PTR_W-1:0] queue_wptr_r;
  logic [QUEUE_PTR_W-1:0] queue_rptr_r;
  logic [COUNT_W-1:0] queue_level_r;
  logic [2*WORD_STEPS-1:0] window_bits;

  assign emitting    = active_r && (wait_r == FIRST_EMIT);
  assign word_in     = i_word_valid && active_r && (i_word_tag == tag_r);
  assign o_req_valid = active_r && !i_start && (credit_r < FULL_CREDIT);
  assign o_req_slot  = slot_r;
  assign o_req_word  = next_word_r;
  assign o_req_tag   = tag_r;

  // Word queue, read two words at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      queue_wptr_r  <= '0;
      queue_rptr_r  <= '0;
      queue_level_r <= '0;
    end else begin
      if (word_in) queue_wptr_r <= queue_wptr_r + 1'b1;
      if (word_out) queue_rptr_r <= queue_rptr_r + 1'b1;
      queue_level_r <= queue_level_r + COUNT_W'(word_in) - COUNT_W'(word_out);
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_in) queue_r[queue_wptr_r] <= i_word;
  end

  assign window_bits = {queue_r[queue_rptr_r+1'b1], queue_r[queue_rptr_r]};
  assign word_out    = emitting && (pos_r >= LAST_POS);

  // Stream state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r    <= 1'b0;
      tag_r       <= '0;
      slot_r      <= '0;
      next_word_r <= '0;
      credit_r    <= '0;
      wait_r      <= '0;
      pos_r       <= '0;
      bits_r      <= '0;
    end else if (i_start) begin
      active_r    <= 1'b1;
      tag_r       <= tag_r + 1'b1;
      slot_r      <= i_slot;
      next_word_r <= i_step[STEP_W-1:POS_W];
      credit_r    <= '0;
      wait_r      <= '0;
      pos_r       <= i_step[POS_W-1:0];
      bits_r      <= '0;
    end else begin
      if (active_r && !emitting) wait_r <= wait_r + 1'b1;
      if (o_req_valid) next_word_r <= next_word_r + 1'b1;
      credit_r <= credit_r + COUNT_W'(o_req_valid) - COUNT_W'(word_out);
      if (emitting) begin
        bits_r <= window_bits[{1'b0, pos_r}+:LANES];
        pos_r  <= pos_r + POS_STEP;
      end else begin
        bits_r <= '0;
      end
    end
  end

  assign o_bits = bits_r;

  // Checks
`ifndef SYNTHESIS
  if (LATENCY < 6) begin : g_latency_check
    $error("sbr_axi_stream: LATENCY must cover the 4-cycle word read and two words");
  end

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   emitting && !i_start |-> queue_level_r >= MIN_QUEUE)
  else $error("sbr_axi_stream: word queue ran dry");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   queue_level_r <= FULL_CREDIT && credit_r <= FULL_CREDIT);
`endif

endmodule
