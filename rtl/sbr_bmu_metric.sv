// Branch-metric pipeline of one lane. A selected step has its causal ITI
// removed, is compared with every ideal value of the context's target, and
// the weighted squared distances are clipped, combined per transition and
// charged with the a-priori cost of the new bits. Six stages, no stall.
module sbr_bmu_metric
  import sbr_pkg::*;
  import sbr_bmu_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  step_t                         i_step,
    input  ctx_param_t [NUM_CONTEXTS-1:0] i_param,
    output eng_in_t                       o_engine,
    output side_t                         o_side
);

  typedef logic signed [ITI_W-1:0] iti_t;
  typedef logic signed [RES_W-1:0] res_t;
  typedef logic signed [IDEAL_W-1:0] ideal_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [APR_CLIP_W-1:0] apr_t;

  // Step flags carried down the pipeline
  typedef struct packed {
    logic       ctx;
    logic       pair;
    logic       start;
    logic       core;
    logic       last;
    logic       erase;
    apr_t [1:0] apriori;
  } flags_t;

  localparam int DEPTH = 5;

  logic [DEPTH-1:0] valid_r;
  flags_t [DEPTH-1:0] flags_r;
  flags_t flags_in;
  ctx_param_t param;

  assign param = i_param[i_step.ctx];

  // A tap times the written level of a bit
  function automatic ideal_t level_tap(input tap_t tap, input logic bit_value);
    return bit_value ? ideal_t'(tap) : -ideal_t'(tap);
  endfunction

  function automatic ideal_t unit_level(input logic bit_value);
    return bit_value ? ideal_t'(64) : -ideal_t'(64);
  endfunction

  // Stage 1: ITI, residuals, ideal values, a-priori clip
  iti_t iti;
  res_t [1:0] residual_nxt;
  ideal_t [UPPER_VALUES-1:0] upper_nxt;
  ideal_t [LOWER_VALUES-1:0] lower_nxt;
  apr_t [1:0] apriori_nxt;

  always_comb begin
    iti = '0;
    for (int j = 0; j < ITI_TAPS; j++) begin
      if (param.iti_on && i_step.iti_use[j]) begin
        iti = iti + (i_step.iti_bit[j] ? iti_t'(param.iti_low[j]) : -iti_t'(param.iti_low[j]));
      end
    end
    residual_nxt[0] = 2 * res_t'($signed(i_step.sample[0])) - res_t'(iti);
    residual_nxt[1] = 2 * res_t'($signed(i_step.sample[1]));
  end

  // One track: v = {a[k], a[k-1], a[k-2], a[k-3], a[k-4]}. Two tracks:
  // v = {b1[k], b1[k-1], b1[k-2], b0[k], b0[k-1], b0[k-2]}, u = {b0[k], b0[k-1], b0[k-2]}.
  always_comb begin
    for (int v = 0; v < UPPER_VALUES; v++) begin
      if (param.pair) begin
        upper_nxt[v] = unit_level(v[5]) + level_tap(param.own_up[0], v[4]) +
            level_tap(param.own_up[1], v[3]) + level_tap(param.iti_up[0], v[2]) +
            level_tap(param.iti_up[1], v[1]) + level_tap(param.iti_up[2], v[0]);
      end else begin
        upper_nxt[v] = unit_level(v[4]) + level_tap(param.own_low[0], v[3]) +
            level_tap(param.own_low[1], v[2]) + level_tap(param.own_low[2], v[1]) +
            level_tap(param.own_low[3], v[0]);
      end
    end
    for (int u = 0; u < LOWER_VALUES; u++) begin
      lower_nxt[u] = unit_level(u[2]) + level_tap(param.own_low[0], u[1]) +
          level_tap(param.own_low[1], u[0]);
    end
  end

  // A-priori LLRs are clipped to A_MAX of the trellis.
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      logic signed [LLR_W-1:0] value;
      logic signed [LLR_W-1:0] limit;
      value = $signed(i_step.apriori[j]);
      limit = param.pair ? signed'(LLR_W'(A_MAX_2T)) : signed'(LLR_W'(A_MAX_1T));
      if (!param.pair && j == 1) apriori_nxt[j] = '0;
      else if (value > limit) apriori_nxt[j] = apr_t'(limit);
      else if (value < -limit) apriori_nxt[j] = apr_t'(-limit);
      else apriori_nxt[j] = apr_t'(value);
    end
  end

  assign flags_in = '{
          ctx: i_step.ctx,
          pair: param.pair,
          start: i_step.start,
          core: i_step.core,
          last: i_step.last,
          erase: i_step.erase,
          apriori: apriori_nxt
      };

  res_t [1:0] residual_r;
  ideal_t [UPPER_VALUES-1:0] upper_r;
  ideal_t [LOWER_VALUES-1:0] lower_r;
  logic [WEIGHT_W-1:0] weight_upper_s1_r;
  logic [WEIGHT_W-1:0] weight_lower_s1_r;

  always_ff @(posedge i_clk) begin
    residual_r        <= residual_nxt;
    upper_r           <= upper_nxt;
    lower_r           <= lower_nxt;
    weight_upper_s1_r <= param.pair ? param.weight_up : param.weight_low;
    weight_lower_s1_r <= param.weight_low;
  end

  // Stage 2: distances
  logic [UPPER_VALUES-1:0][MAG_W-1:0] upper_mag_r;
  logic [LOWER_VALUES-1:0][MAG_W-1:0] lower_mag_r;
  logic [WEIGHT_W-1:0] weight_upper_s2_r;
  logic [WEIGHT_W-1:0] weight_lower_s2_r;

  function automatic logic [MAG_W-1:0] magnitude(input err_t value);
    return unsigned'(value[ERR_W-1] ? MAG_W'(-value) : MAG_W'(value));
  endfunction

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < UPPER_VALUES; v++) begin
      upper_mag_r[v] <= magnitude(
          (flags_r[0].pair ? err_t'(residual_r[1]) : err_t'(residual_r[0])) - err_t'(upper_r[v]));
    end
    for (int u = 0; u < LOWER_VALUES; u++) begin
      lower_mag_r[u] <= magnitude(err_t'(residual_r[0]) - err_t'(lower_r[u]));
    end
    weight_upper_s2_r <= weight_upper_s1_r;
    weight_lower_s2_r <= weight_lower_s1_r;
  end

  // Stage 3: squares
  logic [UPPER_VALUES-1:0][SQ_W-1:0] upper_sq_r;
  logic [LOWER_VALUES-1:0][SQ_W-1:0] lower_sq_r;
  logic [WEIGHT_W-1:0] weight_upper_s3_r;
  logic [WEIGHT_W-1:0] weight_lower_s3_r;

  function automatic logic [SQ_W-1:0] square(input logic [MAG_W-1:0] value);
    logic [2*MAG_W-1:0] full;
    full = value * value;
    return SQ_W'(full >> SQ_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < UPPER_VALUES; v++) upper_sq_r[v] <= square(upper_mag_r[v]);
    for (int u = 0; u < LOWER_VALUES; u++) lower_sq_r[u] <= square(lower_mag_r[u]);
    weight_upper_s3_r <= weight_upper_s2_r;
    weight_lower_s3_r <= weight_lower_s2_r;
  end

  // Stage 4: weight products
  logic [UPPER_VALUES-1:0][PROD_W-1:0] upper_prod_r;
  logic [LOWER_VALUES-1:0][PROD_W-1:0] lower_prod_r;

  function automatic logic [PROD_W-1:0] weigh(input logic [SQ_W-1:0] value,
                                              input logic [WEIGHT_W-1:0] weight);
    logic [SQ_W+WEIGHT_W-1:0] full;
    full = (SQ_W + WEIGHT_W)'(value) * (SQ_W + WEIGHT_W)'(weight);
    return PROD_W'(full >> WEIGHT_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < UPPER_VALUES; v++) begin
      upper_prod_r[v] <= weigh(upper_sq_r[v], weight_upper_s3_r);
    end
    for (int u = 0; u < LOWER_VALUES; u++) begin
      lower_prod_r[u] <= weigh(lower_sq_r[u], weight_lower_s3_r);
    end
  end

  // Stage 5: channel terms per transition
  logic [NUM_STATES-1:0][MAX_BRANCHES-1:0][CHAN_W-1:0] channel_nxt;
  logic [NUM_STATES-1:0][MAX_BRANCHES-1:0][CHAN_W-1:0] channel_r;

  function automatic logic [CHAN_W:0] clip(input logic [PROD_W-1:0] value, input logic pair);
    logic [PROD_W-1:0] limit;
    limit = pair ? unsigned'(PROD_W'(C_MAX_2T)) : unsigned'(PROD_W'(C_MAX_1T));
    return (value > limit) ? (CHAN_W + 1)'(limit) : (CHAN_W + 1)'(value);
  endfunction

  always_comb begin
    logic pair;
    logic [CHAN_W:0] sum;
    logic [CHAN_W:0] limit;
    pair  = flags_r[3].pair;
    limit = pair ? unsigned'((CHAN_W + 1)'(C_MAX_2T)) : unsigned'((CHAN_W + 1)'(C_MAX_1T));
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int m = 0; m < MAX_BRANCHES; m++) begin
        if (pair) begin
          sum = clip(upper_prod_r[{s[3], s[2], m[1], s[1], s[0], m[0]}], 1'b1) +
              clip(lower_prod_r[{s[1], s[0], m[0]}], 1'b1);
        end else if (m < 2) begin
          sum = clip(upper_prod_r[{1'b0, s[3:0], m[0]}], 1'b0);
        end else begin
          sum = '0;
        end
        if (flags_r[3].erase) sum = '0;
        channel_nxt[s][m] = (sum > limit) ? CHAN_W'(limit) : CHAN_W'(sum);
      end
    end
  end

  always_ff @(posedge i_clk) channel_r <= channel_nxt;

  // Stage 6: a-priori costs
  logic [1:0][1:0][CHAN_W-1:0] cost;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      apr_t value;
      value      = flags_r[4].apriori[j];
      cost[j][0] = value[APR_CLIP_W-1] ? unsigned'(CHAN_W'(-value)) : '0;
      cost[j][1] = value[APR_CLIP_W-1] ? '0 : unsigned'(CHAN_W'(value));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int m = 0; m < MAX_BRANCHES; m++) begin
        if (!flags_r[4].pair && m >= 2) o_engine.bm[s][m] <= '0;
        else if (flags_r[4].pair) begin
          o_engine.bm[s][m] <= BM_W'(channel_r[s][m]) + BM_W'(cost[0][s[1]]) + BM_W'(cost[1][s[3]]);
        end else begin
          o_engine.bm[s][m] <= BM_W'(channel_r[s][m]) + BM_W'(cost[0][s[3]]);
        end
      end
    end
    o_engine.ctx   <= flags_r[4].ctx;
    o_engine.pair  <= flags_r[4].pair;
    o_engine.start <= flags_r[4].start;
    o_engine.core  <= flags_r[4].core;
    o_engine.last  <= flags_r[4].last;
    o_side.ctx     <= flags_r[4].ctx;
    o_side.erase   <= flags_r[4].erase;
    for (int j = 0; j < 2; j++) o_side.apriori[j] <= unsigned'(flags_r[4].apriori[j]);
  end

  // Flag pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r        <= '0;
      o_engine.valid <= 1'b0;
      o_side.valid   <= 1'b0;
    end else begin
      valid_r        <= {valid_r[DEPTH-2:0], i_step.valid};
      o_engine.valid <= valid_r[4];
      o_side.valid   <= valid_r[4];
    end
  end

  always_ff @(posedge i_clk) begin
    flags_r[0] <= flags_in;
    for (int stage = 1; stage < DEPTH; stage++) flags_r[stage] <= flags_r[stage-1];
  end

`ifndef SYNTHESIS
  // Checks
  logic bm_over;

  always_comb begin
    bm_over = 1'b0;
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int m = 0; m < MAX_BRANCHES; m++) begin
        if (o_engine.bm[s][m] > (o_engine.pair ? unsigned'(BM_W'(BM_MAX_2T)) : unsigned'(BM_W'(BM_MAX_1T))))
          bm_over = 1'b1;
      end
    end
  end

  a_bm_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_engine.valid |-> !bm_over)
  else $error("branch metric above BM_MAX");

  a_erase_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    valid_r[4] && flags_r[4].erase |-> channel_r == '0)
  else $error("erased step with a nonzero channel term");
`endif

endmodule
