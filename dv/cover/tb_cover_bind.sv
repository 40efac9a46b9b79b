// Cover modules bound into the RTL. A bind whose target is not in a build is ignored.

bind sbr_sync tb_cover_sync u_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_start_valid      (o_sector_start_valid),
    .i_start_mode       (o_sector_start.cmd.mode),
    .i_start_nbr_enable (o_sector_start.cmd.nbr_enable),
    .i_start_nbr_in_time(o_sector_start.nbr_in_time),
    .i_end_valid        (o_sector_end_valid),
    .i_sync_fail        (o_sector_end.sync_fail),
    .i_abort_lock       (o_sector_end.abort_lock),
    .i_abort_servo      (o_sector_end.abort_servo),
    .i_abort_overflow   (o_sector_end.abort_overflow),
    .i_abort_read_gate  (o_sector_end.abort_read_gate),
    .i_ev_cmd_empty     (o_ev_cmd_empty)
);

bind sbr_defect_reader tb_cover_defect_reader #(
    .LANES(LANES)
) u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_counts  (counts),
    .i_asperity(asperity_r[1]),
    .i_dropout (dropout),
    .i_failed  (o_failed)
);

bind sbr_defect tb_cover_fallback u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_fallback(o_fallback),
    .i_active  (i_seq.active)
);

bind sbr_bmu_lane tb_cover_bmu_lane #(
    .CONTEXTS(NUM_CONTEXTS)
) u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_known   (known_r),
    .i_fetching({g_fetch[1].u_nbr_fetch.active_r, g_fetch[0].u_nbr_fetch.active_r}),
    .i_allowed (nbr_allowed),
    .i_skip    ({skip[1][1], skip[0][1]})
);

bind sbr_scheduler tb_cover_scheduler u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_issue          (|o_issue_valid),
    .i_issue_pass     (o_issue_desc.pass),
    .i_retry_valid    (i_retry_valid),
    .i_retry_ready    (o_retry_ready),
    .i_retry_release  (i_retry.release_hold),
    .i_ev_retry_reject(o_ev_retry_reject)
);

bind sbr_llr tb_cover_llr u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_llr_tvalid    (o_llr_tvalid),
    .i_llr_tready    (i_llr_tready),
    .i_apr_tvalid    (i_apr_tvalid),
    .i_apr_tready    (o_apr_tready),
    .i_ev_apr_discard(o_ev_apr_discard)
);

bind sbr_axi tb_cover_axi u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_arvalid     (o_axi_arvalid),
    .i_arready     (i_axi_arready),
    .i_ev_nbr_error(o_ev_nbr_error)
);

bind sbr_capture tb_cover_capture u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awvalid(o_axi_awvalid),
    .i_awready(i_axi_awready),
    .i_wvalid (o_axi_wvalid),
    .i_wready (i_axi_wready),
    .i_bvalid (i_axi_bvalid),
    .i_bready (o_axi_bready),
    .i_bresp  (i_axi_bresp),
    .i_overrun(o_status.overrun)
);

bind sbr_regs tb_cover_regs u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_access(i_psel && i_penable && o_pready),
    .i_slverr(o_pslverr)
);

bind sbr_top tb_cover_top #(
    .LANES   (NUM_LANES),
    .CONTEXTS(NUM_CONTEXTS)
) u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_drain        (drain),
    .i_sector_active(seq.active),
    .i_llr_tvalid   (o_llr_tvalid),
    .i_capture_busy (capture_status.busy),
    .i_fetch_busy   (o_axi_arvalid || o_axi_rready && i_axi_rvalid),
    .i_issue_valid  (issue_valid),
    .i_issue_ctx    (issue_ctx),
    .i_ctx_done     (ctx_done)
);
