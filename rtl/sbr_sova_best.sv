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

endmodule
