// Two-stage add-compare-select over 16 states for two interleaved contexts.
// Stage one adds the branch metrics to the predecessor metrics of the step's
// context and compares the candidates in pairs. Stage two picks the survivor,
// writes the context's path metric and forms the saturated metric differences
// of every branch. A context may step again two cycles later, when stage two
// has written its metrics back.
module sbr_sova_acs
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_clear,
    input  logic                                                  i_valid,
    input  logic                                                  i_ctx,
    input  logic                                                  i_pair,
    input  logic                                                  i_start,
    input  logic     [NUM_STATES-1:0][MAX_BRANCHES-1:0][BM_W-1:0] i_bm,
    output logic                                                  o_valid,
    output logic                                                  o_ctx,
    output logic                                                  o_pair,
    output logic                                                  o_next_ctx,
    output logic                                                  o_next_pair,
    output logic     [NUM_STATES-1:0][       SYM_W-1:0]           o_survivor,
    output rel_vec_t [NUM_STATES-1:0]                             o_delta,
    output metric_t  [NUM_STATES-1:0]                             o_metric
);

  metric_t [NUM_CONTEXTS-1:0][NUM_STATES-1:0] metric_held;
  metric_t [NUM_STATES-1:0] metric_old;

  logic stage1_clk;
  logic stage1_valid_r;
  logic stage1_ctx_r;
  logic stage1_pair_r;
  metric_t [NUM_STATES-1:0][MAX_BRANCHES-1:0] cand_nxt;
  metric_t [NUM_STATES-1:0][MAX_BRANCHES-1:0] cand_r;
  logic [NUM_STATES-1:0] low_nxt;
  logic [NUM_STATES-1:0] low_r;
  logic [NUM_STATES-1:0] high_nxt;
  logic [NUM_STATES-1:0] high_r;

  logic [NUM_STATES-1:0][SYM_W-1:0] survivor;
  metric_t [NUM_STATES-1:0] survivor_metric;
  rel_vec_t [NUM_STATES-1:0] delta;

  logic stage2_clk;
  logic stage2_valid_r;
  logic stage2_ctx_r;
  logic stage2_pair_r;
  logic [NUM_STATES-1:0][SYM_W-1:0] survivor_r;
  rel_vec_t [NUM_STATES-1:0] delta_r;

  assign metric_old = metric_held[i_ctx];

  // Stage one: add and compare in pairs
  for (genvar state = 0; state < NUM_STATES; state++) begin : g_add
    for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_branch
      localparam state_t PRED_PAIR = pred_pair(state, m);
      localparam state_t PRED_SINGLE = pred_single(state, m);
      metric_t pred_metric;

      always_comb begin
        if (i_start) pred_metric = '0;
        else if (i_pair || m >= 2) pred_metric = metric_old[PRED_PAIR];
        else pred_metric = metric_old[PRED_SINGLE];
        cand_nxt[state][m] = pred_metric + metric_t'(i_bm[state][m]);
      end
    end

    assign low_nxt[state]  = metric_less(cand_nxt[state][1], cand_nxt[state][0]);
    assign high_nxt[state] = metric_less(cand_nxt[state][3], cand_nxt[state][2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage1_valid_r <= 1'b0;
    else stage1_valid_r <= i_valid && !i_clear;
  end

  sbr_clock_gate u_stage1_gate (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .o_clk   (stage1_clk)
  );

  always_ff @(posedge stage1_clk) begin
    stage1_ctx_r  <= i_ctx;
    stage1_pair_r <= i_pair;
    cand_r        <= cand_nxt;
    low_r         <= low_nxt;
    high_r        <= high_nxt;
  end

  // Stage two: select and metric differences
  for (genvar state = 0; state < NUM_STATES; state++) begin : g_select
    logic [1:0] low_index;
    logic [1:0] high_index;
    metric_t low_metric;
    metric_t high_metric;
    metric_t cross_difference;
    logic take_high;

    assign low_index              = {1'b0, low_r[state]};
    assign high_index             = {1'b1, high_r[state]};
    assign low_metric             = cand_r[state][low_index];
    assign high_metric            = cand_r[state][high_index];
    assign cross_difference       = high_metric - low_metric;
    assign take_high              = stage1_pair_r && cross_difference[PM_W-1];

    assign survivor[state]        = take_high ? high_index : low_index;
    assign survivor_metric[state] = take_high ? high_metric : low_metric;

    for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_delta
      metric_t raw;

      assign raw = cand_r[state][m] - survivor_metric[state];

      always_comb begin
        if (!stage1_pair_r && m >= 2) delta[state][m] = rel_t'(REL_MAX);
        else if (raw > metric_t'(REL_MAX)) delta[state][m] = rel_t'(REL_MAX);
        else delta[state][m] = raw[REL_W-1:0];
      end
    end
  end

  // Path metrics of both contexts
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_context
    logic write_enable;
    logic write_clk;
    metric_t [NUM_STATES-1:0] metric_r;

    assign write_enable = stage1_valid_r && stage1_ctx_r == 1'(c);

    sbr_clock_gate u_gate (
        .i_clk   (i_clk),
        .i_enable(write_enable),
        .o_clk   (write_clk)
    );

    always_ff @(posedge write_clk) begin
      metric_r <= survivor_metric;
    end

    assign metric_held[c] = metric_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage2_valid_r <= 1'b0;
    else stage2_valid_r <= stage1_valid_r && !i_clear;
  end

  sbr_clock_gate u_stage2_gate (
      .i_clk   (i_clk),
      .i_enable(stage1_valid_r),
      .o_clk   (stage2_clk)
  );

  always_ff @(posedge stage2_clk) begin
    stage2_ctx_r  <= stage1_ctx_r;
    stage2_pair_r <= stage1_pair_r;
    survivor_r    <= survivor;
    delta_r       <= delta;
  end

  assign o_valid     = stage2_valid_r;
  assign o_ctx       = stage2_ctx_r;
  assign o_pair      = stage2_pair_r;
  assign o_next_ctx  = stage1_ctx_r;
  assign o_next_pair = stage1_pair_r;
  assign o_survivor  = survivor_r;
  assign o_delta     = delta_r;
  assign o_metric    = metric_held[stage2_ctx_r];

`ifndef SYNTHESIS
  // Survivor is the modulo minimum and one of the candidates
  function automatic logic survivor_is_min(input metric_t [MAX_BRANCHES-1:0] cand,
                                           input metric_t chosen, input logic pair);
    logic is_min;
    logic found;
    is_min = 1'b1;
    found  = 1'b0;
    for (int m = 0; m < MAX_BRANCHES; m++) begin
      if (pair || m < 2) begin
        if (metric_less(cand[m], chosen)) is_min = 1'b0;
        if (cand[m] == chosen) found = 1'b1;
      end
    end
    return is_min && found;
  endfunction

  // Some metric has every metric of the context within the half range above it
  function automatic logic spread_ok(input metric_t [NUM_STATES-1:0] metrics);
    logic any_base;
    logic all_above;
    metric_t difference;
    any_base = 1'b0;
    for (int base = 0; base < NUM_STATES; base++) begin
      all_above = 1'b1;
      for (int state = 0; state < NUM_STATES; state++) begin
        difference = metrics[state] - metrics[base];
        if (difference[PM_W-1]) all_above = 1'b0;
      end
      if (all_above) any_base = 1'b1;
    end
    return any_base;
  endfunction

  logic [NUM_STATES-1:0] survivor_ok;

  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      survivor_ok[state] = survivor_is_min(cand_r[state], survivor_metric[state], stage1_pair_r);
    end
  end

  a_survivor_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage1_valid_r |-> &survivor_ok)
  else $error("survivor metric is not the minimum of its candidates");

  a_metric_spread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage2_valid_r |-> spread_ok(o_metric))
  else $error("path metric spread of context %0d reached half the modulo range", stage2_ctx_r);
`endif

endmodule
