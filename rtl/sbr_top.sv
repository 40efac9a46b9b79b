// Saraburi-TDMR top level, instances and wiring only
module sbr_top
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AFE
    input  logic [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_sample,
    input  logic                                         i_read_gate,
    input  logic                                         i_servo_gate,
    output logic [    PHASE_W-1:0]                       o_afe_phase,
    output logic [     FREQ_W-1:0]                       o_afe_freq,

    // APB4
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pready,
    output logic                    o_apb_pslverr,

    // LLR stream to the decoder
    output logic                  o_llr_tvalid,
    input  logic                  i_llr_tready,
    output logic [  STREAM_W-1:0] o_llr_tdata,
    output logic                  o_llr_tlast,
    output logic [LLR_USER_W-1:0] o_llr_tuser,

    // A-priori stream from the decoder
    input  logic                  i_apr_tvalid,
    output logic                  o_apr_tready,
    input  logic [  STREAM_W-1:0] i_apr_tdata,
    input  logic                  i_apr_tlast,
    input  logic [APR_USER_W-1:0] i_apr_tuser,

    // AXI4 manager
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [             7:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic                    o_axi_awlock,
    output logic [             3:0] o_axi_awcache,
    output logic [             2:0] o_axi_awprot,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready,
    output logic [    AXI_ID_W-1:0] o_axi_arid,
    output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [             7:0] o_axi_arlen,
    output logic [             2:0] o_axi_arsize,
    output logic [             1:0] o_axi_arburst,
    output logic                    o_axi_arlock,
    output logic [             3:0] o_axi_arcache,
    output logic [             2:0] o_axi_arprot,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    input  logic [    AXI_ID_W-1:0] i_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [             1:0] i_axi_rresp,
    input  logic                    i_axi_rlast,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready,

    output logic o_irq
);

  // Control, drain and events
  ctrl_t                            ctrl;
  logic                             drain;
  logic                             clear;
  logic            [ NUM_DRAIN-1:0] drained;
  logic            [NUM_EVENTS-1:0] events;
  logic                             ev_cmd_empty;
  logic                             ev_sync_fail;
  logic                             ev_abort;
  logic                             ev_overflow;
  logic                             ev_nbr_error;
  logic                             ev_apr_discard;
  logic                             ev_retry_reject;
  logic                             ev_reader_fail;
  capture_cfg_t                     capture_cfg;
  capture_status_t                  capture_status;

  assign events[EV_CMD_EMPTY]    = ev_cmd_empty;
  assign events[EV_SYNC_FAIL]    = ev_sync_fail;
  assign events[EV_ABORT]        = ev_abort;
  assign events[EV_OVERFLOW]     = ev_overflow;
  assign events[EV_NBR_ERROR]    = ev_nbr_error;
  assign events[EV_APR_DISCARD]  = ev_apr_discard;
  assign events[EV_RETRY_REJECT] = ev_retry_reject;
  assign events[EV_READER_FAIL]  = ev_reader_fail;

  // Command preparation
  logic                                                        slot_free_valid;
  logic          [     SLOT_W-1:0]                             slot_free;
  logic                                                        slot_take;
  logic                                                        cmd_valid;
  cmd_t                                                        cmd;
  zone_cfg_t                                                   cmd_zone;
  logic          [     SLOT_W-1:0]                             cmd_slot;
  logic                                                        cmd_pop;
  logic                                                        fetch_valid;
  logic          [     SLOT_W-1:0]                             fetch_slot;
  logic          [ AXI_ADDR_W-1:0]                             fetch_addr;
  logic          [     STEP_W-1:0]                             fetch_len;
  logic                                                        fetch_ready;
  logic                                                        retry_valid;
  retry_t                                                      retry;
  logic                                                        retry_ready;
  logic                                                        retry_accept;
  logic                                                        status_valid;
  status_t                                                     status;
  logic                                                        status_ready;

  // Sample path
  zone_cfg_t                                                   zone_active;
  seq_t                                                        seq;
  logic          [NUM_READERS-1:0][       LANES-1:0][FE_W-1:0] fe_sample;
  logic          [NUM_READERS-1:0][       LANES-1:0]           fe_clip;
  logic                                                        fe_valid;
  logic          [ NUM_TRACKS-1:0][       LANES-1:0][EQ_W-1:0] eq_sample;
  logic          [ NUM_TRACKS-1:0][       LANES-1:0]           eq_decision;
  logic          [ NUM_TRACKS-1:0][       LANES-1:0][EQ_W-1:0] eq_error;
  logic                                                        eq_valid;
  logic          [ NUM_TRACKS-1:0][       VAR_W-1:0]           eq_var;
  logic          [ NUM_TRACKS-1:0][       MSE_W-1:0]           eq_mse;
  logic                                                        loop_hold;
  logic          [      LANES-1:0]                             erase;
  logic          [NUM_READERS-1:0]                             reader_failed;
  logic                                                        fallback;
  logic                                                        defect_event;
  logic                                                        lock_lost;
  logic                                                        stream_start;
  logic          [     SLOT_W-1:0]                             stream_slot;
  logic          [     STEP_W-1:0]                             stream_step;
  logic          [      LANES-1:0]                             stream_bits;

  // Sector records and buffer writes
  logic                                                        sector_start_valid;
  sector_start_t                                               sector_start;
  logic                                                        sector_end_valid;
  sector_end_t                                                 sector_end;
  logic                                                        buf_write_valid;
  buf_write_t                                                  buf_write;
  logic                                                        buf_overflow;
  logic          [  NUM_SLOTS-1:0][      STEP_W-1:0]           buf_written;
  logic                                                        release_valid;
  logic          [     SLOT_W-1:0]                             release_slot;
  logic          [     STEP_W-1:0]                             release_step;
  logic          [  NUM_SLOTS-1:0]                             nbr_complete;
  logic          [  NUM_SLOTS-1:0][      STEP_W-1:0]           nbr_written;
  logic          [  NUM_SLOTS-1:0][      STEP_W-1:0]           nbr_error_bits;

  // Window issue and retirement
  sector_cfg_t   [  NUM_SLOTS-1:0]                             sector_cfg;
  logic          [  NUM_LANES-1:0]                             issue_valid;
  logic                                                        issue_ctx;
  win_desc_t                                                   issue_desc;
  logic          [  NUM_LANES-1:0][NUM_CONTEXTS-1:0]           ctx_done;
  logic                                                        retire_valid;
  win_desc_t                                                   retire_desc;
  logic                                                        rslot_free_valid;
  logic          [    RSLOT_W-1:0]                             rslot_free;
  logic                                                        window_sent_valid;
  win_desc_t                                                   window_sent_desc;
  logic          [           15:0]                             window_quality;
  logic          [  NUM_SLOTS-1:0][      STEP_W-1:0]           apr_avail;

  // Lane reads of the buffer, neighbor bits, decision store and a-priori ring
  logic          [    NUM_REQ-1:0]                             buf_rd_valid;
  logic          [    NUM_REQ-1:0][      SLOT_W-1:0]           buf_rd_slot;
  logic          [    NUM_REQ-1:0][      WORD_W-1:0]           buf_rd_word;
  logic          [    NUM_REQ-1:0]                             buf_rd_ready;
  logic          [    NUM_REQ-1:0]                             buf_rdata_valid;
  buf_word_t     [    NUM_REQ-1:0]                             buf_rdata;
  logic          [    NUM_REQ-1:0]                             buf_rdata_pop;
  logic          [    NUM_REQ-1:0]                             nbr_rd_valid;
  logic          [    NUM_REQ-1:0][      SLOT_W-1:0]           nbr_rd_slot;
  logic          [    NUM_REQ-1:0][      WORD_W-1:0]           nbr_rd_word;
  logic          [    NUM_REQ-1:0]                             nbr_rd_ready;
  logic          [    NUM_REQ-1:0]                             nbr_rdata_valid;
  nbr_word_t     [    NUM_REQ-1:0]                             nbr_rdata;
  logic          [    NUM_REQ-1:0]                             nbr_rdata_pop;
  logic          [    NUM_REQ-1:0]                             dec_rd_valid;
  logic          [    NUM_REQ-1:0][      SLOT_W-1:0]           dec_rd_slot;
  logic          [    NUM_REQ-1:0][      WORD_W-1:0]           dec_rd_word;
  logic          [    NUM_REQ-1:0]                             dec_rd_ready;
  logic          [    NUM_REQ-1:0]                             dec_rdata_valid;
  logic          [    NUM_REQ-1:0][  WORD_STEPS-1:0]           dec_rdata;
  logic          [    NUM_REQ-1:0]                             dec_rdata_pop;
  logic          [    NUM_REQ-1:0]                             apr_rd_valid;
  logic          [    NUM_REQ-1:0][      SLOT_W-1:0]           apr_rd_slot;
  logic          [    NUM_REQ-1:0][             1:0]           apr_rd_track;
  logic          [    NUM_REQ-1:0][      WORD_W-1:0]           apr_rd_word;
  logic          [    NUM_REQ-1:0]                             apr_rd_ready;
  logic          [    NUM_REQ-1:0]                             apr_rdata_valid;
  apr_word_t     [    NUM_REQ-1:0]                             apr_rdata;
  logic          [    NUM_REQ-1:0]                             apr_rdata_pop;

  // Engines and decision-store writes
  eng_in_t       [  NUM_LANES-1:0]                             engine_in;
  eng_out_t      [  NUM_LANES-1:0]                             engine_out;
  side_t         [  NUM_LANES-1:0]                             side;
  logic          [  NUM_LANES-1:0]                             dec_write_valid;
  logic          [  NUM_LANES-1:0][      SLOT_W-1:0]           dec_write_slot;
  logic          [  NUM_LANES-1:0][      STEP_W-1:0]           dec_write_step;
  logic          [  NUM_LANES-1:0]                             dec_write_bit;

  sbr_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_paddr          (i_apb_paddr),
      .i_psel           (i_apb_psel),
      .i_penable        (i_apb_penable),
      .i_pwrite         (i_apb_pwrite),
      .i_pwdata         (i_apb_pwdata),
      .i_pstrb          (i_apb_pstrb),
      .i_pprot          (i_apb_pprot),
      .o_prdata         (o_apb_prdata),
      .o_pready         (o_apb_pready),
      .o_pslverr        (o_apb_pslverr),
      .o_ctrl           (ctrl),
      .o_drain          (drain),
      .i_drained        (drained),
      .o_clear          (clear),
      .o_capture_cfg    (capture_cfg),
      .i_capture_status (capture_status),
      .i_slot_free_valid(slot_free_valid),
      .i_slot_free      (slot_free),
      .o_slot_take      (slot_take),
      .o_cmd_valid      (cmd_valid),
      .o_cmd            (cmd),
      .o_cmd_zone       (cmd_zone),
      .o_cmd_slot       (cmd_slot),
      .i_cmd_pop        (cmd_pop),
      .o_fetch_valid    (fetch_valid),
      .o_fetch_slot     (fetch_slot),
      .o_fetch_addr     (fetch_addr),
      .o_fetch_len      (fetch_len),
      .i_fetch_ready    (fetch_ready),
      .o_retry_valid    (retry_valid),
      .o_retry          (retry),
      .i_retry_ready    (retry_ready),
      .i_status_valid   (status_valid),
      .i_status         (status),
      .o_status_ready   (status_ready),
      .i_events         (events),
      .i_reader_failed  (reader_failed),
      .o_irq            (o_irq)
  );

  sbr_frontend u_frontend (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_adc_sample   (i_adc_sample),
      .i_servo_gate   (i_servo_gate),
      .i_zone         (zone_active),
      .i_seq          (seq),
      .i_hold         (loop_hold),
      .i_reader_failed(reader_failed),
      .i_eq_decision  (eq_decision),
      .i_eq_error     (eq_error),
      .i_eq_valid     (eq_valid),
      .o_sample       (fe_sample),
      .o_clip         (fe_clip),
      .o_valid        (fe_valid)
  );

  sbr_timing u_timing (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_zone       (zone_active),
      .i_seq        (seq),
      .i_hold       (loop_hold),
      .i_servo_gate (i_servo_gate),
      .i_fe_sample  (fe_sample),
      .i_fe_valid   (fe_valid),
      .i_eq_sample  (eq_sample),
      .i_eq_error   (eq_error),
      .i_eq_decision(eq_decision),
      .i_eq_valid   (eq_valid),
      .o_afe_phase  (o_afe_phase),
      .o_afe_freq   (o_afe_freq),
      .o_lock_lost  (lock_lost)
  );

  sbr_sync u_sync (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained[DRAIN_SYNC]),
      .i_ctrl              (ctrl),
      .i_read_gate         (i_read_gate),
      .i_servo_gate        (i_servo_gate),
      .i_cmd_valid         (cmd_valid),
      .i_cmd               (cmd),
      .i_cmd_zone          (cmd_zone),
      .i_cmd_slot          (cmd_slot),
      .o_cmd_pop           (cmd_pop),
      .o_zone              (zone_active),
      .o_seq               (seq),
      .i_eq_sample         (eq_sample),
      .i_eq_decision       (eq_decision),
      .i_eq_valid          (eq_valid),
      .i_eq_var            (eq_var),
      .i_eq_mse            (eq_mse),
      .i_erase             (erase),
      .i_defect_event      (defect_event),
      .i_reader_failed     (reader_failed),
      .i_lock_lost         (lock_lost),
      .i_nbr_complete      (nbr_complete),
      .i_buf_overflow      (buf_overflow),
      .o_sector_start_valid(sector_start_valid),
      .o_sector_start      (sector_start),
      .o_sector_end_valid  (sector_end_valid),
      .o_sector_end        (sector_end),
      .o_buf_write_valid   (buf_write_valid),
      .o_buf_write         (buf_write),
      .o_ev_cmd_empty      (ev_cmd_empty),
      .o_ev_sync_fail      (ev_sync_fail),
      .o_ev_abort          (ev_abort),
      .o_ev_overflow       (ev_overflow)
  );

  sbr_equalizer u_equalizer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_zone         (zone_active),
      .i_seq          (seq),
      .i_fe_sample    (fe_sample),
      .i_fe_valid     (fe_valid),
      .i_hold         (loop_hold),
      .i_reader_failed(reader_failed),
      .i_fallback     (fallback),
      .o_stream_start (stream_start),
      .o_stream_slot  (stream_slot),
      .o_stream_step  (stream_step),
      .i_stream_bits  (stream_bits),
      .o_eq_sample    (eq_sample),
      .o_eq_decision  (eq_decision),
      .o_eq_error     (eq_error),
      .o_eq_valid     (eq_valid),
      .o_var          (eq_var),
      .o_mse          (eq_mse)
  );

  sbr_defect u_defect (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_ctrl          (ctrl),
      .i_zone          (zone_active),
      .i_seq           (seq),
      .i_adc_sample    (i_adc_sample),
      .i_fe_sample     (fe_sample),
      .i_fe_clip       (fe_clip),
      .i_fe_valid      (fe_valid),
      .o_loop_hold     (loop_hold),
      .o_erase         (erase),
      .o_reader_failed (reader_failed),
      .o_fallback      (fallback),
      .o_defect_event  (defect_event),
      .o_ev_reader_fail(ev_reader_fail)
  );

  sbr_sample_buffer u_buffer (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained[DRAIN_BUFFER]),
      .i_write_valid       (buf_write_valid),
      .i_write             (buf_write),
      .i_sector_start_valid(sector_start_valid),
      .i_sector_start      (sector_start),
      .i_sector_end_valid  (sector_end_valid),
      .i_sector_end        (sector_end),
      .o_overflow          (buf_overflow),
      .o_written           (buf_written),
      .i_release_valid     (release_valid),
      .i_release_slot      (release_slot),
      .i_release_step      (release_step),
      .i_rd_valid          (buf_rd_valid),
      .i_rd_slot           (buf_rd_slot),
      .i_rd_word           (buf_rd_word),
      .o_rd_ready          (buf_rd_ready),
      .o_rdata_valid       (buf_rdata_valid),
      .o_rdata             (buf_rdata),
      .i_rdata_pop         (buf_rdata_pop)
  );

  sbr_scheduler u_scheduler (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained[DRAIN_SCHEDULER]),
      .i_ctrl              (ctrl),
      .i_sector_start_valid(sector_start_valid),
      .i_sector_start      (sector_start),
      .i_sector_end_valid  (sector_end_valid),
      .i_sector_end        (sector_end),
      .o_slot_free_valid   (slot_free_valid),
      .o_slot_free         (slot_free),
      .i_slot_take         (slot_take),
      .i_policy_valid      (cmd_valid),
      .i_policy_slot       (cmd_slot),
      .i_policy            (cmd_zone.retry),
      .i_retry_valid       (retry_valid),
      .i_retry             (retry),
      .o_retry_ready       (retry_ready),
      .i_buf_written       (buf_written),
      .i_apr_avail         (apr_avail),
      .i_nbr_error_bits    (nbr_error_bits),
      .o_sector_cfg        (sector_cfg),
      .o_issue_valid       (issue_valid),
      .o_issue_ctx         (issue_ctx),
      .o_issue_desc        (issue_desc),
      .i_ctx_done          (ctx_done),
      .o_retire_valid      (retire_valid),
      .o_retire_desc       (retire_desc),
      .i_rslot_free_valid  (rslot_free_valid),
      .i_rslot_free        (rslot_free),
      .i_window_sent_valid (window_sent_valid),
      .i_window_sent_desc  (window_sent_desc),
      .i_window_quality    (window_quality),
      .i_dec_write_valid   (dec_write_valid),
      .i_dec_write_slot    (dec_write_slot),
      .i_dec_write_step    (dec_write_step),
      .i_dec_write_bit     (dec_write_bit),
      .i_dec_rd_valid      (dec_rd_valid),
      .i_dec_rd_slot       (dec_rd_slot),
      .i_dec_rd_word       (dec_rd_word),
      .o_dec_rd_ready      (dec_rd_ready),
      .o_dec_rdata_valid   (dec_rdata_valid),
      .o_dec_rdata         (dec_rdata),
      .i_dec_rdata_pop     (dec_rdata_pop),
      .o_release_valid     (release_valid),
      .o_release_slot      (release_slot),
      .o_release_step      (release_step),
      .o_status_valid      (status_valid),
      .o_status            (status),
      .i_status_ready      (status_ready),
      .o_ev_retry_reject   (ev_retry_reject)
  );

  sbr_bmu u_bmu (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (clear),
      .i_issue_valid    (issue_valid),
      .i_issue_ctx      (issue_ctx),
      .i_issue_desc     (issue_desc),
      .i_sector_cfg     (sector_cfg),
      .i_buf_written    (buf_written),
      .i_nbr_written    (nbr_written),
      .o_buf_rd_valid   (buf_rd_valid),
      .o_buf_rd_slot    (buf_rd_slot),
      .o_buf_rd_word    (buf_rd_word),
      .i_buf_rd_ready   (buf_rd_ready),
      .i_buf_rdata_valid(buf_rdata_valid),
      .i_buf_rdata      (buf_rdata),
      .o_buf_rdata_pop  (buf_rdata_pop),
      .o_nbr_rd_valid   (nbr_rd_valid),
      .o_nbr_rd_slot    (nbr_rd_slot),
      .o_nbr_rd_word    (nbr_rd_word),
      .i_nbr_rd_ready   (nbr_rd_ready),
      .i_nbr_rdata_valid(nbr_rdata_valid),
      .i_nbr_rdata      (nbr_rdata),
      .o_nbr_rdata_pop  (nbr_rdata_pop),
      .o_dec_rd_valid   (dec_rd_valid),
      .o_dec_rd_slot    (dec_rd_slot),
      .o_dec_rd_word    (dec_rd_word),
      .i_dec_rd_ready   (dec_rd_ready),
      .i_dec_rdata_valid(dec_rdata_valid),
      .i_dec_rdata      (dec_rdata),
      .o_dec_rdata_pop  (dec_rdata_pop),
      .o_apr_rd_valid   (apr_rd_valid),
      .o_apr_rd_slot    (apr_rd_slot),
      .o_apr_rd_track   (apr_rd_track),
      .o_apr_rd_word    (apr_rd_word),
      .i_apr_rd_ready   (apr_rd_ready),
      .i_apr_rdata_valid(apr_rdata_valid),
      .i_apr_rdata      (apr_rdata),
      .o_apr_rdata_pop  (apr_rdata_pop),
      .o_engine_in      (engine_in),
      .o_side           (side)
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    sbr_sova_engine u_engine (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear),
        .i_step (engine_in[engine]),
        .o_step (engine_out[engine])
    );
  end

  // Retry handshake, for the a-priori port
  assign retry_accept = retry_valid && retry_ready;

  sbr_llr u_llr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear),
      .i_drain            (drain),
      .o_drained          (drained[DRAIN_LLR]),
      .i_ctrl             (ctrl),
      .i_engine_out       (engine_out),
      .i_side             (side),
      .i_issue_valid      (issue_valid),
      .i_issue_ctx        (issue_ctx),
      .i_issue_desc       (issue_desc),
      .i_sector_cfg       (sector_cfg),
      .i_retry_accept     (retry_accept),
      .i_retire_valid     (retire_valid),
      .i_retire_desc      (retire_desc),
      .o_rslot_free_valid (rslot_free_valid),
      .o_rslot_free       (rslot_free),
      .o_ctx_done         (ctx_done),
      .o_window_sent_valid(window_sent_valid),
      .o_window_sent_desc (window_sent_desc),
      .o_window_quality   (window_quality),
      .o_dec_write_valid  (dec_write_valid),
      .o_dec_write_slot   (dec_write_slot),
      .o_dec_write_step   (dec_write_step),
      .o_dec_write_bit    (dec_write_bit),
      .o_apr_avail        (apr_avail),
      .i_apr_rd_valid     (apr_rd_valid),
      .i_apr_rd_slot      (apr_rd_slot),
      .i_apr_rd_track     (apr_rd_track),
      .i_apr_rd_word      (apr_rd_word),
      .o_apr_rd_ready     (apr_rd_ready),
      .o_apr_rdata_valid  (apr_rdata_valid),
      .o_apr_rdata        (apr_rdata),
      .i_apr_rdata_pop    (apr_rdata_pop),
      .o_llr_tvalid       (o_llr_tvalid),
      .i_llr_tready       (i_llr_tready),
      .o_llr_tdata        (o_llr_tdata),
      .o_llr_tlast        (o_llr_tlast),
      .o_llr_tuser        (o_llr_tuser),
      .i_apr_tvalid       (i_apr_tvalid),
      .o_apr_tready       (o_apr_tready),
      .i_apr_tdata        (i_apr_tdata),
      .i_apr_tlast        (i_apr_tlast),
      .i_apr_tuser        (i_apr_tuser),
      .o_ev_apr_discard   (ev_apr_discard)
  );

  sbr_axi u_axi (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained[DRAIN_AXI]),
      .i_ctrl              (ctrl),
      .i_fetch_valid       (fetch_valid),
      .i_fetch_slot        (fetch_slot),
      .i_fetch_addr        (fetch_addr),
      .i_fetch_len         (fetch_len),
      .o_fetch_ready       (fetch_ready),
      .i_sector_start_valid(sector_start_valid),
      .i_sector_start      (sector_start),
      .o_nbr_complete      (nbr_complete),
      .o_nbr_written       (nbr_written),
      .o_nbr_error_bits    (nbr_error_bits),
      .i_rd_valid          (nbr_rd_valid),
      .i_rd_slot           (nbr_rd_slot),
      .i_rd_word           (nbr_rd_word),
      .o_rd_ready          (nbr_rd_ready),
      .o_rdata_valid       (nbr_rdata_valid),
      .o_rdata             (nbr_rdata),
      .i_rdata_pop         (nbr_rdata_pop),
      .i_stream_start      (stream_start),
      .i_stream_slot       (stream_slot),
      .i_stream_step       (stream_step),
      .o_stream_bits       (stream_bits),
      .o_ev_nbr_error      (ev_nbr_error),
      .i_capture_cfg       (capture_cfg),
      .o_capture_status    (capture_status),
      .i_seq               (seq),
      .i_adc_sample        (i_adc_sample),
      .i_fe_sample         (fe_sample),
      .i_eq_sample         (eq_sample),
      .o_axi_awid          (o_axi_awid),
      .o_axi_awaddr        (o_axi_awaddr),
      .o_axi_awlen         (o_axi_awlen),
      .o_axi_awsize        (o_axi_awsize),
      .o_axi_awburst       (o_axi_awburst),
      .o_axi_awlock        (o_axi_awlock),
      .o_axi_awcache       (o_axi_awcache),
      .o_axi_awprot        (o_axi_awprot),
      .o_axi_awvalid       (o_axi_awvalid),
      .i_axi_awready       (i_axi_awready),
      .o_axi_wdata         (o_axi_wdata),
      .o_axi_wstrb         (o_axi_wstrb),
      .o_axi_wlast         (o_axi_wlast),
      .o_axi_wvalid        (o_axi_wvalid),
      .i_axi_wready        (i_axi_wready),
      .i_axi_bid           (i_axi_bid),
      .i_axi_bresp         (i_axi_bresp),
      .i_axi_bvalid        (i_axi_bvalid),
      .o_axi_bready        (o_axi_bready),
      .o_axi_arid          (o_axi_arid),
      .o_axi_araddr        (o_axi_araddr),
      .o_axi_arlen         (o_axi_arlen),
      .o_axi_arsize        (o_axi_arsize),
      .o_axi_arburst       (o_axi_arburst),
      .o_axi_arlock        (o_axi_arlock),
      .o_axi_arcache       (o_axi_arcache),
      .o_axi_arprot        (o_axi_arprot),
      .o_axi_arvalid       (o_axi_arvalid),
      .i_axi_arready       (i_axi_arready),
      .i_axi_rid           (i_axi_rid),
      .i_axi_rdata         (i_axi_rdata),
      .i_axi_rresp         (i_axi_rresp),
      .i_axi_rlast         (i_axi_rlast),
      .i_axi_rvalid        (i_axi_rvalid),
      .o_axi_rready        (o_axi_rready)
  );

  // Checks
