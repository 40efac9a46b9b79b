// Branch-metric unit: one lane in front of each engine
module sbr_bmu
  import sbr_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_clear,
    input  logic        [NUM_LANES-1:0]                 i_issue_valid,
    input  logic                                        i_issue_ctx,
    input  win_desc_t                                   i_issue_desc,
    input  sector_cfg_t [NUM_SLOTS-1:0]                 i_sector_cfg,
    input  logic        [NUM_SLOTS-1:0][    STEP_W-1:0] i_buf_written,
    input  logic        [NUM_SLOTS-1:0][    STEP_W-1:0] i_nbr_written,
    output logic        [  NUM_REQ-1:0]                 o_buf_rd_valid,
    output logic        [  NUM_REQ-1:0][    SLOT_W-1:0] o_buf_rd_slot,
    output logic        [  NUM_REQ-1:0][    WORD_W-1:0] o_buf_rd_word,
    input  logic        [  NUM_REQ-1:0]                 i_buf_rd_ready,
    input  logic        [  NUM_REQ-1:0]                 i_buf_rdata_valid,
    input  buf_word_t   [  NUM_REQ-1:0]                 i_buf_rdata,
    output logic        [  NUM_REQ-1:0]                 o_buf_rdata_pop,
    output logic        [  NUM_REQ-1:0]                 o_nbr_rd_valid,
    output logic        [  NUM_REQ-1:0][    SLOT_W-1:0] o_nbr_rd_slot,
    output logic        [  NUM_REQ-1:0][    WORD_W-1:0] o_nbr_rd_word,
    input  logic        [  NUM_REQ-1:0]                 i_nbr_rd_ready,
    input  logic        [  NUM_REQ-1:0]                 i_nbr_rdata_valid,
    input  nbr_word_t   [  NUM_REQ-1:0]                 i_nbr_rdata,
    output logic        [  NUM_REQ-1:0]                 o_nbr_rdata_pop,
    output logic        [  NUM_REQ-1:0]                 o_dec_rd_valid,
    output logic        [  NUM_REQ-1:0][    SLOT_W-1:0] o_dec_rd_slot,
    output logic        [  NUM_REQ-1:0][    WORD_W-1:0] o_dec_rd_word,
    input  logic        [  NUM_REQ-1:0]                 i_dec_rd_ready,
    input  logic        [  NUM_REQ-1:0]                 i_dec_rdata_valid,
    input  logic        [  NUM_REQ-1:0][WORD_STEPS-1:0] i_dec_rdata,
    output logic        [  NUM_REQ-1:0]                 o_dec_rdata_pop,
    output logic        [  NUM_REQ-1:0]                 o_apr_rd_valid,
    output logic        [  NUM_REQ-1:0][    SLOT_W-1:0] o_apr_rd_slot,
    output logic        [  NUM_REQ-1:0][           1:0] o_apr_rd_track,
    output logic        [  NUM_REQ-1:0][    WORD_W-1:0] o_apr_rd_word,
    input  logic        [  NUM_REQ-1:0]                 i_apr_rd_ready,
    input  logic        [  NUM_REQ-1:0]                 i_apr_rdata_valid,
    input  apr_word_t   [  NUM_REQ-1:0]                 i_apr_rdata,
    output logic        [  NUM_REQ-1:0]                 o_apr_rdata_pop,
    output eng_in_t     [NUM_LANES-1:0]                 o_engine_in,
    output side_t       [NUM_LANES-1:0]                 o_side
);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int REQ = NUM_CONTEXTS * lane;

    sbr_bmu_lane u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_clear          (i_clear),
        .i_issue_valid    (i_issue_valid[lane]),
        .i_issue_ctx      (i_issue_ctx),
        .i_issue_desc     (i_issue_desc),
        .i_sector_cfg     (i_sector_cfg),
        .i_buf_written    (i_buf_written),
        .i_nbr_written    (i_nbr_written),
        .o_buf_rd_valid   (o_buf_rd_valid[REQ+:NUM_CONTEXTS]),
        .o_buf_rd_slot    (o_buf_rd_slot[REQ+:NUM_CONTEXTS]),
        .o_buf_rd_word    (o_buf_rd_word[REQ+:NUM_CONTEXTS]),
        .i_buf_rd_ready   (i_buf_rd_ready[REQ+:NUM_CONTEXTS]),
        .i_buf_rdata_valid(i_buf_rdata_valid[REQ+:NUM_CONTEXTS]),
        .i_buf_rdata      (i_buf_rdata[REQ+:NUM_CONTEXTS]),
        .o_buf_rdata_pop  (o_buf_rdata_pop[REQ+:NUM_CONTEXTS]),
        .o_nbr_rd_valid   (o_nbr_rd_valid[REQ+:NUM_CONTEXTS]),
        .o_nbr_rd_slot    (o_nbr_rd_slot[REQ+:NUM_CONTEXTS]),
        .o_nbr_rd_word    (o_nbr_rd_word[REQ+:NUM_CONTEXTS]),
        .i_nbr_rd_ready   (i_nbr_rd_ready[REQ+:NUM_CONTEXTS]),
        .i_nbr_rdata_valid(i_nbr_rdata_valid[REQ+:NUM_CONTEXTS]),
        .i_nbr_rdata      (i_nbr_rdata[REQ+:NUM_CONTEXTS]),
        .o_nbr_rdata_pop  (o_nbr_rdata_pop[REQ+:NUM_CONTEXTS]),
        .o_dec_rd_valid   (o_dec_rd_valid[REQ+:NUM_CONTEXTS]),
        .o_dec_rd_slot    (o_dec_rd_slot[REQ+:NUM_CONTEXTS]),
        .o_dec_rd_word    (o_dec_rd_word[REQ+:NUM_CONTEXTS]),
        .i_dec_rd_ready   (i_dec_rd_ready[REQ+:NUM_CONTEXTS]),
        .i_dec_rdata_valid(i_dec_rdata_valid[REQ+:NUM_CONTEXTS]),
        .i_dec_rdata      (i_dec_rdata[REQ+:NUM_CONTEXTS]),
        .o_dec_rdata_pop  (o_dec_rdata_pop[REQ+:NUM_CONTEXTS]),
        .o_apr_rd_valid   (o_apr_rd_valid[REQ+:NUM_CONTEXTS]),
        .o_apr_rd_slot    (o_apr_rd_slot[REQ+:NUM_CONTEXTS]),
        .o_apr_rd_track   (o_apr_rd_track[REQ+:NUM_CONTEXTS]),
        .o_apr_rd_word    (o_apr_rd_word[REQ+:NUM_CONTEXTS]),
        .i_apr_rd_ready   (i_apr_rd_ready[REQ+:NUM_CONTEXTS]),
        .i_apr_rdata_valid(i_apr_rdata_valid[REQ+:NUM_CONTEXTS]),
        .i_apr_rdata      (i_apr_rdata[REQ+:NUM_CONTEXTS]),
        .o_apr_rdata_pop  (o_apr_rdata_pop[REQ+:NUM_CONTEXTS]),
        .o_engine         (o_engine_in[lane]),
        .o_side           (o_side[lane])
    );
  end

`ifndef SYNTHESIS
  // Checks
  a_issue_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(i_issue_valid))
  else $error("window issued to more than one lane");
`endif

endmodule
