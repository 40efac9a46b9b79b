// Cover point of the switch to the two-reader seeds
module tb_cover_fallback (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fallback,
    input logic i_active
);

  c_reader_fallback :
  cover property (@(posedge i_clk) i_rst_n && i_fallback);
  c_reader_fallback_mid_sector :
  cover property (@(posedge i_clk) i_rst_n && i_fallback && i_active);

endmodule
