// Cover points of the neighbor fetch: read backpressure and error responses
module tb_cover_axi (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_arvalid,
    input logic i_arready,
    input logic i_ev_nbr_error
);

  c_backpressure_axi_read_address :
  cover property (@(posedge i_clk) i_rst_n && i_arvalid && !i_arready);
  c_neighbor_error_response :
  cover property (@(posedge i_clk) i_rst_n && i_ev_nbr_error);

endmodule
