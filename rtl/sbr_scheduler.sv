// Window scheduler. The sector table runs each slot's passes, a window
// generator per slot and kind tiles the pass, and the issue stage sends the
// best ready window to a free engine context with a retirement slot. Sent
// windows drive releases and status records, and the decision store feeds
// T0 decisions from lower to upper windows in three-track mode.
module sbr_scheduler
  import sbr_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_clear,
    input  logic                                            i_drain,
    output logic                                            o_drained,
    // Block control has no effect on window issue, so a sector in flight
    // always finishes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                                           i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            i_sector_start_valid,
    input  sector_start_t                                   i_sector_start,
    input  logic                                            i_sector_end_valid,
    input  sector_end_t                                     i_sector_end,
    output logic                                            o_slot_free_valid,
    output logic          [   SLOT_W-1:0]                   o_slot_free,
    input  logic                                            i_slot_take,
    input  logic                                            i_policy_valid,
    input  logic          [   SLOT_W-1:0]                   i_policy_slot,
    input  retry_policy_t                                   i_policy,
    input  logic                                            i_retry_valid,
    input  retry_t                                          i_retry,
    output logic                                            o_retry_ready,
    input  logic          [NUM_SLOTS-1:0][      STEP_W-1:0] i_buf_written,
    input  logic          [NUM_SLOTS-1:0][      STEP_W-1:0] i_apr_avail,
    input  logic          [NUM_SLOTS-1:0][      STEP_W-1:0] i_nbr_error_bits,
    output sector_cfg_t   [NUM_SLOTS-1:0]                   o_sector_cfg,
    output logic          [NUM_LANES-1:0]                   o_issue_valid,
    output logic                                            o_issue_ctx,
    output win_desc_t                                       o_issue_desc,
    input  logic          [NUM_LANES-1:0][NUM_CONTEXTS-1:0] i_ctx_done,
    output logic                                            o_retire_valid,
    output win_desc_t                                       o_retire_desc,
    input  logic                                            i_rslot_free_valid,
    input  logic          [  RSLOT_W-1:0]                   i_rslot_free,
    input  logic                                            i_window_sent_valid,
    input  win_desc_t                                       i_window_sent_desc,
    input  logic          [         15:0]                   i_window_quality,
    input  logic          [NUM_LANES-1:0]                   i_dec_write_valid,
    input  logic          [NUM_LANES-1:0][      SLOT_W-1:0] i_dec_write_slot,
    input  logic          [NUM_LANES-1:0][      STEP_W-1:0] i_dec_write_step,
    input  logic          [NUM_LANES-1:0]                   i_dec_write_bit,
    input  logic          [  NUM_REQ-1:0]                   i_dec_rd_valid,
    input  logic          [  NUM_REQ-1:0][      SLOT_W-1:0] i_dec_rd_slot,
    input  logic          [  NUM_REQ-1:0][      WORD_W-1:0] i_dec_rd_word,
    output logic          [  NUM_REQ-1:0]                   o_dec_rd_ready,
    output logic          [  NUM_REQ-1:0]                   o_dec_rdata_valid,
    output logic          [  NUM_REQ-1:0][  WORD_STEPS-1:0] o_dec_rdata,
    input  logic          [  NUM_REQ-1:0]                   i_dec_rdata_pop,
    output logic                                            o_release_valid,
    output logic          [   SLOT_W-1:0]                   o_release_slot,
    output logic          [   STEP_W-1:0]                   o_release_step,
    output logic                                            o_status_valid,
    output status_t                                         o_status,
    input  logic                                            i_status_ready,
    output logic                                            o_ev_retry_reject
);

  localparam int COUNT_W = 10;
  localparam int NUM_GEN = 2 * NUM_SLOTS;

  // Passes
  logic        [NUM_SLOTS-1:0]              pass_start;
  logic        [NUM_SLOTS-1:0][        1:0] kind_enable;
  logic        [NUM_SLOTS-1:0]              run;
  pass_e       [NUM_SLOTS-1:0]              pass;
  logic        [NUM_SLOTS-1:0][        1:0] iteration;
  logic        [NUM_SLOTS-1:0]              apriori;
  logic        [NUM_SLOTS-1:0][        1:0] rank;
  sector_cfg_t [NUM_SLOTS-1:0]              cfg;

  // Window generators
  logic        [  NUM_GEN-1:0]              gen_pending;
  logic        [  NUM_GEN-1:0]              gen_all_issued;
  logic        [  NUM_GEN-1:0][COUNT_W-1:0] gen_issued;
  logic        [  NUM_GEN-1:0][ STEP_W-1:0] gen_first_step;
  logic        [  NUM_GEN-1:0][ STEP_W-1:0] gen_core_first;
  logic        [  NUM_GEN-1:0][ STEP_W-1:0] gen_core_last;
  logic        [  NUM_GEN-1:0][ STEP_W-1:0] gen_last_step;
  logic        [  NUM_GEN-1:0]              gen_last_window;
  logic        [  NUM_GEN-1:0]              gen_issue;

  // Decision store and status
  logic        [NUM_SLOTS-1:0][COUNT_W-1:0] query_window;
  logic        [NUM_SLOTS-1:0]              query_clear;
  logic        [NUM_SLOTS-1:0]              dec_ok;
  logic        [NUM_SLOTS-1:0]              dec_busy;
  logic                                     dec_idle;
  logic        [NUM_SLOTS-1:0]              status_req;
  logic                                     status_accept;
  logic        [   SLOT_W-1:0]              status_slot;
  logic        [NUM_SLOTS-1:0]              nbr_in_time;
  sector_end_t [NUM_SLOTS-1:0]              end_record;
  logic        [NUM_SLOTS-1:0][       15:0] quality;
  logic        [NUM_SLOTS-1:0]              mode_three;
  logic        [NUM_SLOTS-1:0]              nbr_enable;
  mode_e       [NUM_SLOTS-1:0]              mode;
  logic        [NUM_SLOTS-1:0][ STEP_W-1:0] data_len;
  logic                                     issue_busy;
  logic        [NUM_SLOTS-1:0]              abort_known;
  logic        [NUM_SLOTS-1:0][ STEP_W-1:0] end_step;

  sbr_scheduler_sector_table #(
      .COUNT_W(COUNT_W)
  ) u_sector_table (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_drain             (i_drain),
      .i_sector_start_valid(i_sector_start_valid),
      .i_sector_start      (i_sector_start),
      .i_sector_end_valid  (i_sector_end_valid),
      .i_sector_end        (i_sector_end),
      .i_buf_written       (i_buf_written),
      .o_sector_cfg        (cfg),
      .o_slot_free_valid   (o_slot_free_valid),
      .o_slot_free         (o_slot_free),
      .i_slot_take         (i_slot_take),
      .i_policy_valid      (i_policy_valid),
      .i_policy_slot       (i_policy_slot),
      .i_policy            (i_policy),
      .i_retry_valid       (i_retry_valid),
      .i_retry             (i_retry),
      .o_retry_ready       (o_retry_ready),
      .o_ev_retry_reject   (o_ev_retry_reject),
      .o_pass_start        (pass_start),
      .o_kind_enable       (kind_enable),
      .o_run               (run),
      .o_pass              (pass),
      .o_iteration         (iteration),
      .o_apriori           (apriori),
      .o_rank              (rank),
      .i_all_issued        (gen_all_issued),
      .i_issued            (gen_issued),
      .i_dec_busy          (dec_busy),
      .i_window_sent_valid (i_window_sent_valid),
      .i_window_sent_desc  (i_window_sent_desc),
      .i_window_quality    (i_window_quality),
      .o_release_valid     (o_release_valid),
      .o_release_slot      (o_release_slot),
      .o_release_step      (o_release_step),
      .o_status_req        (status_req),
      .i_status_accept     (status_accept),
      .i_status_slot       (status_slot),
      .o_nbr_in_time       (nbr_in_time),
      .o_end_record        (end_record),
      .o_quality           (quality)
  );

  assign o_sector_cfg = cfg;

  // One generator per slot and kind, kind 1 tiles upper windows
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    for (genvar kind = 0; kind < 2; kind++) begin : g_kind
      sbr_scheduler_tiler #(
          .UPPER  (kind == 1),
          .COUNT_W(COUNT_W)
      ) u_tiler (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_clear      (i_clear),
          .i_start      (pass_start[slot]),
          .i_enable     (kind_enable[slot][kind]),
          .i_data_len   (cfg[slot].data_len),
          .i_abort_known(abort_known[slot]),
          .i_end_step   (end_step[slot]),
          .i_issue      (gen_issue[2*slot+kind]),
          .o_pending    (gen_pending[2*slot+kind]),
          .o_all_issued (gen_all_issued[2*slot+kind]),
          .o_issued     (gen_issued[2*slot+kind]),
          .o_first_step (gen_first_step[2*slot+kind]),
          .o_core_first (gen_core_first[2*slot+kind]),
          .o_core_last  (gen_core_last[2*slot+kind]),
          .o_last_step  (gen_last_step[2*slot+kind]),
          .o_last_window(gen_last_window[2*slot+kind])
      );
    end

    // Next upper window, whose first decision words must be complete
    assign query_window[slot] = gen_issued[2*slot+1];
    assign query_clear[slot]  = gen_issue[2*slot+1];
    assign mode[slot]         = cfg[slot].mode;
    assign mode_three[slot]   = cfg[slot].mode == MODE_THREE;
    assign nbr_enable[slot]   = cfg[slot].nbr_enable;
    assign data_len[slot]     = cfg[slot].data_len;
    assign abort_known[slot]  = cfg[slot].ended && cfg[slot].aborted;
    assign end_step[slot]     = cfg[slot].end_step;
  end

  sbr_scheduler_issue #(
      .COUNT_W(COUNT_W)
  ) u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (i_clear),
      .i_drain           (i_drain),
      .i_run             (run),
      .i_pass            (pass),
      .i_iteration       (iteration),
      .i_apriori         (apriori),
      .i_mode            (mode),
      .i_nbr_enable      (nbr_enable),
      .i_data_len        (data_len),
      .i_rank            (rank),
      .i_buf_written     (i_buf_written),
      .i_apr_avail       (i_apr_avail),
      .i_dec_ok          (dec_ok),
      .i_pending         (gen_pending),
      .i_all_issued      (gen_all_issued),
      .i_issued          (gen_issued),
      .i_first_step      (gen_first_step),
      .i_core_first      (gen_core_first),
      .i_core_last       (gen_core_last),
      .i_last_step       (gen_last_step),
      .i_last_window     (gen_last_window),
      .o_gen_issue       (gen_issue),
      .i_ctx_done        (i_ctx_done),
      .i_rslot_free_valid(i_rslot_free_valid),
      .i_rslot_free      (i_rslot_free),
      .o_issue_valid     (o_issue_valid),
      .o_issue_ctx       (o_issue_ctx),
      .o_issue_desc      (o_issue_desc),
      .o_retire_valid    (o_retire_valid),
      .o_retire_desc     (o_retire_desc),
      .o_busy            (issue_busy)
  );

  sbr_scheduler_decisions #(
      .COUNT_W(COUNT_W)
  ) u_decisions (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_sector_start_valid(i_sector_start_valid),
      .i_sector_start      (i_sector_start),
      .i_pass_start        (pass_start),
      .i_abort_known       (abort_known),
      .i_end_step          (end_step),
      .i_write_valid       (i_dec_write_valid),
      .i_write_slot        (i_dec_write_slot),
      .i_write_step        (i_dec_write_step),
      .i_write_bit         (i_dec_write_bit),
      .i_rd_valid          (i_dec_rd_valid),
      .i_rd_slot           (i_dec_rd_slot),
      .i_rd_word           (i_dec_rd_word),
      .o_rd_ready          (o_dec_rd_ready),
      .o_rdata_valid       (o_dec_rdata_valid),
      .o_rdata             (o_dec_rdata),
      .i_rdata_pop         (i_dec_rdata_pop),
      .i_query_window      (query_window),
      .i_query_clear       (query_clear),
      .o_query_ok          (dec_ok),
      .o_slot_busy         (dec_busy),
      .o_idle              (dec_idle)
  );

  sbr_scheduler_status u_status (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_status_req    (status_req),
      .i_sector_cfg    (cfg),
      .i_nbr_in_time   (nbr_in_time),
      .i_end_record    (end_record),
      .i_quality       (quality),
      .i_pass          (pass),
      .i_iteration     (iteration),
      .i_nbr_error_bits(i_nbr_error_bits),
      .o_status_valid  (o_status_valid),
      .o_status        (o_status),
      .i_status_ready  (i_status_ready),
      .o_accept        (status_accept),
      .o_accept_slot   (status_slot)
  );

  assign o_drained = !issue_busy && dec_idle;

`ifndef SYNTHESIS
  // Checks
  a_issue_in_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_issue_valid != '0 && o_issue_desc.sub == SUB_UPPER |-> mode_three[o_issue_desc.slot])
  else $error("sbr_scheduler: upper window issued outside three-track mode");

  a_retire_follows_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_issue_valid != '0 |=> o_retire_valid && o_retire_desc == $past(
      o_issue_desc
  ))
  else $error("sbr_scheduler: retirement order differs from issue order");
`endif

endmodule
