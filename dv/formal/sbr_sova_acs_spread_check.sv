// Metric-spread invariants of the ACS, bound into sbr_sova_acs for the proof
module sbr_sova_acs_spread_check
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
(
    input logic                                                   i_clk,
    input logic                                                   i_rst_n,
    input logic                                                   i_clear,
    input logic                                                   i_valid,
    input logic                                                   i_ctx,
    input logic                                                   i_pair,
    input logic                                                   i_start,
    input logic    [  NUM_STATES-1:0][MAX_BRANCHES-1:0][BM_W-1:0] i_bm,
    input metric_t [NUM_CONTEXTS-1:0][  NUM_STATES-1:0]           i_metric_held,
    input metric_t [  NUM_STATES-1:0][MAX_BRANCHES-1:0]           i_cand,
    input logic    [  NUM_STATES-1:0]                             i_low,
    input logic    [  NUM_STATES-1:0]                             i_high,
    input metric_t [  NUM_STATES-1:0]                             i_survivor_metric,
    input logic                                                   i_stage1_valid,
    input logic                                                   i_stage1_ctx,
    input logic                                                   i_stage1_pair,
    input logic                                                   i_stage2_valid,
    input logic                                                   i_stage2_ctx
);

  localparam int HALF_RANGE = 1 << (PM_W - 1);

  // One trellis a run keeps the solver's problem small. A window start loads
  // the branch metrics alone, so a change of trellis between windows needs
  // no proof of its own.
`ifdef SBR_SPREAD_ONE_TRACK
  localparam bit PAIR = 1'b0;
`else
  localparam bit PAIR = 1'b1;
