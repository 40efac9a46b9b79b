// LLR unit: conversion lanes, retirement and both streams
module sbr_llr
  import sbr_pkg::*;
  import sbr_llr_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_clear,
    input  logic                                           i_drain,
    output logic                                           o_drained,
    /* verilator lint_off UNUSEDSIGNAL */
    // The unit takes nothing from the block-wide control.
    input  ctrl_t                                          i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eng_out_t    [ NUM_LANES-1:0]                   i_engine_out,
    input  side_t       [ NUM_LANES-1:0]                   i_side,
    input  logic        [ NUM_LANES-1:0]                   i_issue_valid,
    input  logic                                           i_issue_ctx,
    input  win_desc_t                                      i_issue_desc,
    input  sector_cfg_t [ NUM_SLOTS-1:0]                   i_sector_cfg,
    input  logic                                           i_retry_accept,
    input  logic                                           i_retire_valid,
    input  win_desc_t                                      i_retire_desc,
    output logic                                           o_rslot_free_valid,
    output logic        [   RSLOT_W-1:0]                   o_rslot_free,
    output logic        [ NUM_LANES-1:0][NUM_CONTEXTS-1:0] o_ctx_done,
    output logic                                           o_window_sent_valid,
    output win_desc_t                                      o_window_sent_desc,
    output logic        [          15:0]                   o_window_quality,
    output logic        [ NUM_LANES-1:0]                   o_dec_write_valid,
    output logic        [ NUM_LANES-1:0][      SLOT_W-1:0] o_dec_write_slot,
    output logic        [ NUM_LANES-1:0][      STEP_W-1:0] o_dec_write_step,
    output logic        [ NUM_LANES-1:0]                   o_dec_write_bit,
    output logic        [ NUM_SLOTS-1:0][      STEP_W-1:0] o_apr_avail,
    input  logic        [   NUM_REQ-1:0]                   i_apr_rd_valid,
    input  logic        [   NUM_REQ-1:0][      SLOT_W-1:0] i_apr_rd_slot,
    input  logic        [   NUM_REQ-1:0][             1:0] i_apr_rd_track,
    input  logic        [   NUM_REQ-1:0][      WORD_W-1:0] i_apr_rd_word,
    output logic        [   NUM_REQ-1:0]                   o_apr_rd_ready,
    output logic        [   NUM_REQ-1:0]                   o_apr_rdata_valid,
    output apr_word_t   [   NUM_REQ-1:0]                   o_apr_rdata,
    input  logic        [   NUM_REQ-1:0]                   i_apr_rdata_pop,
    output logic                                           o_llr_tvalid,
    input  logic                                           i_llr_tready,
    output logic        [  STREAM_W-1:0]                   o_llr_tdata,
    output logic                                           o_llr_tlast,
    output logic        [LLR_USER_W-1:0]                   o_llr_tuser,
    input  logic                                           i_apr_tvalid,
    output logic                                           o_apr_tready,
    input  logic        [  STREAM_W-1:0]                   i_apr_tdata,
    input  logic                                           i_apr_tlast,
    input  logic        [APR_USER_W-1:0]                   i_apr_tuser,
    output logic                                           o_ev_apr_discard
);

  logic [NUM_SLOTS-1:0][3:0] llr_scale;
  logic [NUM_REQ-1:0] word_valid;
  retire_word_t [NUM_REQ-1:0] word;
  logic [NUM_REQ-1:0] word_grant;
  logic retire_drained;
  logic apr_drained;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the final-packet flag of a sent beat is used.
  llr_user_t sent_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic final_beat;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_scale
    assign llr_scale[slot] = i_sector_cfg[slot].llr_scale;
  end

  // Conversion lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int REQ = NUM_CONTEXTS * lane;

    sbr_llr_lane u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_clear          (i_clear),
        .i_issue_valid    (i_issue_valid[lane]),
        .i_issue_ctx      (i_issue_ctx),
        .i_issue_desc     (i_issue_desc),
        .i_llr_scale      (llr_scale),
        .i_engine_out     (i_engine_out[lane]),
        .i_side           (i_side[lane]),
        .o_word_valid     (word_valid[REQ+:NUM_CONTEXTS]),
        .o_word           (word[REQ+:NUM_CONTEXTS]),
        .i_word_grant     (word_grant[REQ+:NUM_CONTEXTS]),
        .o_ctx_done       (o_ctx_done[lane]),
        .o_dec_write_valid(o_dec_write_valid[lane]),
        .o_dec_write_slot (o_dec_write_slot[lane]),
        .o_dec_write_step (o_dec_write_step[lane]),
        .o_dec_write_bit  (o_dec_write_bit[lane])
    );
  end

  // Retirement slots and the LLR stream
  sbr_llr_retire u_retire (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_drain            (i_drain),
      .o_drained          (retire_drained),
      .i_word_valid       (word_valid),
      .i_word             (word),
      .o_word_grant       (word_grant),
      .i_sector_cfg       (i_sector_cfg),
      .i_retire_valid     (i_retire_valid),
      .i_retire_desc      (i_retire_desc),
      .o_rslot_free_valid (o_rslot_free_valid),
      .o_rslot_free       (o_rslot_free),
      .o_window_sent_valid(o_window_sent_valid),
      .o_window_sent_desc (o_window_sent_desc),
      .o_window_quality   (o_window_quality),
      .o_llr_tvalid       (o_llr_tvalid),
      .i_llr_tready       (i_llr_tready),
      .o_llr_tdata        (o_llr_tdata),
      .o_llr_tlast        (o_llr_tlast),
      .o_llr_tuser        (o_llr_tuser)
  );

  // Last beat of a final packet
  assign sent_user  = llr_user_t'(o_llr_tuser);
  assign final_beat = o_llr_tvalid && i_llr_tready && o_llr_tlast && sent_user.final_packet;

  // A-priori stream and ring
  sbr_llr_apr u_apr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (i_clear),
      .i_drain          (i_drain),
      .o_drained        (apr_drained),
      .i_sector_cfg     (i_sector_cfg),
      .i_issue_desc     (i_issue_desc),
      .i_issue_valid    (i_issue_valid),
      .i_issue_ctx      (i_issue_ctx),
      .i_ctx_done       (o_ctx_done),
      .o_apr_avail      (o_apr_avail),
      .i_apr_rd_valid   (i_apr_rd_valid),
      .i_apr_rd_slot    (i_apr_rd_slot),
      .i_apr_rd_track   (i_apr_rd_track),
      .i_apr_rd_word    (i_apr_rd_word),
      .o_apr_rd_ready   (o_apr_rd_ready),
      .o_apr_rdata_valid(o_apr_rdata_valid),
      .o_apr_rdata      (o_apr_rdata),
      .i_apr_rdata_pop  (i_apr_rdata_pop),
      .i_final_beat     (final_beat),
      .i_retry_accept   (i_retry_accept),
      .i_apr_tvalid     (i_apr_tvalid),
      .o_apr_tready     (o_apr_tready),
      .i_apr_tdata      (i_apr_tdata),
      .i_apr_tlast      (i_apr_tlast),
      .i_apr_tuser      (i_apr_tuser),
      .o_ev_apr_discard (o_ev_apr_discard)
  );

  assign o_drained = retire_drained && apr_drained;

  // Checks
