// Cover point of a BMU context waiting for K
module tb_cover_bmu_lane #(
    parameter int CONTEXTS = 2
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [CONTEXTS-1:0] i_known,
    input logic [CONTEXTS-1:0] i_fetching,
    input logic [CONTEXTS-1:0] i_allowed,
    input logic [CONTEXTS-1:0] i_skip
);

  c_bmu_waits_for_k :
  cover property (@(posedge i_clk) i_rst_n && |(i_known & i_fetching & ~i_allowed & ~i_skip));

endmodule
