// Sector sample buffer. Beats from the sequencer are assembled into 16-step
// words, each sector takes segments from a free list as it writes, and the
// words go to four single-port banks with writes first. Lanes read through a
// request register and a two-word response FIFO each, and the scheduler
// returns segments in order once no pass needs them.
module sbr_sample_buffer
  import sbr_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_clear,
    // Reads and writes carry on through a drain, and only the slot of the
    // sector records is needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                      i_drain,
    output logic                                      o_drained,
    input  logic                                      i_write_valid,
    input  buf_write_t                                i_write,
    input  logic                                      i_sector_start_valid,
    input  sector_start_t                             i_sector_start,
    input  logic                                      i_sector_end_valid,
    input  sector_end_t                               i_sector_end,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                      o_overflow,
    output logic          [NUM_SLOTS-1:0][STEP_W-1:0] o_written,
    input  logic                                      i_release_valid,
    input  logic          [   SLOT_W-1:0]             i_release_slot,
    input  logic          [   STEP_W-1:0]             i_release_step,
    input  logic          [  NUM_REQ-1:0]             i_rd_valid,
    input  logic          [  NUM_REQ-1:0][SLOT_W-1:0] i_rd_slot,
    input  logic          [  NUM_REQ-1:0][WORD_W-1:0] i_rd_word,
    output logic          [  NUM_REQ-1:0]             o_rd_ready,
    output logic          [  NUM_REQ-1:0]             o_rdata_valid,
    output buf_word_t     [  NUM_REQ-1:0]             o_rdata,
    input  logic          [  NUM_REQ-1:0]             i_rdata_pop
);

  localparam int PHYS_W = $clog2(NUM_SEGMENTS * SEG_WORDS);
  localparam int RESP_DEPTH = 2;
  localparam int CREDIT_W = $clog2(RESP_DEPTH + 1);
  localparam int WRITE_FIFO_DEPTH = 4;
  localparam int WORD_SHIFT = $clog2(WORD_STEPS);

  typedef struct packed {
    logic [PHYS_W-1:0] addr;
    logic [SLOT_W-1:0] slot;
    logic [STEP_W-1:0] word_end;
    buf_word_t         data;
  } write_entry_t;

  logic                                       active_r;

  // Write path
  logic                                       word_valid;
  logic         [   SLOT_W-1:0]               word_slot;
  logic         [   WORD_W-1:0]               word_index;
  buf_word_t                                  word_data;
  logic         [   STEP_W-1:0]               word_end;
  logic                                       write_idle;
  logic                                       alloc_ok;
  logic         [   PHYS_W-1:0]               alloc_addr;
  write_entry_t                               wfifo_in;
  write_entry_t                               wfifo_head;
  logic                                       wfifo_valid;
  logic                                       wfifo_pop;
  logic                                       wfifo_full;
  logic                                       release_busy;

  // Read path
  logic         [  NUM_REQ-1:0]               req_valid_r;
  logic         [  NUM_REQ-1:0][  PHYS_W-1:0] req_addr_r;
  logic         [  NUM_REQ-1:0][CREDIT_W-1:0] credit_used_r;
  logic         [  NUM_REQ-1:0][  PHYS_W-1:0] lookup_addr;
  logic         [  NUM_REQ-1:0]               lookup_mapped;
  logic         [  NUM_REQ-1:0]               req_grant;
  logic         [  NUM_REQ-1:0]               resp_valid;
  buf_word_t    [  NUM_REQ-1:0]               resp_data;
  logic         [  NUM_REQ-1:0]               rd_accept;
  logic         [  NUM_REQ-1:0]               resp_full;
  logic                                       written_valid;
  logic         [   SLOT_W-1:0]               written_slot;
  logic         [   STEP_W-1:0]               written_step;
  logic         [NUM_SLOTS-1:0][  STEP_W-1:0] written_r;
  logic                                       banks_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else active_r <= 1'b1;
  end

  // Word assembly
  sbr_sample_buffer_write u_write (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_write_valid(i_write_valid),
      .i_write      (i_write),
      .i_flush_valid(i_sector_end_valid),
      .i_flush_slot (i_sector_end.slot),
      .o_word_valid (word_valid),
      .o_word_slot  (word_slot),
      .o_word_index (word_index),
      .o_word_data  (word_data),
      .o_word_end   (word_end),
      .o_idle       (write_idle)
  );

  // Segment allocation and release
  sbr_sample_buffer_segments u_segments (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_sector_start_valid(i_sector_start_valid),
      .i_sector_start_slot (i_sector_start.slot),
      .i_alloc_valid       (word_valid),
      .i_alloc_slot        (word_slot),
      .i_alloc_word        (word_index),
      .o_alloc_ok          (alloc_ok),
      .o_alloc_addr        (alloc_addr),
      .o_overflow          (o_overflow),
      .i_release_valid     (i_release_valid),
      .i_release_slot      (i_release_slot),
      .i_release_step      (i_release_step),
      .o_release_busy      (release_busy),
      .i_lookup_slot       (i_rd_slot),
      .i_lookup_word       (i_rd_word),
      .o_lookup_addr       (lookup_addr),
      .o_lookup_mapped     (lookup_mapped)
  );

  assign wfifo_in = '{addr: alloc_addr, slot: word_slot, word_end: word_end, data: word_data};

  sbr_sample_buffer_fifo #(
      .WIDTH($bits(write_entry_t)),
      .DEPTH(WRITE_FIFO_DEPTH)
  ) u_write_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (word_valid && alloc_ok),
      .i_data (wfifo_in),
      .i_pop  (wfifo_pop),
      .o_valid(wfifo_valid),
      .o_data (wfifo_head),
      .o_full (wfifo_full)
  );

  // Lane requests
  for (genvar req = 0; req < NUM_REQ; req++) begin : g_req
    assign o_rd_ready[req] = i_rst_n && active_r && !req_valid_r[req] && 32'(credit_used_r[req]) < RESP_DEPTH;
    assign rd_accept[req] = i_rd_valid[req] && o_rd_ready[req];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        req_valid_r[req]   <= 1'b0;
        credit_used_r[req] <= '0;
      end else begin
        if (rd_accept[req]) req_valid_r[req] <= 1'b1;
        else if (req_grant[req]) req_valid_r[req] <= 1'b0;
        credit_used_r[req] <= credit_used_r[req] + CREDIT_W'(rd_accept[req]) -
            CREDIT_W'(i_rdata_pop[req]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_accept[req]) req_addr_r[req] <= lookup_addr[req];
    end

    sbr_sample_buffer_fifo #(
        .WIDTH($bits(buf_word_t)),
        .DEPTH(RESP_DEPTH)
    ) u_resp_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (resp_valid[req]),
        .i_data (resp_data[req]),
        .i_pop  (i_rdata_pop[req]),
        .o_valid(o_rdata_valid[req]),
        .o_data (o_rdata[req]),
        .o_full (resp_full[req])
    );
  end

  sbr_sample_buffer_banks u_banks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_write_valid  (wfifo_valid),
      .i_write_addr   (wfifo_head.addr),
      .i_write_data   (wfifo_head.data),
      .i_write_slot   (wfifo_head.slot),
      .i_write_end    (wfifo_head.word_end),
      .o_write_pop    (wfifo_pop),
      .i_req_valid    (req_valid_r),
      .i_req_addr     (req_addr_r),
      .o_req_grant    (req_grant),
      .o_written_valid(written_valid),
      .o_written_slot (written_slot),
      .o_written_step (written_step),
      .o_resp_valid   (resp_valid),
      .o_resp_data    (resp_data),
      .o_busy         (banks_busy)
  );

  // Written pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      written_r <= '0;
    end else begin
      if (written_valid) written_r[written_slot] <= written_step;
      if (i_sector_start_valid) written_r[i_sector_start.slot] <= '0;
    end
  end

  assign o_written = written_r;
  assign o_drained = write_idle && !wfifo_valid && (req_valid_r == '0) && !banks_busy &&
      !release_busy;

`ifndef SYNTHESIS
  // Checks
  for (genvar req = 0; req < NUM_REQ; req++) begin : g_check
    a_read_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      rd_accept[req] |-> {i_rd_word[req], WORD_SHIFT'(0)} < written_r[i_rd_slot[req]])
    else
      $error(
          "sbr_sample_buffer: requester %0d reads unwritten word %0d of slot %0d",
          req,
          i_rd_word[req],
          i_rd_slot[req]
      );

    a_read_mapped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      rd_accept[req] |-> lookup_mapped[req])
    else
      $error(
          "sbr_sample_buffer: requester %0d reads word %0d of slot %0d with no segment",
          req,
          i_rd_word[req],
          i_rd_slot[req]
      );

    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rd_valid[req] && !o_rd_ready[req] |=>
        i_rd_valid[req] && $stable(
        i_rd_slot[req]
    ) && $stable(
        i_rd_word[req]
    ))
    else $error("sbr_sample_buffer: requester %0d dropped or changed a waiting request", req);

    a_resp_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      resp_valid[req] |-> !resp_full[req])
    else $error("sbr_sample_buffer: response for requester %0d without room", req);

    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rdata_pop[req] |-> o_rdata_valid[req])
    else $error("sbr_sample_buffer: requester %0d pops an empty response FIFO", req);
  end

  a_write_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    word_valid && alloc_ok |-> !wfifo_full)
  else $error("sbr_sample_buffer: write FIFO overflow");

  a_written_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    written_valid && !(i_sector_start_valid && i_sector_start.slot == written_slot) |->
      written_step > written_r[written_slot])
  else $error("sbr_sample_buffer: written pointer of slot %0d moves back", written_slot);

  a_no_write_in_reset :
  assert property (@(posedge i_clk) !active_r |-> o_rd_ready == '0)
  else $error("sbr_sample_buffer: read port ready in reset");
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n && !i_clear) begin
      for (int req = 0; req < NUM_REQ; req++) begin
        assert (!rd_accept[req] || {i_rd_word[req], WORD_SHIFT'(0)} < written_r[i_rd_slot[req]]);
      end
    end
  end
`endif

endmodule
