// Cover point of a refused register access
module tb_cover_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_access,
    input logic i_slverr
);

  c_apb_slverr :
  cover property (@(posedge i_clk) i_rst_n && i_access && i_slverr);

endmodule
