// Cover points of the defect monitor's reader detectors
module tb_cover_defect_reader #(
    parameter int LANES = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_counts,
    input logic [LANES-1:0] i_asperity,
    input logic [LANES-1:0] i_dropout,
    input logic             i_failed
);

  c_asperity :
  cover property (@(posedge i_clk) i_rst_n && i_counts && |i_asperity);
  c_dropout :
  cover property (@(posedge i_clk) i_rst_n && i_counts && |i_dropout);
  c_reader_failed :
  cover property (@(posedge i_clk) i_rst_n && $rose(i_failed));

endmodule
