// Branch-metric pipeline of one lane. A step has its causal ITI removed and
// both residuals multiplied by their track's scale, then is compared with the
// context's scaled ideal-value tables, so the square of a difference is
// already the weighted distance. During setup, build slots run the table sums
// through the same two multipliers to fill those tables. Six stages, no stall.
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
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [APR_CLIP_W-1:0] apr_t;
  typedef table_t [HIGH_VALUES-1:0] full_table_t;

  // Step flags carried down the pipeline
  typedef struct packed {
    logic               ctx;
    logic [BUILD_W-1:0] build_index;
    logic               pair;
    logic               start;
    logic               core;
    logic               last;
    logic               erase;
    apr_t [1:0]         apriori;
  } flags_t;

  localparam int DEPTH = 5;

  logic [DEPTH-1:0] valid_r;
  logic [1:0] build_r;
  flags_t [DEPTH-1:0] flags_r;
  flags_t flags_in;
  ctx_param_t param;

  assign param = i_param[i_step.ctx];

  // Stage 1: ITI and residuals, or the unscaled sums of two table entries
  res_t [1:0] operand_nxt;
  logic [1:0][SCALE_W-1:0] scale_nxt;
  apr_t [1:0] apriori_nxt;

  always_comb begin
    iti_t iti;
    tap_t [2:0] tap;
    res_t partial;
    logic lower_table;
    iti = '0;
    for (int j = 0; j < ITI_TAPS; j++) begin
      if (param.iti_on && i_step.iti_use[j]) begin
        iti = iti + (i_step.iti_bit[j] ? iti_t'(param.iti_low[j]) : -iti_t'(param.iti_low[j]));
      end
    end

    // Slot k fills entries {k[0], 0} and {k[0], 1} of table k / 2.
    case (i_step.build_index[BUILD_W-1:1])
      2'd0:    tap = param.table_tap[TABLE_P];
      2'd1:    tap = param.table_tap[TABLE_Q];
      default: tap = param.table_tap[TABLE_L];
    endcase
    lower_table = i_step.build_index[BUILD_W-1:1] == 2'(TABLE_L);
    partial     = res_t'(tap[0]) + (i_step.build_index[0] ? res_t'(tap[1]) : -res_t'(tap[1]));

    if (i_step.build) begin
      operand_nxt[0] = partial - res_t'(tap[2]);
      operand_nxt[1] = partial + res_t'(tap[2]);
      scale_nxt[0]   = lower_table ? param.scale_low : param.scale_a;
      scale_nxt[1]   = scale_nxt[0];
    end else begin
      operand_nxt[0] = 2 * res_t'($signed(i_step.sample[0])) - res_t'(iti);
      operand_nxt[1] = param.pair ? 2 * res_t'($signed(i_step.sample[1])) : operand_nxt[0];
      scale_nxt[0]   = param.scale_low;
      scale_nxt[1]   = param.scale_a;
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
          build_index: i_step.build_index,
          pair: param.pair,
          start: i_step.start,
          core: i_step.core,
          last: i_step.last,
          erase: i_step.erase,
          apriori: apriori_nxt
      };

  res_t [1:0] operand_r;
  logic [1:0][SCALE_W-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    operand_r <= operand_nxt;
    scale_r   <= scale_nxt;
  end

  // Stage 2: scale products
  scaled_t [1:0] scaled_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      prod_t product;
      product = prod_t'(operand_r[j]) * prod_t'($signed({1'b0, scale_r[j]}));
      scaled_r[j] <= scaled_t'(product >>> SCALE_SHIFT);
    end
  end

  // Tables of both contexts, filled by build slots
  table_t [NUM_CONTEXTS-1:0][NUM_TABLES-1:0][TABLE_ENTRIES-1:0] entry_r;

  always_ff @(posedge i_clk) begin
    if (build_r[1]) begin
      for (int j = 0; j < 2; j++) begin
        entry_r[flags_r[1].ctx][flags_r[1].build_index[BUILD_W-1:1]][{
          flags_r[1].build_index[0], j[0]
        }] <= table_t'(scaled_r[j]);
      end
    end
  end

  // The four unstored entries of a table are the complements of the stored ones.
  function automatic full_table_t unfold(input table_t [TABLE_ENTRIES-1:0] stored);
    full_table_t values;
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      values[TABLE_ENTRIES+i]   = stored[i];
      values[TABLE_ENTRIES-1-i] = ~stored[i];
    end
    return values;
  endfunction

  // Stage 3: differences, magnitudes and saturation
  logic [UPPER_VALUES-1:0][MAG_W-1:0] upper_mag_r;
  logic [UPPER_VALUES-1:0] upper_sat_r;
  logic [LOWER_VALUES-1:0][MAG_W-1:0] lower_mag_r;
  logic [LOWER_VALUES-1:0] lower_sat_r;

  always_ff @(posedge i_clk) begin
    full_table_t first;
    full_table_t second;
    full_table_t lower;
    diff_t [HIGH_VALUES-1:0] high;
    first  = unfold(entry_r[flags_r[1].ctx][TABLE_P]);
    second = unfold(entry_r[flags_r[1].ctx][TABLE_Q]);
    lower  = unfold(entry_r[flags_r[1].ctx][TABLE_L]);
    for (int i = 0; i < HIGH_VALUES; i++) high[i] = diff_t'(scaled_r[1]) - diff_t'(first[i]);

    // r', P and Q each stand for their value plus one half, so d = r' - P - Q - 1
    // stands for d + 1/2, whose magnitude is the one's complement when d < 0.
    for (int v = 0; v < UPPER_VALUES; v++) begin
      diff_t difference;
      diff_t magnitude;
      difference = high[v/HIGH_VALUES] + ~diff_t'(second[v%HIGH_VALUES]);
      magnitude  = difference[DIFF_W-1] ? ~difference : difference;
      upper_mag_r[v] <= magnitude[MAG_W-1:0];
      upper_sat_r[v] <= |magnitude[DIFF_W-1:MAG_W];
    end

    for (int u = 0; u < LOWER_VALUES; u++) begin
      diff_t difference;
      diff_t magnitude;
      difference = diff_t'(scaled_r[0]) - diff_t'(lower[u]);
      magnitude  = difference[DIFF_W-1] ? -difference : difference;
      lower_mag_r[u] <= magnitude[MAG_W-1:0];
      lower_sat_r[u] <= |magnitude[DIFF_W-1:MAG_W];
    end
  end

  // Stage 4: squares, 255 once the magnitude passes 127
  logic [UPPER_VALUES-1:0][CHAN_W-1:0] upper_sq_r;
  logic [LOWER_VALUES-1:0][CHAN_W-1:0] lower_sq_r;

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < UPPER_VALUES; v++) begin
      logic [2*MAG_W-1:0] full;
      full = upper_mag_r[v] * upper_mag_r[v] + (2 * MAG_W)'(upper_mag_r[v]);
      upper_sq_r[v] <= upper_sat_r[v] ? '1 : CHAN_W'(full >> SQ_SHIFT);
    end
    for (int u = 0; u < LOWER_VALUES; u++) begin
      logic [2*MAG_W-1:0] full;
      full = lower_mag_r[u] * lower_mag_r[u];
      lower_sq_r[u] <= lower_sat_r[u] ? '1 : CHAN_W'(full >> SQ_SHIFT);
    end
  end

  // Stage 5: channel terms per transition
  logic [NUM_STATES-1:0][MAX_BRANCHES-1:0][CHAN_W-1:0] channel_nxt;
  logic [NUM_STATES-1:0][MAX_BRANCHES-1:0][CHAN_W-1:0] channel_r;

  // One track: v = {s'[3:0], m[0]} reads P at v[4:2] and Q at {1, v[1:0]}. The
  // two clips are compared separately because one comparator against a
  // selected limit maps much larger.
  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int m = 0; m < MAX_BRANCHES; m++) begin
        logic [CHAN_W-1:0] single;
        logic [  CHAN_W:0] sum;
        single = upper_sq_r[{s[3], s[2], s[1], 1'b1, s[0], m[0]}];
        sum = (CHAN_W + 1)'(upper_sq_r[{s[3], s[2], m[1], s[1], s[0], m[0]}]) +
            (CHAN_W + 1)'(lower_sq_r[{s[1], s[0], m[0]}]);
        if (flags_r[3].erase) channel_nxt[s][m] = '0;
        else if (flags_r[3].pair) begin
          channel_nxt[s][m] = (sum >= (CHAN_W + 1)'(C_MAX_2T)) ? CHAN_W'(C_MAX_2T) : CHAN_W'(sum);
        end else begin
          channel_nxt[s][m] = (single >= CHAN_W'(C_MAX_1T)) ? CHAN_W'(C_MAX_1T) : single;
        end
      end
    end
  end

  always_ff @(posedge i_clk) channel_r <= channel_nxt;

  // Stage 6: a-priori costs, summed per pair of new bits {s'[3], s'[1]}
  logic [1:0][1:0][CHAN_W-1:0] cost;
  logic [3:0][CHAN_W-1:0] cost_sum;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      apr_t value;
      value      = flags_r[4].apriori[j];
      cost[j][0] = value[APR_CLIP_W-1] ? unsigned'(CHAN_W'(-value)) : '0;
      cost[j][1] = value[APR_CLIP_W-1] ? '0 : unsigned'(CHAN_W'(value));
    end
    for (int bits = 0; bits < 4; bits++) begin
      if (flags_r[4].pair) cost_sum[bits] = cost[0][bits[0]] + cost[1][bits[1]];
      else cost_sum[bits] = cost[0][bits[1]];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int m = 0; m < MAX_BRANCHES; m++) begin
        if (!flags_r[4].pair && m >= 2) o_engine.bm[s][m] <= '0;
        else o_engine.bm[s][m] <= BM_W'(channel_r[s][m]) + BM_W'(cost_sum[{s[3], s[1]}]);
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
      build_r        <= '0;
      o_engine.valid <= 1'b0;
      o_side.valid   <= 1'b0;
    end else begin
      valid_r        <= {valid_r[DEPTH-2:0], i_step.valid};
      build_r        <= {build_r[0], i_step.build};
      o_engine.valid <= valid_r[DEPTH-1];
      o_side.valid   <= valid_r[DEPTH-1];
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
    valid_r[DEPTH-1] && flags_r[DEPTH-1].erase |-> channel_r == '0)
  else $error("erased step with a nonzero channel term");

  a_build_step_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !(i_step.valid && i_step.build))
  else $error("build slot and step in the same cycle");
`endif

endmodule