`endif

  // Branch-metric limit of a trellis
  function automatic int bm_max(input logic pair);
    return pair ? BM_MAX_2T : BM_MAX_1T;
  endfunction

  // Largest metric difference of two states that any path can leave. In the
  // pair trellis two states with the same predecessors (bits 2 and 0 equal)
  // are within one branch metric and any two within two. In the one-track
  // shift register the bound is one branch metric for every step back to
  // their first common ancestor, so four minus the low bits they share.
  function automatic int pair_bound(input int unsigned a, input int unsigned b, input logic pair);
    int shared;
    if (a == b) return 0;
    if (pair) return (((a ^ b) & 5) == 0) ? bm_max(1'b1) : 2 * bm_max(1'b1);
    shared = 0;
    while (shared < STATE_W && ((a >> shared) & 1) == ((b >> shared) & 1)) shared++;
    return (STATE_W - shared) * bm_max(1'b0);
  endfunction

  function automatic int window_bound(input logic pair);
    return pair ? 2 * bm_max(1'b1) : STATE_W * bm_max(1'b0);
  endfunction

  // Every metric within limit above the base state's
  function automatic logic within_window(input metric_t [NUM_STATES-1:0] metrics,
                                         input state_t base, input int limit);
    logic ok;
    metric_t difference;
    ok = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      difference = metrics[state] - metrics[base];
      if (difference > metric_t'(limit)) ok = 1'b0;
    end
    return ok;
  endfunction

  // State of the smallest metric, in modulo order
  function automatic state_t lowest(input metric_t [NUM_STATES-1:0] metrics);
    state_t best;
    best = '0;
    for (int state = 1; state < NUM_STATES; state++) begin
      if (metric_less(metrics[state], metrics[best])) best = state_t'(state);
    end
    return best;
  endfunction

  function automatic logic pairs_bounded(input metric_t [NUM_STATES-1:0] metrics, input logic pair);
    logic ok;
    int bound;
    metric_t difference;
    ok = 1'b1;
    for (int a = 0; a < NUM_STATES; a++) begin
      for (int b = 0; b < NUM_STATES; b++) begin
        bound      = pair_bound(a, b, pair);
        difference = metrics[b] - metrics[a];
        if (bound < window_bound(pair) && !difference[PM_W-1] && difference > metric_t'(bound))
          ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Shadow state: which contexts hold metrics of a started window, the state
  // of each context's smallest metric, and whether the step in stage one
  // starts a window
  logic   [NUM_CONTEXTS-1:0] started_r;
  state_t [NUM_CONTEXTS-1:0] base_r;
  logic                      start1_r;

  always_ff @(posedge i_clk) begin
    if (i_stage1_valid) base_r[i_stage1_ctx] <= lowest(i_survivor_metric);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) start1_r <= i_start;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= '0;
    end else if (i_stage1_valid && start1_r) begin
      started_r[i_stage1_ctx] <= 1'b1;
    end
  end

  // Environment: branch metrics within the trellis limit, a context steps
  // again two cycles later at the earliest, and a window starts before it
  // continues
  always_comb begin
    if (i_valid) begin
      assume (i_pair == PAIR);
      for (int state = 0; state < NUM_STATES; state++) begin
        for (int m = 0; m < MAX_BRANCHES; m++) begin
          if (PAIR || m < 2) assume (i_bm[state][m] <= BM_W'(bm_max(PAIR)));
        end
      end
      assume (!(i_stage1_valid && i_stage1_ctx == i_ctx));
      if (!i_start) assume (started_r[i_ctx]);
    end
  end

  // The window of every started context, v branch metrics wide above its
  // smallest metric for a trellis whose states all reach each other in v
  // steps, is the proved spread bound.
  // It lies below half the modulo range together with one more branch
  // metric, which is what keeps the modulo comparisons of the candidates exact.
  if (window_bound(PAIR) + bm_max(PAIR) >= HALF_RANGE) begin : g_limit
    $error("metric window and branch metric reach half the modulo range");
  end

  always_comb begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (started_r[c]) assert (within_window(i_metric_held[c], base_r[c], window_bound(PAIR)));
      end
      if (i_stage2_valid) assert (started_r[i_stage2_ctx]);
    end
  end

  // Every survivor is the minimum of its branches
  always_comb begin
    if (i_rst_n && i_stage1_valid) begin
      for (int state = 0; state < NUM_STATES; state++) begin
        for (int m = 0; m < MAX_BRANCHES; m++) begin
          if (i_stage1_pair || m < 2)
            assert (!metric_less(i_cand[state][m], i_survivor_metric[state]));
        end
        assert (i_survivor_metric[state] == i_cand[state][0] ||
                i_survivor_metric[state] == i_cand[state][1] ||
                i_stage1_pair && (i_survivor_metric[state] == i_cand[state][2] ||
                                  i_survivor_metric[state] == i_cand[state][3]));
      end
    end
  end

  // Strengthening for induction: the closer bounds of states that share
  // ancestors on every started context, and the candidates in stage one
  // within a branch metric of their predecessors
  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (i_rst_n && started_r[c]) assert (pairs_bounded(i_metric_held[c], PAIR));
    end
  end

  always_comb begin
    if (i_rst_n && i_stage1_valid) begin
      assert (i_stage1_pair == PAIR);
      if (!start1_r) assert (started_r[i_stage1_ctx]);
      for (int state = 0; state < NUM_STATES; state++) begin
        assert (i_low[state] == metric_less(i_cand[state][1], i_cand[state][0]));
        assert (i_high[state] == metric_less(i_cand[state][3], i_cand[state][2]));
        for (int m = 0; m < MAX_BRANCHES; m++) begin
          metric_t pred;
          metric_t added;
          pred = (PAIR || m >= 2) ? i_metric_held[i_stage1_ctx][pred_pair(state, m)] :
              i_metric_held[i_stage1_ctx][pred_single(state, m)];
          added = start1_r ? i_cand[state][m] : i_cand[state][m] - pred;
          if (PAIR || m < 2) assert (added <= metric_t'(bm_max(PAIR)));
        end
      end
    end
  end

endmodule

bind sbr_sova_acs sbr_sova_acs_spread_check u_spread_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_clear          (i_clear),
    .i_valid          (i_valid),
    .i_ctx            (i_ctx),
    .i_pair           (i_pair),
    .i_start          (i_start),
    .i_bm             (i_bm),
    .i_metric_held    (metric_held),
    .i_cand           (cand_r),
    .i_low            (low_r),
    .i_high           (high_r),
    .i_survivor_metric(survivor_metric),
    .i_stage1_valid   (stage1_valid_r),
    .i_stage1_ctx     (stage1_ctx_r),
    .i_stage1_pair    (stage1_pair_r),
    .i_stage2_valid   (stage2_valid_r),
    .i_stage2_ctx     (stage2_ctx_r)
);
