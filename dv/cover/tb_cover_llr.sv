// Cover points of the decoder streams
module tb_cover_llr (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_llr_tvalid,
    input logic i_llr_tready,
    input logic i_apr_tvalid,
    input logic i_apr_tready,
    input logic i_ev_apr_discard
);

  c_backpressure_llr :
  cover property (@(posedge i_clk) i_rst_n && i_llr_tvalid && !i_llr_tready);
  c_backpressure_apriori :
  cover property (@(posedge i_clk) i_rst_n && i_apr_tvalid && !i_apr_tready);
  c_apriori_discard :
  cover property (@(posedge i_clk) i_rst_n && i_ev_apr_discard);

endmodule
