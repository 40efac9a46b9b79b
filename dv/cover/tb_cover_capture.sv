// Cover points of the capture writer: write backpressure, error responses, overrun
module tb_cover_capture (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_awvalid,
    input logic       i_awready,
    input logic       i_wvalid,
    input logic       i_wready,
    input logic       i_bvalid,
    input logic       i_bready,
    input logic [1:0] i_bresp,
    input logic       i_overrun
);

  c_backpressure_axi_write_address :
  cover property (@(posedge i_clk) i_rst_n && i_awvalid && !i_awready);
  c_backpressure_axi_write_data :
  cover property (@(posedge i_clk) i_rst_n && i_wvalid && !i_wready);
  c_capture_error_response :
  cover property (@(posedge i_clk) i_rst_n && i_bvalid && i_bready && i_bresp != 2'b00);
  c_capture_overrun :
  cover property (@(posedge i_clk) i_rst_n && $rose(i_overrun));

endmodule
