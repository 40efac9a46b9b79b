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
      .i_apr_tvalid     (i_apr_tvalid),
      .o_apr_tready     (o_apr_tready),
      .i_apr_tdata      (i_apr_tdata),
      .i_apr_tlast      (i_apr_tlast),
      .i_apr_tuser      (i_apr_tuser),
      .o_ev_apr_discard (o_ev_apr_discard)
  );

  assign o_drained = retire_drained && apr_drained;

endmodule
