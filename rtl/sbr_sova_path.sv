// Register-exchange path memory with the nonbinary reliability update.
// Each state of each context holds NUM_ENTRIES dropped symbols with a 4-entry
// reliability vector. A step writes entry 0 from the survivor and the metric
// differences, updates the younger entries from all four predecessors and moves
// the frozen older entries along the survivor. It also registers the output
// column, the entry that is PATH_DEPTH steps old in the step's mode.
module sbr_sova_path
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_clear,
    input  logic                                 i_valid,
    input  logic                                 i_ctx,
    input  logic                                 i_pair,
    input  logic     [NUM_STATES-1:0][SYM_W-1:0] i_survivor,
    input  rel_vec_t [NUM_STATES-1:0]            i_delta,
    output logic                                 o_valid,
    output logic                                 o_ctx,
    output logic                                 o_pair,
    output entry_t   [NUM_STATES-1:0]            o_column
);

  stored_path_t [NUM_CONTEXTS-1:0][NUM_STATES-1:0] path_r;
  stored_path_t [NUM_STATES-1:0] path_old;
  path_t [NUM_STATES-1:0] path_nxt;
  entry_t [NUM_STATES-1:0] column_nxt;

  logic valid_r;
  logic ctx_r;
  logic pair_r;
  entry_t [NUM_STATES-1:0] column_r;

  assign path_old = path_r[i_ctx];

  for (genvar state = 0; state < NUM_STATES; state++) begin : g_state
    stored_path_t [MAX_BRANCHES-1:0] pred_path;
    stored_path_t survivor_path;

    // Predecessor paths in the step's mode
    for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_pred
      localparam state_t PRED_PAIR = pred_pair(state, m);
      localparam state_t PRED_SINGLE = pred_single(state, m);

      if (m >= 2) begin : g_pair_only
        assign pred_path[m] = path_old[PRED_PAIR];
      end else begin : g_both
        assign pred_path[m] = i_pair ? path_old[PRED_PAIR] : path_old[PRED_SINGLE];
      end
    end

    assign survivor_path             = pred_path[i_survivor[state]];

    // Newest entry
    assign path_nxt[state][0].symbol = i_survivor[state];
    assign path_nxt[state][0].rel    = i_delta[state];

    // Entries under update
    for (genvar entry = 1; entry < REL_DEPTH; entry++) begin : g_update
      rel_vec_t [MAX_BRANCHES-1:0] pred_rel;

      for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_pred_rel
        assign pred_rel[m] = pred_path[m][entry-1].rel;
      end

      assign path_nxt[state][entry].symbol = survivor_path[entry-1].symbol;

      sbr_sova_rel_update u_rel_update (
          .i_pred_rel(pred_rel),
          .i_delta   (i_delta[state]),
          .o_rel     (path_nxt[state][entry].rel)
      );
    end

    // Frozen entries
    for (genvar entry = REL_DEPTH; entry < NUM_ENTRIES; entry++) begin : g_frozen
      assign path_nxt[state][entry] = survivor_path[entry-1];
    end

    assign column_nxt[state] = i_pair ? path_nxt[state][OUT_ENTRY_PAIR]
                                      : path_nxt[state][OUT_ENTRY_SINGLE];
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int state = 0; state < NUM_STATES; state++) begin
        path_r[i_ctx][state] <= path_nxt[state][STORED_ENTRIES-1:0];
      end
    end
  end

  // Output column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid && !i_clear;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      ctx_r    <= i_ctx;
      pair_r   <= i_pair;
      column_r <= column_nxt;
    end
  end

  assign o_valid  = valid_r;
  assign o_ctx    = ctx_r;
  assign o_pair   = pair_r;
  assign o_column = column_r;

endmodule
