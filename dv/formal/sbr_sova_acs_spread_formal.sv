// Formal harness for the ACS metric-spread proof
module sbr_sova_acs_spread_formal
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
(
    input logic                                              i_rst_n,
    input logic                                              i_clear,
    input logic                                              i_valid,
    input logic                                              i_ctx,
    input logic                                              i_pair,
    input logic                                              i_start,
    input logic [NUM_STATES-1:0][MAX_BRANCHES-1:0][BM_W-1:0] i_bm
);

  // The gated stages sample their enables on the falling edge, so the inputs
  // are registered here to keep them stable over the whole cycle.
  logic                                              rst_n_r = 1'b0;
  logic                                              clear_r;
  logic                                              valid_r;
  logic                                              ctx_r;
  logic                                              pair_r;
  logic                                              start_r;
  logic [NUM_STATES-1:0][MAX_BRANCHES-1:0][BM_W-1:0] bm_r;
  logic                                              init_r = 1'b1;
  logic                                              clk;

  sbr_formal_clock u_clock (.o_clk(clk));

  always_ff @(posedge clk) begin
    init_r  <= 1'b0;
    rst_n_r <= i_rst_n && !init_r;
    clear_r <= i_clear;
    valid_r <= i_valid;
    ctx_r   <= i_ctx;
    pair_r  <= i_pair;
    start_r <= i_start;
    bm_r    <= i_bm;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sbr_sova_acs u_acs (
      .i_clk      (clk),
      .i_rst_n    (rst_n_r),
      .i_clear    (clear_r),
      .i_valid    (valid_r),
      .i_ctx      (ctx_r),
      .i_pair     (pair_r),
      .i_start    (start_r),
      .i_bm       (bm_r),
      .o_valid    (),
      .o_ctx      (),
      .o_pair     (),
      .o_next_ctx (),
      .o_next_pair(),
      .o_survivor (),
      .o_delta    (),
      .o_metric   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
