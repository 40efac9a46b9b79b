// Two-stage add-compare-select for two interleaved contexts, over the 16-state
// trellis at the default parameters and a smaller one in the metric-spread
// proof. Stage one adds the branch metrics to the predecessor metrics of the
// step's context and compares the candidates in pairs. Stage two picks the
// survivor, writes the context's path metric and forms the saturated metric
// differences of every branch. A context may step again two cycles later, when
// stage two has written its metrics back.
module sbr_sova_acs
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
#(
    parameter int TRELLIS_W     = STATE_W,
    parameter int LOWER_W       = STATE_W / 2,
    parameter int METRIC_W      = PM_W,
    parameter int BRANCH_W      = BM_W,
    parameter int BRANCH_MAX_1T = BM_MAX_1T,
    parameter int BRANCH_MAX_2T = BM_MAX_2T
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_clear,
    input  logic                                                        i_valid,
    input  logic                                                        i_ctx,
    input  logic                                                        i_pair,
    input  logic                                                        i_start,
    input  logic     [2**TRELLIS_W-1:0][MAX_BRANCHES-1:0][BRANCH_W-1:0] i_bm,
    output logic                                                        o_valid,
    output logic                                                        o_ctx,
    output logic                                                        o_pair,
    output logic                                                        o_next_ctx,
    output logic                                                        o_next_pair,
    output logic     [2**TRELLIS_W-1:0][       SYM_W-1:0]               o_survivor,
    output rel_vec_t [2**TRELLIS_W-1:0]                                 o_delta,
    output logic     [2**TRELLIS_W-1:0][    METRIC_W-1:0]               o_metric
);

  localparam int STATES = 2 ** TRELLIS_W;

  typedef logic [METRIC_W-1:0] acs_metric_t;
  typedef logic [TRELLIS_W-1:0] acs_state_t;

  // Modulo order: top bit of the difference
  function automatic logic modulo_less(input acs_metric_t a, input acs_metric_t b);
    acs_metric_t difference;
    difference = a - b;
    return difference[METRIC_W-1];
  endfunction

  function automatic acs_state_t pred(input int unsigned state, input int unsigned m,
                                      input logic pair);
    if (pair) return acs_state_t'(pred_pair_sized(state, m, TRELLIS_W, LOWER_W));
    return acs_state_t'(pred_single_sized(state, m, TRELLIS_W));
  endfunction

  acs_metric_t [NUM_CONTEXTS-1:0][STATES-1:0] metric_held;
  acs_metric_t [STATES-1:0] metric_old;

  logic stage1_clk;
  logic stage1_valid_r;
  logic stage1_ctx_r;
  logic stage1_pair_r;
  acs_metric_t [STATES-1:0][MAX_BRANCHES-1:0] cand_nxt;
  acs_metric_t [STATES-1:0][MAX_BRANCHES-1:0] cand_r;
  logic [STATES-1:0] low_nxt;
  logic [STATES-1:0] low_r;
  logic [STATES-1:0] high_nxt;
  logic [STATES-1:0] high_r;

  logic [STATES-1:0][SYM_W-1:0] survivor;
  acs_metric_t [STATES-1:0] survivor_metric;
  rel_vec_t [STATES-1:0] delta;

  logic stage2_clk;
  logic stage2_valid_r;
  logic stage2_ctx_r;
  logic stage2_pair_r;
  logic [STATES-1:0][SYM_W-1:0] survivor_r;
  rel_vec_t [STATES-1:0] delta_r;

  assign metric_old = metric_held[i_ctx];

  // Stage one: add and compare in pairs
  for (genvar state = 0; state < STATES; state++) begin : g_add
    for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_branch
      localparam acs_state_t PRED_PAIR = pred(state, m, 1'b1);
      localparam acs_state_t PRED_SINGLE = pred(state, m, 1'b0);
      acs_metric_t pred_metric;

      always_comb begin
        if (i_start) pred_metric = '0;
        else if (i_pair || m >= 2) pred_metric = metric_old[PRED_PAIR];
        else pred_metric = metric_old[PRED_SINGLE];
        cand_nxt[state][m] = pred_metric + acs_metric_t'(i_bm[state][m]);
      end
    end

    assign low_nxt[state]  = modulo_less(cand_nxt[state][1], cand_nxt[state][0]);
    assign high_nxt[state] = modulo_less(cand_nxt[state][3], cand_nxt[state][2]);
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
  for (genvar state = 0; state < STATES; state++) begin : g_select
    logic [1:0] low_index;
    logic [1:0] high_index;
    acs_metric_t low_metric;
    acs_metric_t high_metric;
    acs_metric_t cross_difference;
    logic take_high;

    assign low_index              = {1'b0, low_r[state]};
    assign high_index             = {1'b1, high_r[state]};
    assign low_metric             = cand_r[state][low_index];
    assign high_metric            = cand_r[state][high_index];
    assign cross_difference       = high_metric - low_metric;
    assign take_high              = stage1_pair_r && cross_difference[METRIC_W-1];

    assign survivor[state]        = take_high ? high_index : low_index;
    assign survivor_metric[state] = take_high ? high_metric : low_metric;

    for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_delta
      acs_metric_t raw;

      assign raw = cand_r[state][m] - survivor_metric[state];

      always_comb begin
        if (!stage1_pair_r && m >= 2) delta[state][m] = rel_t'(REL_MAX);
        else if (raw > acs_metric_t'(REL_MAX)) delta[state][m] = rel_t'(REL_MAX);
        else delta[state][m] = rel_t'(raw);
      end
    end
  end

  // Path metrics of both contexts
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_context
    logic write_enable;
    logic write_clk;
    acs_metric_t [STATES-1:0] metric_r;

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
  function automatic logic survivor_is_min(input acs_metric_t [MAX_BRANCHES-1:0] cand,
                                           input acs_metric_t chosen, input logic pair);
    logic is_min;
    logic found;
    is_min = 1'b1;
    found  = 1'b0;
    for (int m = 0; m < MAX_BRANCHES; m++) begin
      if (pair || m < 2) begin
        if (modulo_less(cand[m], chosen)) is_min = 1'b0;
        if (cand[m] == chosen) found = 1'b1;
      end
    end
    return is_min && found;
  endfunction

  // Some metric has every metric of the context within the half range above it
  function automatic logic spread_ok(input acs_metric_t [STATES-1:0] metrics);
    logic any_base;
    logic all_above;
    acs_metric_t difference;
    any_base = 1'b0;
    for (int base = 0; base < STATES; base++) begin
      all_above = 1'b1;
      for (int state = 0; state < STATES; state++) begin
        difference = metrics[state] - metrics[base];
        if (difference[METRIC_W-1]) all_above = 1'b0;
      end
      if (all_above) any_base = 1'b1;
    end
    return any_base;
  endfunction

  function automatic int branch_max(input logic pair);
    return pair ? BRANCH_MAX_2T : BRANCH_MAX_1T;
  endfunction

  // Steps back at which the paths into a and b can first meet within one
  // track field, the field width less the low bits the two share
  function automatic int field_meet(input int unsigned a, input int unsigned b, input int width);
    int   shared;
    logic same;
    shared = 0;
    same   = 1'b1;
    for (int position = 0; position < width; position++) begin
      same = same && ((a >> position) & 1) == ((b >> position) & 1);
      if (same) shared++;
    end
    return width - shared;
  endfunction

  // Each track field meets on its own, and the paths meet once both have met
  function automatic int meet_steps(input int unsigned a, input int unsigned b, input logic pair);
    int lower;
    int upper;
    if (!pair) return field_meet(a, b, TRELLIS_W);
    lower = field_meet(a, b, LOWER_W);
    upper = field_meet(a >> LOWER_W, b >> LOWER_W, TRELLIS_W - LOWER_W);
    return (lower > upper) ? lower : upper;
  endfunction

  // States whose paths can meet j steps back are at most j branch-metric
  // limits apart, in the shorter modulo direction
  function automatic logic pairs_within(input acs_metric_t [STATES-1:0] metrics, input logic pair);
    logic ok;
    acs_metric_t bound;
    acs_metric_t up;
    acs_metric_t down;
    ok = 1'b1;
    for (int a = 0; a < STATES; a++) begin
      for (int b = a + 1; b < STATES; b++) begin
        bound = pair ? acs_metric_t'(meet_steps(a, b, 1'b1) * BRANCH_MAX_2T) :
            acs_metric_t'(meet_steps(a, b, 1'b0) * BRANCH_MAX_1T);
        up = metrics[b] - metrics[a];
        down = metrics[a] - metrics[b];
        if (up > bound && down > bound) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Windows run in one trellis with every branch metric within its limit
  logic step_in_limit;
  logic stage1_start_r;
  logic stage1_in_limit_r;
  logic stage1_bounded;
  logic [NUM_CONTEXTS-1:0] bounded_r;
  logic [NUM_CONTEXTS-1:0] trellis_r;

  always_comb begin
    step_in_limit = 1'b1;
    for (int state = 0; state < STATES; state++) begin
      for (int m = 0; m < MAX_BRANCHES; m++) begin
        if ((i_pair || m < 2) && int'(i_bm[state][m]) > branch_max(i_pair)) step_in_limit = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      stage1_start_r    <= i_start;
      stage1_in_limit_r <= step_in_limit;
    end
  end

  assign stage1_bounded = stage1_in_limit_r && (stage1_start_r ||
      bounded_r[stage1_ctx_r] && trellis_r[stage1_ctx_r] == stage1_pair_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bounded_r <= '0;
    else if (stage1_valid_r) bounded_r[stage1_ctx_r] <= stage1_bounded;
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) trellis_r[stage1_ctx_r] <= stage1_pair_r;
  end

  // Candidates against the held metrics they were formed from
  acs_metric_t [STATES-1:0] candidate_held;
  acs_metric_t candidate_base;
  acs_metric_t candidate_added;
  acs_metric_t candidate_limit;
  logic candidates_ok;

  assign candidate_held = metric_held[stage1_ctx_r];

  always_comb begin
    candidates_ok   = 1'b1;
    candidate_base  = '0;
    candidate_added = '0;
    candidate_limit = acs_metric_t'(branch_max(stage1_pair_r));
    for (int state = 0; state < STATES; state++) begin
      for (int m = 0; m < MAX_BRANCHES; m++) begin
        if (stage1_start_r) candidate_base = '0;
        else if (stage1_pair_r || m >= 2) candidate_base = candidate_held[pred(state, m, 1'b1)];
        else candidate_base = candidate_held[pred(state, m, 1'b0)];
        candidate_added = cand_r[state][m] - candidate_base;
        if ((stage1_pair_r || m < 2) && candidate_added > candidate_limit) candidates_ok = 1'b0;
      end
    end
  end

  logic [STATES-1:0] survivor_ok;
  logic [NUM_CONTEXTS-1:0] pairs_ok;

  always_comb begin
    for (int state = 0; state < STATES; state++) begin
      survivor_ok[state] = survivor_is_min(cand_r[state], survivor_metric[state], stage1_pair_r);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      pairs_ok[c] = !bounded_r[c] || pairs_within(metric_held[c], trellis_r[c]);
    end
  end

  // Each property is one expression, the form the proof reads
  a_survivor_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stage1_valid_r || &survivor_ok)
  else $error("survivor metric is not the minimum of its candidates");

  a_metric_spread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stage2_valid_r || spread_ok(o_metric))
  else $error("path metric spread of context %0d reached half the modulo range", stage2_ctx_r);

  a_metric_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &pairs_ok)
  else $error("path metrics of a bounded window are further apart than its trellis allows");

  a_candidate_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(stage1_valid_r && stage1_bounded) || candidates_ok)
  else $error("candidate of context %0d is off its predecessor metric", stage1_ctx_r);
`endif

endmodule
