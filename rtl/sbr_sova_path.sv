// Register-exchange path memory with the nonbinary reliability update. Each
// state of each context holds the UPDATE_ENTRIES newest entries, and a step
// writes entry 0 from the survivor and the metric differences and updates the
// others from all four predecessors. The entry that freezes goes into a
// per-context column delay line in a register file instead of moving along the
// survivor, and every state keeps pointers to its ancestors, so the output
// reads the frozen column at the ancestor of the best state.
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
    input  logic                                 i_next_ctx,
    input  logic                                 i_next_pair,
    input  logic     [NUM_STATES-1:0][SYM_W-1:0] i_survivor,
    input  rel_vec_t [NUM_STATES-1:0]            i_delta,
    output logic                                 o_valid,
    output logic                                 o_ctx,
    output logic                                 o_pair,
    output column_t                              o_column,
    output state_t   [NUM_STATES-1:0]            o_ancestor
);

  path_t [NUM_CONTEXTS-1:0][NUM_STATES-1:0] path_held;
  path_t [NUM_STATES-1:0] path_old;
  path_t [NUM_STATES-1:0] path_nxt;

  state_t [NUM_CONTEXTS-1:0][NUM_STATES-1:0][ANCESTORS-1:0] ancestor_held;
  state_t [NUM_STATES-1:0][ANCESTORS-1:0] ancestor_old;
  state_t [NUM_STATES-1:0][ANCESTORS-1:0] ancestor_nxt;
  state_t [NUM_STATES-1:0] oldest_ancestor;

  frozen_index_t [NUM_CONTEXTS-1:0] frozen_write_r;
  frozen_index_t frozen_read;
  frozen_address_t frozen_waddr_r;
  frozen_address_t frozen_raddr_r;
  logic frozen_ctx;
  column_t frozen_in;
  logic ring_we_r;
  frozen_address_t ring_waddr_r;
  column_t ring_wdata_r;

  logic output_clk;
  logic valid_r;
  logic ctx_r;
  logic pair_r;
  state_t [NUM_STATES-1:0] ancestor_out_r;

  assign path_old     = path_held[i_ctx];
  assign ancestor_old = ancestor_held[i_ctx];

  for (genvar state = 0; state < NUM_STATES; state++) begin : g_state
    // A one-track predecessor is also a two-track one, reached by branch
    // {state[1], m}. We always address the two-track predecessors and, for
    // states with bit 1 set, move the one-track deltas to branches 2 and 3.
    localparam logic FLIP_SINGLE = 1'((state >> 1) & 1);
    localparam logic STATE_HIGH = 1'((state >> 2) & 1);
    localparam logic STATE_LOW = 1'(state & 1);

    logic flip;
    symbol_t branch;
    state_t survivor_pred;
    rel_vec_t branch_delta;
    entry_t [UPDATE_ENTRIES:0] fresh;
    entry_t [MAX_BRANCHES-1:0][UPDATE_ENTRIES-1:0] pred_path;

    assign flip          = FLIP_SINGLE && !i_pair;
    assign branch        = i_survivor[state] ^ {flip, 1'b0};
    assign survivor_pred = {STATE_HIGH, branch[1], STATE_LOW, branch[0]};

    for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_branch
      assign branch_delta[m] = flip ? i_delta[state][m^2] : i_delta[state][m];
      assign pred_path[m]    = path_old[pred_pair(state, m)];
    end

    // Newest entry
    assign fresh[0].symbol = i_survivor[state];
    for (genvar k = 1; k < NUM_SYMBOLS; k++) begin : g_fresh_rel
      assign fresh[0].rel[k] = i_delta[state][i_survivor[state]^symbol_t'(k)];
    end

    // Entries under update, the last of which freezes
    for (genvar entry = 1; entry <= UPDATE_ENTRIES; entry++) begin : g_update
      entry_t [MAX_BRANCHES-1:0] pred_entry;

      for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_pred_entry
        assign pred_entry[m] = pred_path[m][entry-1];
      end

      assign fresh[entry].symbol = pred_entry[branch].symbol;

      sbr_sova_rel_update u_rel_update (
          .i_pred  (pred_entry),
          .i_symbol(fresh[entry].symbol),
          .i_delta (branch_delta),
          .o_rel   (fresh[entry].rel)
      );
    end

    assign path_nxt[state]        = fresh[UPDATE_ENTRIES-1:0];
    assign frozen_in[state]       = fresh[UPDATE_ENTRIES];

    // Ancestor pointers move along the survivor like the path
    assign ancestor_nxt[state][0] = survivor_pred;
    for (genvar depth = 1; depth < ANCESTORS; depth++) begin : g_ancestor
      assign ancestor_nxt[state][depth] = ancestor_old[survivor_pred][depth-1];
    end

    assign oldest_ancestor[state] = i_pair ? ancestor_old[survivor_pred][FROZEN_STEPS_PAIR-2]
                                           : ancestor_old[survivor_pred][FROZEN_STEPS_SINGLE-2];
  end

  // Path and ancestor arrays of each context
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_context
    logic write_enable;
    logic write_clk;
    path_t [NUM_STATES-1:0] path_r;
    state_t [NUM_STATES-1:0][ANCESTORS-1:0] ancestor_r;

    assign write_enable = i_valid && i_ctx == 1'(c);

    sbr_clock_gate u_gate (
        .i_clk   (i_clk),
        .i_enable(write_enable),
        .o_clk   (write_clk)
    );

    always_ff @(posedge write_clk) begin
      path_r     <= path_nxt;
      ancestor_r <= ancestor_nxt;
    end

    assign path_held[c]     = path_r;
    assign ancestor_held[c] = ancestor_r;
  end

  // Frozen column delay line
  // Every context has a ring of FROZEN_RING columns. A step reads the column
  // pushed FROZEN_STEPS_PAIR (or FROZEN_STEPS_SINGLE) steps ago, and its own
  // column goes into the slot at the write pointer.
  // The addresses are formed a cycle ahead from the step in ACS stage two and
  // registered, because i_ctx fans out to thousands of selects and its
  // buffering leaves no time for the pointer arithmetic. The previous step of
  // the same context has left this stage by then, so the pointer is current.
  assign frozen_read = frozen_write_r[i_next_ctx] -
      (i_next_pair ? frozen_index_t'(FROZEN_STEPS_PAIR) : frozen_index_t'(FROZEN_STEPS_SINGLE));

  always_ff @(posedge i_clk) begin
    frozen_waddr_r <= {i_next_ctx, frozen_write_r[i_next_ctx]};
    frozen_raddr_r <= {i_next_ctx, frozen_read};
  end

  assign frozen_ctx = frozen_waddr_r[FROZEN_INDEX_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) frozen_write_r <= '0;
    else if (i_valid) frozen_write_r[frozen_ctx] <= frozen_waddr_r[FROZEN_INDEX_W-1:0] + 1'b1;
  end

  // Ring write port
  // The new column is registered and written a cycle after its step, because
  // the reliability update in front of it leaves no setup margin at the macro
  // pins. The read stays in the step's cycle. The next step of the same context
  // comes two cycles later at the earliest, so no read sees a pending write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ring_we_r <= 1'b0;
    else ring_we_r <= i_valid;
  end

  always_ff @(posedge output_clk) begin
    ring_waddr_r <= frozen_waddr_r;
    ring_wdata_r <= frozen_in;
  end

  sbr_ram_1r1w #(
      .WIDTH($bits(column_t)),
      .DEPTH(NUM_CONTEXTS * FROZEN_RING)
  ) u_frozen (
      .i_clk  (i_clk),
      .i_we   (ring_we_r),
      .i_waddr(ring_waddr_r),
      .i_wdata(ring_wdata_r),
      .i_re   (i_valid),
      .i_raddr(frozen_raddr_r),
      .o_rdata(o_column)
  );

  // Output column and pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid && !i_clear;
  end

  sbr_clock_gate u_output_gate (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .o_clk   (output_clk)
  );

  always_ff @(posedge output_clk) begin
    ctx_r          <= i_ctx;
    pair_r         <= i_pair;
    ancestor_out_r <= oldest_ancestor;
  end

  assign o_valid    = valid_r;
  assign o_ctx      = ctx_r;
  assign o_pair     = pair_r;
  assign o_ancestor = ancestor_out_r;

`ifndef SYNTHESIS
  // Undelayed ring for the checks
  localparam int RING_WORDS = NUM_CONTEXTS * FROZEN_RING;

  column_t shadow_column[RING_WORDS];
  logic [RING_WORDS-1:0] shadow_written_r;
  column_t shadow_rdata_r;
  logic shadow_check_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      shadow_column[frozen_waddr_r] <= frozen_in;
      shadow_rdata_r                <= shadow_column[frozen_raddr_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_written_r <= '0;
      shadow_check_r   <= 1'b0;
    end else begin
      shadow_check_r <= i_valid && shadow_written_r[frozen_raddr_r];
      if (i_valid) shadow_written_r[frozen_waddr_r] <= 1'b1;
    end
  end

  a_ring_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ring_we_r && i_valid |-> ring_waddr_r != frozen_raddr_r)
  else $error("frozen ring reads word %0d in the cycle of its delayed write", frozen_raddr_r);

  a_ring_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_check_r |-> o_column == shadow_rdata_r)
  else $error("frozen ring column differs from a ring written in the step's own cycle");
`endif

endmodule