`ifndef SYNTHESIS
  localparam int APR_HOLD = sbr_llr_pkg::APR_HOLD;
  localparam int FINAL_AGE_W = $clog2(APR_HOLD + 2);

  // Registered outputs have no defined value before the first edge, so the
  // reset check skips it.
  logic checks_armed;
  logic reset_held_r;
  logic llr_beat_sector;
  logic llr_final_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag, epoch and final flag of a beat are checked.
  llr_user_t llr_beat_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SLOTS-1:0][FINAL_AGE_W-1:0] final_age_r;
  logic [NUM_SLOTS-1:0] cfg_valid_r;
  logic [NUM_SLOTS-1:0] cfg_pending_r;
  logic [NUM_SLOTS-1:0][1:0] cfg_iterations_r;
  logic [NUM_SLOTS-1:0] pass_shown;
  logic retry_accept_r;
  logic [TAG_W-1:0] retry_tag_r;
  logic [NUM_SLOTS-1:0] retry_shown;

  initial checks_armed = 1'b0;

  always @(posedge i_clk) checks_armed <= 1'b1;

  always @(posedge i_clk) reset_held_r <= !i_rst_n;

  assign llr_beat_user = llr_user_t'(o_llr_tuser);

  // Sector of the LLR beat on the stream
  always_comb begin
    llr_beat_sector = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (sector_cfg[slot].valid && sector_cfg[slot].tag == llr_beat_user.tag
          && sector_cfg[slot].epoch == llr_beat_user.epoch)
        llr_beat_sector = 1'b1;
    end
  end

  // Pass completion seen by the LLR unit
  // The a-priori port is held for APR_HOLD cycles after a final LLR packet,
  // and a completed pass must reach sector_cfg within them. final_age_r counts
  // the cycles since the slot's last final beat, up to APR_HOLD + 1.
  assign llr_final_beat = o_llr_tvalid && i_llr_tready && o_llr_tlast && llr_beat_user.final_packet;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!i_rst_n || clear) begin
        final_age_r[slot] <= FINAL_AGE_W'(APR_HOLD + 1);
      end else if (llr_final_beat && sector_cfg[slot].valid
          && sector_cfg[slot].tag == llr_beat_user.tag
          && sector_cfg[slot].epoch == llr_beat_user.epoch) begin
        final_age_r[slot] <= FINAL_AGE_W'(1);
      end else if (final_age_r[slot] <= FINAL_AGE_W'(APR_HOLD)) begin
        final_age_r[slot] <= final_age_r[slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      cfg_valid_r      <= '0;
      cfg_pending_r    <= '0;
      cfg_iterations_r <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        cfg_valid_r[slot]      <= sector_cfg[slot].valid;
        cfg_pending_r[slot]    <= sector_cfg[slot].apr_pending;
        cfg_iterations_r[slot] <= sector_cfg[slot].iterations_done;
      end
    end
  end

  // A retry sets apr_pending with its own retry number, a pass completion
  // with 0. A drain ends every sector as aborted, and the pass that a waiting
  // sector then runs moves iterations_done with no final beat before it. An
  // aborted sector never takes a-priori data, so its passes are left out.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      pass_shown[slot] = sector_cfg[slot].valid && cfg_valid_r[slot]
          && !sector_cfg[slot].aborted
          && ((sector_cfg[slot].apr_pending && !cfg_pending_r[slot]
               && sector_cfg[slot].apr_retry == '0)
              || sector_cfg[slot].iterations_done != cfg_iterations_r[slot]);
      retry_shown[slot] = sector_cfg[slot].valid && cfg_valid_r[slot]
          && sector_cfg[slot].apr_pending && !cfg_pending_r[slot]
          && sector_cfg[slot].apr_retry != '0;
    end
  end

  // Retry seen by the LLR unit
  // The a-priori port is held only in the cycle of the retry handshake, so a
  // retry with a-priori input must reach sector_cfg in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      retry_accept_r <= 1'b0;
      retry_tag_r    <= '0;
    end else begin
      retry_accept_r <= retry_accept;
      retry_tag_r    <= retry.tag;
    end
  end

  // Ports in reset
  a_reset_ports_idle :
  assert property (@(posedge i_clk) disable iff (!checks_armed)
    reset_held_r && !i_rst_n |->
      !o_apb_pready && !o_apr_tready && !o_llr_tvalid && !o_axi_awvalid && !o_axi_wvalid &&
      !o_axi_arvalid && !o_axi_bready && !o_axi_rready)
  else $error("sbr_top: port handshake during reset");

  // Units working on one sector
  a_llr_beat_in_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) o_llr_tvalid |-> llr_beat_sector)
  else $error("sbr_top: LLR beat of tag %0d outside every live sector", llr_beat_user.tag);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    a_decision_in_sector :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      dec_write_valid[lane] |-> sector_cfg[dec_write_slot[lane]].valid)
    else $error("sbr_top: lane %0d writes a decision of free slot %0d", lane, dec_write_slot[lane]);
  end

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_req_check
    a_buffer_read_in_sector :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      buf_rd_valid[req] |-> sector_cfg[buf_rd_slot[req]].valid)
    else $error("sbr_top: requester %0d reads samples of free slot %0d", req, buf_rd_slot[req]);

    a_neighbor_read_in_sector :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      nbr_rd_valid[req] |-> sector_cfg[nbr_rd_slot[req]].valid)
    else $error("sbr_top: requester %0d reads neighbors of free slot %0d", req, nbr_rd_slot[req]);

    a_apriori_read_in_sector :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      apr_rd_valid[req] |-> sector_cfg[apr_rd_slot[req]].valid)
    else $error("sbr_top: requester %0d reads a-priori of free slot %0d", req, apr_rd_slot[req]);
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_check
    a_pass_within_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      pass_shown[slot] |-> final_age_r[slot] <= FINAL_AGE_W'(APR_HOLD))
    else $error("sbr_top: pass of slot %0d reached the LLR unit after the a-priori hold", slot);

    a_retry_after_handshake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      retry_shown[slot] |-> retry_accept_r && retry_tag_r == sector_cfg[slot].tag)
    else $error("sbr_top: retry of slot %0d not shown in the cycle after its handshake", slot);
  end
`endif

endmodule
