// One 16-state SOVA engine with two interleaved contexts. A registered step
// goes through the two-stage ACS, then the path memory and reliability update
// one cycle later while the best-state tree starts on the new metrics. The
// best state then picks its frozen ancestor entry for the output, so a core
// step's decision leaves PATH_DEPTH steps of its context later, 5 cycles after
// the emitting step came in.
module sbr_sova_engine
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_clear,
    input  eng_in_t  i_step,
    output eng_out_t o_step
);

  logic accept;

  logic [NUM_CONTEXTS-1:0][PATH_DEPTH-1:0] core_history_r;
  logic [NUM_CONTEXTS-1:0] open_r;
  logic [PATH_DEPTH-1:0] history;
  logic emit_nxt;
  logic run_end_nxt;

  logic step_valid_r;
  logic step_ctx_r;
  logic step_pair_r;
  logic step_start_r;
  logic [NUM_STATES-1:0][MAX_BRANCHES-1:0][BM_W-1:0] step_bm_r;
  logic emit_r;
  logic run_end_r;

  logic [2:0] emit_pipe_r;
  logic [2:0] run_end_pipe_r;

  logic acs_valid;
  logic acs_ctx;
  logic acs_pair;
  logic acs_next_ctx;
  logic acs_next_pair;
  logic [NUM_STATES-1:0][SYM_W-1:0] survivor;
  rel_vec_t [NUM_STATES-1:0] delta;
  metric_t [NUM_STATES-1:0] metric;

  logic column_valid;
  logic column_ctx;
  logic column_pair;
  column_t column;
  state_t [NUM_STATES-1:0] ancestor;
  state_t best_state;
  entry_t best_entry;
  rel_vec_t best_relative;

  assign accept      = i_step.valid && !i_clear;

  // Core history and window state
  // A start step sees an empty history, so nothing of the previous window can
  // be emitted once a new window has begun on the context.
  assign history     = i_step.start ? '0 : core_history_r[i_step.ctx];
  assign emit_nxt    = history[PATH_DEPTH-1];
  assign run_end_nxt = !history[PATH_DEPTH-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      core_history_r <= '0;
      open_r         <= '0;
    end else if (accept) begin
      core_history_r[i_step.ctx] <= {history[PATH_DEPTH-2:0], i_step.core};
      open_r[i_step.ctx]         <= !i_step.last;
    end
  end

  // Input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) step_valid_r <= 1'b0;
    else step_valid_r <= accept;
  end

  always_ff @(posedge i_clk) begin
    if (i_step.valid) begin
      step_ctx_r   <= i_step.ctx;
      step_pair_r  <= i_step.pair;
      step_start_r <= i_step.start;
      step_bm_r    <= i_step.bm;
      emit_r       <= emit_nxt;
      run_end_r    <= run_end_nxt;
    end
  end

  sbr_sova_acs u_acs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_valid    (step_valid_r),
      .i_ctx      (step_ctx_r),
      .i_pair     (step_pair_r),
      .i_start    (step_start_r),
      .i_bm       (step_bm_r),
      .o_valid    (acs_valid),
      .o_ctx      (acs_ctx),
      .o_pair     (acs_pair),
      .o_next_ctx (acs_next_ctx),
      .o_next_pair(acs_next_pair),
      .o_survivor (survivor),
      .o_delta    (delta),
      .o_metric   (metric)
  );

  sbr_sova_path u_path (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_valid    (acs_valid),
      .i_ctx      (acs_ctx),
      .i_pair     (acs_pair),
      .i_next_ctx (acs_next_ctx),
      .i_next_pair(acs_next_pair),
      .i_survivor (survivor),
      .i_delta    (delta),
      .o_valid    (column_valid),
      .o_ctx      (column_ctx),
      .o_pair     (column_pair),
      .o_column   (column),
      .o_ancestor (ancestor)
  );

  sbr_sova_best u_best (
      .i_clk   (i_clk),
      .i_metric(metric),
      .o_best  (best_state)
  );

  // Emit flags alongside the ACS, path and best-state stages
  always_ff @(posedge i_clk) begin
    emit_pipe_r    <= {emit_pipe_r[1:0], emit_r};
    run_end_pipe_r <= {run_end_pipe_r[1:0], run_end_r};
  end

  // Output
  assign best_entry    = column[ancestor[best_state]];
  assign best_relative = {best_entry.rel, rel_t'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) o_step.valid <= 1'b0;
    else o_step.valid <= column_valid && emit_pipe_r[2];
  end

  always_ff @(posedge i_clk) begin
    if (column_valid) begin
      o_step.ctx    <= column_ctx;
      o_step.last   <= run_end_pipe_r[2];
      o_step.symbol <= best_entry.symbol;
      for (int mu = 0; mu < NUM_SYMBOLS; mu++) begin
        if (!column_pair && mu >= 2) o_step.rel[mu] <= rel_t'(REL_MAX);
        else o_step.rel[mu] <= best_relative[symbol_t'(mu)^best_entry.symbol];
      end
    end
  end

`ifndef SYNTHESIS
  // Emission model for the checks: a ring of core flags indexed by the step
  // number within the window, and the expected output valid delayed to o_step.
  localparam int RING_W = 10;
  localparam int LATENCY = 5;
  localparam logic [RING_W:0] EMIT_COUNT = (RING_W + 1)'(unsigned'(PATH_DEPTH));
  localparam logic [RING_W-1:0] EMIT_OFFSET = RING_W'(unsigned'(PATH_DEPTH));

  logic prev_accept_r;
  logic prev_ctx_r;
  logic [NUM_CONTEXTS-1:0][RING_W-1:0] ring_index_r;
  logic [NUM_CONTEXTS-1:0][RING_W:0] ring_count_r;
  logic [NUM_CONTEXTS-1:0][2**RING_W-1:0] ring_core_r;
  logic [RING_W-1:0] ring_index;
  logic [RING_W:0] ring_count;
  logic expect_emit;
  logic [LATENCY-1:0] expect_pipe_r;

  always_comb begin
    ring_index = i_step.start ? '0 : ring_index_r[i_step.ctx] + 1'b1;
    if (i_step.start) ring_count = '0;
    else if (ring_count_r[i_step.ctx][RING_W]) ring_count = ring_count_r[i_step.ctx];
    else ring_count = ring_count_r[i_step.ctx] + 1'b1;
    expect_emit = accept && ring_count >= EMIT_COUNT &&
        ring_core_r[i_step.ctx][ring_index - EMIT_OFFSET];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_accept_r <= 1'b0;
      prev_ctx_r    <= 1'b0;
    end else begin
      prev_accept_r <= accept;
      prev_ctx_r    <= i_step.ctx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ring_count_r  <= '0;
      expect_pipe_r <= '0;
    end else begin
      expect_pipe_r <= {expect_pipe_r[LATENCY-2:0], expect_emit};
      if (accept) begin
        ring_index_r[i_step.ctx]            <= ring_index;
        ring_count_r[i_step.ctx]            <= ring_count;
        ring_core_r[i_step.ctx][ring_index] <= i_step.core;
      end
    end
  end

  a_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && prev_accept_r |-> i_step.ctx != prev_ctx_r)
  else $error("context %0d stepped in two consecutive cycles", i_step.ctx);

  a_window_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !i_step.start |-> open_r[i_step.ctx])
  else $error("step without start outside a window on context %0d", i_step.ctx);

  a_core_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_step.last |-> !i_step.core && history[PATH_DEPTH-2:0] == '0)
  else $error("window on context %0d ends before its core steps are emitted", i_step.ctx);

  a_output_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step.valid == expect_pipe_r[LATENCY-1])
  else
    $error(
        "output valid %0d where the core steps give %0d", o_step.valid, expect_pipe_r[LATENCY-1]
    );
`endif

endmodule
