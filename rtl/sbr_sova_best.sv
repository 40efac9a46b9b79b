// Best state of 16 modulo metrics, a balanced tree with the lower index winning
// ties. The first two levels are registered here and the last two are left
// combinational at the output, where the engine selects its output column.
module sbr_sova_best
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
(
    input  logic                     i_clk,
    input  metric_t [NUM_STATES-1:0] i_metric,
    output state_t                   o_best
);

  localparam int QUARTERS = NUM_STATES / 4;

  typedef struct packed {
    metric_t metric;
    state_t  state;
  } node_t;

  function automatic node_t pick(input node_t low, input node_t high);
    return metric_less(high.metric, low.metric) ? high : low;
  endfunction

  node_t [NUM_STATES-1:0] leaf;
  node_t [QUARTERS-1:0] quarter_nxt;
  node_t [QUARTERS-1:0] quarter_r;
  node_t [1:0] half;

  for (genvar state = 0; state < NUM_STATES; state++) begin : g_leaf
    assign leaf[state] = '{metric: i_metric[state], state: state_t'(state)};
  end

  // Levels one and two
  for (genvar quarter = 0; quarter < QUARTERS; quarter++) begin : g_quarter
    assign quarter_nxt[quarter] = pick(
        pick(leaf[4*quarter], leaf[4*quarter+1]), pick(leaf[4*quarter+2], leaf[4*quarter+3])
    );
  end

  always_ff @(posedge i_clk) begin
    quarter_r <= quarter_nxt;
  end

  // Levels three and four
  assign half[0] = pick(quarter_r[0], quarter_r[1]);
  assign half[1] = pick(quarter_r[2], quarter_r[3]);
  assign o_best  = metric_less(half[1].metric, half[0].metric) ? half[1].state : half[0].state;

  // Checks
`ifndef SYNTHESIS
  // The tree registers undefined metrics until its first edge. The modulo
  // order is only a total order while every metric lies less than half the
  // range above the minimum, so the check is skipped for any other set.
  logic   checks_armed;
  state_t lowest_r;
  logic   fits_r;

  initial checks_armed = 1'b0;

  always @(posedge i_clk) checks_armed <= 1'b1;

  // Lowest-indexed minimum by a linear scan
  always_ff @(posedge i_clk) begin
    state_t lowest;
    logic   fits;
    lowest = '0;
    for (int state = 1; state < NUM_STATES; state++) begin
      if (metric_less(i_metric[state], i_metric[lowest])) lowest = state_t'(state);
    end
    fits = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      if (metric_less(i_metric[state], i_metric[lowest])) fits = 1'b0;
    end
    lowest_r <= lowest;
    fits_r   <= fits;
  end

  a_best_is_lowest_min :
  assert property (@(posedge i_clk) disable iff (!checks_armed) fits_r |-> o_best == lowest_r)
  else $error("sbr_sova_best: best state %0d, the lowest minimum is %0d", o_best, lowest_r);
`endif

endmodule
