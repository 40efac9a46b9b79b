// Formal harness for the ACS metric-spread proof
module sbr_sova_acs_spread_formal
  import sbr_pkg::*;
#(
    parameter bit PAIR          = 1'b1,
    parameter int TRELLIS_W     = STATE_W,
    parameter int LOWER_W       = STATE_W / 2,
    parameter int METRIC_W      = PM_W,
    parameter int BRANCH_W      = BM_W,
    parameter int BRANCH_MAX_1T = BM_MAX_1T,
    parameter int BRANCH_MAX_2T = BM_MAX_2T
) (
    input logic                                                    i_rst_n,
    input logic                                                    i_clear,
    input logic                                                    i_valid,
    input logic                                                    i_ctx,
    input logic                                                    i_start,
    input logic [2**TRELLIS_W-1:0][MAX_BRANCHES-1:0][BRANCH_W-1:0] i_bm
);

  localparam int HALF_RANGE = 2 ** (METRIC_W - 1);
  localparam int UPPER_W = TRELLIS_W - LOWER_W;
  localparam int MEMORY = !PAIR ? TRELLIS_W : (LOWER_W > UPPER_W) ? LOWER_W : UPPER_W;
  localparam int BRANCH_MAX = PAIR ? BRANCH_MAX_2T : BRANCH_MAX_1T;

  // The candidate compares are exact only while the widest pair bound and one
  // more branch metric stay below half the modulo range.
  if ((MEMORY + 1) * BRANCH_MAX >= HALF_RANGE) begin : g_limit
    $error("metric window and branch metric reach half the modulo range");
  end

  // The gated stages sample their enables on the falling edge, so the inputs
  // are registered here to keep them stable over the whole cycle.
  logic                                                    rst_n_r = 1'b0;
  logic                                                    clear_r;
  logic                                                    valid_r;
  logic                                                    ctx_r;
  logic                                                    start_r;
  logic [2**TRELLIS_W-1:0][MAX_BRANCHES-1:0][BRANCH_W-1:0] bm_r;
  logic                                                    init_r = 1'b1;
  logic                                                    clk;

  sbr_formal_clock u_clock (.o_clk(clk));

  always_ff @(posedge clk) begin
    init_r  <= 1'b0;
    rst_n_r <= i_rst_n && !init_r;
    clear_r <= i_clear;
    valid_r <= i_valid;
    ctx_r   <= i_ctx;
    start_r <= i_start;
    bm_r    <= i_bm;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sbr_sova_acs #(
      .TRELLIS_W    (TRELLIS_W),
      .LOWER_W      (LOWER_W),
      .METRIC_W     (METRIC_W),
      .BRANCH_W     (BRANCH_W),
      .BRANCH_MAX_1T(BRANCH_MAX_1T),
      .BRANCH_MAX_2T(BRANCH_MAX_2T)
  ) u_acs (
      .i_clk      (clk),
      .i_rst_n    (rst_n_r),
      .i_clear    (clear_r),
      .i_valid    (valid_r),
      .i_ctx      (ctx_r),
      .i_pair     (PAIR),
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
