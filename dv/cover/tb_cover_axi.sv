// Cover points of the AXI manager: backpressure on each channel it drives, error responses
module tb_cover_axi (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_arvalid,
    input logic       i_arready,
    input logic       i_awvalid,
    input logic       i_awready,
    input logic       i_wvalid,
    input logic       i_wready,
    input logic       i_bvalid,
    input logic       i_bready,
    input logic [1:0] i_bresp,
    input logic       i_ev_nbr_error,
    input logic       i_capture_overrun
);

  c_backpressure_axi_read_address :
  cover property (@(posedge i_clk) i_rst_n && i_arvalid && !i_arready);
  c_backpressure_axi_write_address :
  cover property (@(posedge i_clk) i_rst_n && i_awvalid && !i_awready);
  c_backpressure_axi_write_data :
  cover property (@(posedge i_clk) i_rst_n && i_wvalid && !i_wready);
  c_neighbor_error_response : cover property (@(posedge i_clk) i_rst_n && i_ev_nbr_error);
  c_capture_error_response :
  cover property (@(posedge i_clk) i_rst_n && i_bvalid && i_bready && i_bresp != 2'b00);
  c_capture_overrun : cover property (@(posedge i_clk) i_rst_n && $rose(i_capture_overrun));

endmodule