`ifndef SYNTHESIS
  // The registered read readies are undefined before the first edge, so their
  // reset check skips it.
  localparam logic [LLR_W-1:0] LLR_MOST_NEGATIVE = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam int TRACK_LAST = NUM_TRACKS - 1;

  logic checks_armed;
  logic ready_reset_r;
  llr_user_t beat_user;
  llr_user_t beat_key;
  llr_user_t last_key_r;
  logic [STEP_W-1:0] last_step_r;
  logic packet_open_r;
  logic beat_in_range;
  logic beat_step_word;

  initial checks_armed = 1'b0;

  always @(posedge i_clk) checks_armed <= 1'b1;

  always @(posedge i_clk) ready_reset_r <= !i_rst_n || i_clear;

  assign beat_user = llr_user_t'(o_llr_tuser);

  always_comb begin
    beat_in_range = 1'b1;
    for (int index = 0; index < BEAT_LLRS; index++) begin
      if (o_llr_tdata[LLR_W*index+:LLR_W] == LLR_MOST_NEGATIVE) beat_in_range = 1'b0;
    end
  end

  // Fields that a packet keeps on every beat
  always_comb begin
    beat_key              = beat_user;
    beat_key.step         = '0;
    beat_key.first        = 1'b0;
    beat_key.abort        = 1'b0;
    beat_key.final_packet = 1'b0;
  end

  assign beat_step_word = beat_user.step % STEP_W'(WORD_STEPS) == '0;

  // Packet of the accepted beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_open_r <= 1'b0;
    end else if (o_llr_tvalid && i_llr_tready) begin
      packet_open_r <= !o_llr_tlast;
      last_key_r    <= beat_key;
      last_step_r   <= beat_user.step;
    end
  end

  // LLR beats
  a_llr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_llr_tvalid |-> beat_in_range)
  else $error("sbr_llr: LLR of -128 on the stream");

  a_llr_step_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_llr_tvalid |-> beat_step_word)
  else $error("sbr_llr: beat step %0d not a multiple of 16", beat_user.step);

  a_llr_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_llr_tvalid |-> int'(beat_user.track) <= TRACK_LAST)
  else $error("sbr_llr: beat of track %0d", beat_user.track);

  a_llr_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_llr_tvalid |-> beat_user.first == !packet_open_r)
  else $error("sbr_llr: first flag %0d inside or outside a packet", beat_user.first);

  a_llr_packet_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_llr_tvalid && packet_open_r |->
      beat_key == last_key_r && beat_user.step == last_step_r + STEP_W'(WORD_STEPS))
  else $error("sbr_llr: beat at step %0d out of its packet", beat_user.step);

  // Soft reset
  a_packet_closed_at_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !packet_open_r)
  else $error("sbr_llr: clear inside an LLR packet");

  a_drained_streams_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_drained |-> !o_llr_tvalid && !o_apr_tready)
  else $error("sbr_llr: stream handshake after the drain");

  a_sent_frees_rslot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_window_sent_valid |-> o_rslot_free_valid && o_rslot_free == o_window_sent_desc.rslot)
  else $error("sbr_llr: window sent without its retirement slot");

  // Ring read ports
  a_apr_rd_ready_reset :
  assert property (@(posedge i_clk) disable iff (!checks_armed)
    ready_reset_r |-> o_apr_rd_ready == '0)
  else $error("sbr_llr: a-priori read ready in or just after a reset or clear");

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_check
    a_apr_rd_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_apr_rd_valid[req] && !o_apr_rd_ready[req] |=>
        i_apr_rd_valid[req] && $stable(
        {i_apr_rd_slot[req], i_apr_rd_track[req], i_apr_rd_word[req]}
    ))
    else $error("sbr_llr: a-priori read request %0d dropped or changed while waiting", req);
  end
`endif

endmodule
