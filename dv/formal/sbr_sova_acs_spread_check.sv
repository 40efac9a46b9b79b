// Environment and induction helpers of the ACS metric-spread proof
module sbr_sova_acs_spread_check
  import sbr_pkg::*;
#(
    parameter int TRELLIS_W     = STATE_W,
    parameter int LOWER_W       = STATE_W / 2,
    parameter int METRIC_W      = PM_W,
    parameter int BRANCH_W      = BM_W,
    parameter int BRANCH_MAX_1T = BM_MAX_1T,
    parameter int BRANCH_MAX_2T = BM_MAX_2T
) (
    input logic                                                    i_clk,
    input logic                                                    i_rst_n,
    input logic                                                    i_valid,
    input logic                                                    i_ctx,
    input logic                                                    i_pair,
    input logic                                                    i_start,
    input logic [2**TRELLIS_W-1:0][MAX_BRANCHES-1:0][BRANCH_W-1:0] i_bm,
    input logic [2**TRELLIS_W-1:0][MAX_BRANCHES-1:0][METRIC_W-1:0] i_cand,
    input logic [2**TRELLIS_W-1:0]                                 i_low,
    input logic [2**TRELLIS_W-1:0]                                 i_high,
    input logic                                                    i_stage1_valid,
    input logic                                                    i_stage1_ctx,
    input logic                                                    i_stage1_pair,
    input logic                                                    i_stage1_start,
    input logic                                                    i_stage1_in_limit,
    input logic                                                    i_stage1_bounded,
    input logic                                                    i_candidates_ok,
    input logic                                                    i_stage2_valid,
    input logic                                                    i_stage2_ctx,
    input logic [NUM_CONTEXTS-1:0]                                 i_bounded,
    input logic [NUM_CONTEXTS-1:0]                                 i_trellis,
    input logic [NUM_CONTEXTS-1:0]                                 i_pairs_ok,
    input logic [NUM_CONTEXTS-1:0][2**TRELLIS_W-1:0][METRIC_W-1:0] i_metric_held
);

  localparam int STATES = 2 ** TRELLIS_W;
  localparam int UPPER_W = TRELLIS_W - LOWER_W;
  localparam int WINDOW_1T = TRELLIS_W * BRANCH_MAX_1T;
  localparam int WINDOW_2T = ((LOWER_W > UPPER_W) ? LOWER_W : UPPER_W) * BRANCH_MAX_2T;
  localparam bit ROUND_1T = 3 * WINDOW_1T >= 2 ** METRIC_W;
  localparam bit ROUND_2T = 3 * WINDOW_2T >= 2 ** METRIC_W;

  function automatic int branch_max(input logic pair);
    return pair ? BRANCH_MAX_2T : BRANCH_MAX_1T;
  endfunction

  function automatic logic less(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b);
    logic [METRIC_W-1:0] difference;
    difference = a - b;
    return difference[METRIC_W-1];
  endfunction

  // Some metric has every metric within the window above it
  function automatic logic within_window(input logic [STATES-1:0][METRIC_W-1:0] metrics,
                                         input int window);
    logic any_base;
    logic all_above;
    logic [METRIC_W-1:0] difference;
    any_base = 1'b0;
    for (int base = 0; base < STATES; base++) begin
      all_above = 1'b1;
      for (int state = 0; state < STATES; state++) begin
        difference = metrics[state] - metrics[base];
        if (difference > METRIC_W'(window)) all_above = 1'b0;
      end
      if (all_above) any_base = 1'b1;
    end
    return any_base;
  endfunction

  // Contexts that started a window since reset
  logic [NUM_CONTEXTS-1:0] started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) started_r <= '0;
    else if (i_stage1_valid && i_stage1_start) started_r[i_stage1_ctx] <= 1'b1;
  end

  // Environment
  // The harness holds i_pair for the whole run. A context steps again two
  // cycles later at the earliest and starts a window before it continues.
  always_comb begin
    if (i_valid) begin
      for (int state = 0; state < STATES; state++) begin
        for (int m = 0; m < MAX_BRANCHES; m++) begin
          if (i_pair || m < 2) assume (int'(i_bm[state][m]) <= branch_max(i_pair));
        end
      end
      assume (!(i_stage1_valid && i_stage1_ctx == i_ctx));
      if (!i_start) assume (started_r[i_ctx]);
    end
  end

  // The design's pair and candidate bounds, checked every solver step. Their
  // clocked forms in the design are only sampled at rising edges, which leaves
  // the induction without them in the cycle that a metric write depends on.
  always_comb begin
    if (i_rst_n) begin
      assert (&i_pairs_ok);
      if (i_stage1_valid && i_stage1_bounded) assert (i_candidates_ok);
    end
  end

  // Induction helpers
  // The design's own flags of bounded windows follow the started contexts,
  // and stage one holds a compared step of the run's trellis. Taken modulo,
  // the pair bounds leave room for metrics spread round the whole range once
  // three times the widest bound reaches it (3 x 800 against 2048 in the product's
  // one-track trellis). Such a trellis also keeps every metric within the
  // widest bound above one of them. The small runs leave this out because it
  // follows from the pair bounds there and slows the two-track run by half.
  always_comb begin
    if (i_rst_n) begin
      assert (i_bounded == started_r);
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (started_r[c]) begin
          assert (i_trellis[c] == i_pair);
          if (i_pair ? ROUND_2T : ROUND_1T)
            assert (within_window(i_metric_held[c], i_pair ? WINDOW_2T : WINDOW_1T));
        end
      end
      if (i_stage2_valid) assert (started_r[i_stage2_ctx]);
      if (i_stage1_valid) begin
        assert (i_stage1_pair == i_pair);
        assert (i_stage1_in_limit);
        if (!i_stage1_start) assert (started_r[i_stage1_ctx]);
        for (int state = 0; state < STATES; state++) begin
          assert (i_low[state] == less(i_cand[state][1], i_cand[state][0]));
          assert (i_high[state] == less(i_cand[state][3], i_cand[state][2]));
        end
      end
    end
  end

endmodule

bind sbr_sova_acs sbr_sova_acs_spread_check #(
    .TRELLIS_W    (TRELLIS_W),
    .LOWER_W      (LOWER_W),
    .METRIC_W     (METRIC_W),
    .BRANCH_W     (BRANCH_W),
    .BRANCH_MAX_1T(BRANCH_MAX_1T),
    .BRANCH_MAX_2T(BRANCH_MAX_2T)
) u_spread_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_valid          (i_valid),
    .i_ctx            (i_ctx),
    .i_pair           (i_pair),
    .i_start          (i_start),
    .i_bm             (i_bm),
    .i_cand           (cand_r),
    .i_low            (low_r),
    .i_high           (high_r),
    .i_stage1_valid   (stage1_valid_r),
    .i_stage1_ctx     (stage1_ctx_r),
    .i_stage1_pair    (stage1_pair_r),
    .i_stage1_start   (stage1_start_r),
    .i_stage1_in_limit(stage1_in_limit_r),
    .i_stage1_bounded (stage1_bounded),
    .i_candidates_ok  (candidates_ok),
    .i_stage2_valid   (stage2_valid_r),
    .i_stage2_ctx     (stage2_ctx_r),
    .i_bounded        (bounded_r),
    .i_trellis        (trellis_r),
    .i_pairs_ok       (pairs_ok),
    .i_metric_held    (metric_held)
);
