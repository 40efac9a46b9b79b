// Retirement checks bound into every sbr_llr_retire of a build
bind sbr_llr_retire sbr_llr_retire_check u_retire_check (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_clear            (i_clear),
    .i_drain            (i_drain),
    .i_word_valid       (i_word_valid),
    .i_word             (i_word),
    .i_word_grant       (o_word_grant),
    .i_retire_valid     (i_retire_valid),
    .i_retire_desc      (i_retire_desc),
    .i_rslot_free_valid (o_rslot_free_valid),
    .i_rslot_free       (o_rslot_free),
    .i_window_sent_valid(o_window_sent_valid),
    .i_window_sent_desc (o_window_sent_desc),
    .i_llr_tvalid       (o_llr_tvalid),
    .i_llr_tready       (i_llr_tready),
    .i_llr_tlast        (o_llr_tlast),
    .i_llr_tuser        (o_llr_tuser)
);
