// Window issue. Every slot offers the next window of each kind, and their
// dependencies are checked into registers. The best ready window by class,
// sector age and kind goes to the lowest free context with a retirement
// slot from the free list, at most one a cycle.
module sbr_scheduler_issue
  import sbr_pkg::*;
#(
    parameter int COUNT_W = 10
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_clear,
    input  logic                                          i_drain,
    // Pass state of every slot
    input  logic      [  NUM_SLOTS-1:0]                   i_run,
    input  pass_e     [  NUM_SLOTS-1:0]                   i_pass,
    input  logic      [  NUM_SLOTS-1:0][             1:0] i_iteration,
    input  logic      [  NUM_SLOTS-1:0]                   i_apriori,
    input  mode_e     [  NUM_SLOTS-1:0]                   i_mode,
    input  logic      [  NUM_SLOTS-1:0]                   i_nbr_enable,
    input  logic      [  NUM_SLOTS-1:0][      STEP_W-1:0] i_data_len,
    input  logic      [  NUM_SLOTS-1:0][             1:0] i_rank,
    input  logic      [  NUM_SLOTS-1:0][      STEP_W-1:0] i_buf_written,
    input  logic      [  NUM_SLOTS-1:0][      STEP_W-1:0] i_apr_avail,
    input  logic      [  NUM_SLOTS-1:0]                   i_dec_ok,
    // Window generators, index 2 * slot + kind (kind 1 is upper)
    input  logic      [2*NUM_SLOTS-1:0]                   i_pending,
    input  logic      [2*NUM_SLOTS-1:0]                   i_all_issued,
    input  logic      [2*NUM_SLOTS-1:0][     COUNT_W-1:0] i_issued,
    input  logic      [2*NUM_SLOTS-1:0][      STEP_W-1:0] i_first_step,
    input  logic      [2*NUM_SLOTS-1:0][      STEP_W-1:0] i_core_first,
    input  logic      [2*NUM_SLOTS-1:0][      STEP_W-1:0] i_core_last,
    input  logic      [2*NUM_SLOTS-1:0][      STEP_W-1:0] i_last_step,
    input  logic      [2*NUM_SLOTS-1:0]                   i_last_window,
    output logic      [2*NUM_SLOTS-1:0]                   o_gen_issue,
    // Contexts and retirement slots
    input  logic      [  NUM_LANES-1:0][NUM_CONTEXTS-1:0] i_ctx_done,
    input  logic                                          i_rslot_free_valid,
    input  logic      [    RSLOT_W-1:0]                   i_rslot_free,
    output logic      [  NUM_LANES-1:0]                   o_issue_valid,
    output logic                                          o_issue_ctx,
    output win_desc_t                                     o_issue_desc,
    output logic                                          o_retire_valid,
    output win_desc_t                                     o_retire_desc,
    output logic                                          o_busy
);

  localparam int NUM_CAND = 2 * NUM_SLOTS;
  localparam int CAND_W = $clog2(NUM_CAND);
  localparam int NUM_CTX = NUM_LANES * NUM_CONTEXTS;
  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int KEY_W = 5;
  localparam int RCOUNT_W = $clog2(RETIRE_SLOTS + 1);

  // Dependency stage
  logic      [    NUM_CAND-1:0]              ready;
  logic      [    NUM_CAND-1:0][  KEY_W-1:0] key;
  logic      [    NUM_CAND-1:0]              ready_r;
  logic      [    NUM_CAND-1:0][  KEY_W-1:0] key_r;

  // Selection
  logic                                      pick_found;
  logic      [      CAND_W-1:0]              pick;
  logic      [       CTX_W-1:0]              ctx_pick;
  logic                                      ctx_found;
  logic                                      fire;
  logic      [      SLOT_W-1:0]              pick_slot;
  logic                                      pick_upper;
  win_desc_t                                 desc;

  // Context and retirement-slot state
  logic      [     NUM_CTX-1:0]              ctx_busy_r;
  logic      [     NUM_CTX-1:0]              ctx_done_flat;
  logic      [RETIRE_SLOTS-1:0][RSLOT_W-1:0] rfree_r;
  logic      [     RSLOT_W-1:0]              rfree_head_r;
  logic      [     RSLOT_W-1:0]              rfree_tail_r;
  logic      [    RCOUNT_W-1:0]              rfree_count_r;
  logic      [RETIRE_SLOTS-1:0]              rslot_busy_r;

  logic      [   NUM_LANES-1:0]              issue_valid_r;
  logic                                      issue_ctx_r;
  win_desc_t                                 issue_desc_r;
  logic                                      retire_valid_r;
  win_desc_t                                 retire_desc_r;

  function automatic logic [RSLOT_W-1:0] next_rslot(input logic [RSLOT_W-1:0] ptr);
    return (32'(ptr) == RETIRE_SLOTS - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Dependencies per candidate
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int kind = 0; kind < 2; kind++) begin
        int cand;
        logic dep;
        logic [STEP_W-1:0] data_end;
        logic [STEP_W-1:0] apr_need;
        logic [1:0] class_rank;
        cand     = 2 * slot + kind;
        data_end = STEP_W'(STEP_BIAS) + i_data_len[slot];
        apr_need = (i_last_step[cand] + 1'b1 < data_end) ? i_last_step[cand] + 1'b1 : data_end;
        dep      = 1'b1;
        if (kind == 1) begin
          dep = (32'(i_issued[2*slot]) >= 32'(i_issued[cand]) + 2 || i_all_issued[2*slot]) &&
              i_dec_ok[slot];
        end
        case (i_pass[slot])
          PASS_FIRST: begin
            if (kind == 0) dep = i_buf_written[slot] > i_core_first[cand];
            class_rank = (kind == 0) ? 2'd0 : 2'd1;
          end
          PASS_ITER: begin
            class_rank = 2'd2;
          end
          default: begin
            class_rank = 2'd3;
          end
        endcase
        if (i_apriori[slot]) dep = dep && (i_apr_avail[slot] >= apr_need);
        ready[cand] = i_run[slot] && i_pending[cand] && dep;
        key[cand]   = {class_rank, i_rank[slot], kind[0]};
      end
    end
  end

  // A generator that issues sits out one cycle while its next window's
  // dependencies are registered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ready_r <= '0;
    end else begin
      ready_r <= ready & ~o_gen_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    key_r <= key;
  end

  // Best candidate, lowest key
  always_comb begin
    pick_found = 1'b0;
    pick       = '0;
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      if (ready_r[cand] && i_pending[cand] && i_run[cand/2] &&
          (!pick_found || key_r[cand] < key_r[pick])) begin
        pick_found = 1'b1;
        pick       = CAND_W'(cand);
      end
    end
  end

  // Lowest free context
  always_comb begin
    ctx_found = 1'b0;
    ctx_pick  = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (!ctx_busy_r[ctx]) begin
        ctx_found = 1'b1;
        ctx_pick  = CTX_W'(ctx);
      end
    end
  end

  assign fire       = pick_found && ctx_found && rfree_count_r != '0 && !i_drain;
  assign pick_slot  = SLOT_W'(pick >> 1);
  assign pick_upper = pick[0];

  always_comb begin
    o_gen_issue = '0;
    if (fire) o_gen_issue[pick] = 1'b1;
  end

  // Descriptor of the picked window
  always_comb begin
    desc             = '0;
    desc.slot        = pick_slot;
    desc.pass        = i_pass[pick_slot];
    desc.iteration   = i_iteration[pick_slot];
    desc.apriori     = i_apriori[pick_slot];
    desc.first_step  = i_first_step[pick];
    desc.core_first  = i_core_first[pick];
    desc.core_last   = i_core_last[pick];
    desc.last_step   = i_last_step[pick];
    desc.rslot       = rfree_r[rfree_head_r];
    desc.last_window = i_last_window[pick];
    if (pick_upper) begin
      desc.sub        = SUB_UPPER;
      desc.track_low  = 2'd1;
      desc.out_tracks = 3'b110;
      desc.iti        = ITI_DECIDED;
    end else begin
      desc.track_low = 2'd0;
      desc.iti       = i_nbr_enable[pick_slot] ? ITI_KNOWN : ITI_NONE;
      case (i_mode[pick_slot])
        MODE_ONE: begin
          desc.sub        = SUB_SINGLE;
          desc.out_tracks = 3'b001;
        end
        MODE_TWO: begin
          desc.sub        = SUB_PAIR;
          desc.out_tracks = 3'b011;
        end
        default: begin
          desc.sub        = SUB_LOWER;
          desc.out_tracks = 3'b001;
        end
      endcase
    end
  end

  // Contexts
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
        ctx_done_flat[lane*NUM_CONTEXTS+ctx] = i_ctx_done[lane][ctx];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ctx_busy_r <= '0;
    end else begin
      ctx_busy_r <= (ctx_busy_r & ~ctx_done_flat) | (fire ? NUM_CTX'(1) << ctx_pick : '0);
    end
  end

  // Retirement-slot free list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int rslot = 0; rslot < RETIRE_SLOTS; rslot++) rfree_r[rslot] <= RSLOT_W'(rslot);
      rfree_head_r  <= '0;
      rfree_tail_r  <= '0;
      rfree_count_r <= RCOUNT_W'(RETIRE_SLOTS);
      rslot_busy_r  <= '0;
    end else begin
      if (fire) begin
        rfree_head_r                        <= next_rslot(rfree_head_r);
        rslot_busy_r[rfree_r[rfree_head_r]] <= 1'b1;
      end
      if (i_rslot_free_valid) begin
        rfree_r[rfree_tail_r]      <= i_rslot_free;
        rfree_tail_r               <= next_rslot(rfree_tail_r);
        rslot_busy_r[i_rslot_free] <= 1'b0;
      end
      rfree_count_r <= rfree_count_r + RCOUNT_W'(i_rslot_free_valid) - RCOUNT_W'(fire);
    end
  end

  // Issue and retirement outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      issue_valid_r  <= '0;
      retire_valid_r <= 1'b0;
    end else begin
      issue_valid_r  <= fire ? NUM_LANES'(1) << (ctx_pick >> $clog2(NUM_CONTEXTS)) : '0;
      retire_valid_r <= issue_valid_r != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      issue_ctx_r  <= ctx_pick[0];
      issue_desc_r <= desc;
    end
    if (issue_valid_r != '0) retire_desc_r <= issue_desc_r;
  end

  assign o_issue_valid  = issue_valid_r;
  assign o_issue_ctx    = issue_ctx_r;
  assign o_issue_desc   = issue_desc_r;
  assign o_retire_valid = retire_valid_r;
  assign o_retire_desc  = retire_desc_r;
  assign o_busy         = ctx_busy_r != '0;

`ifndef SYNTHESIS
  // Checks
  a_ctx_free_on_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    fire |-> !ctx_busy_r[ctx_pick])
  else $error("sbr_scheduler_issue: context %0d issued while busy", ctx_pick);

  a_ctx_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (ctx_done_flat & ~ctx_busy_r) == '0)
  else $error("sbr_scheduler_issue: done from an idle context");

  a_rslot_free_on_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    fire |-> !rslot_busy_r[rfree_r[rfree_head_r]])
  else $error("sbr_scheduler_issue: retirement slot %0d reused while held", rfree_r[rfree_head_r]);

  a_rslot_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_rslot_free_valid |-> rslot_busy_r[i_rslot_free])
  else $error("sbr_scheduler_issue: retirement slot %0d freed while not held", i_rslot_free);

  a_rslot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    32'(rfree_count_r) + 32'($countones(
      rslot_busy_r
  )) == RETIRE_SLOTS)
  else $error("sbr_scheduler_issue: retirement free list and held slots disagree");

  a_no_issue_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_drain |-> !fire)
  else $error("sbr_scheduler_issue: issue during drain");

  a_issue_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(issue_valid_r))
  else $error("sbr_scheduler_issue: more than one lane issued");

  a_retire_in_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    issue_valid_r != '0 |=> retire_valid_r && retire_desc_r == $past(
      issue_desc_r
  ))
  else $error("sbr_scheduler_issue: window handed to retirement out of issue order");
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n && !i_clear) begin
      assert (!fire || !ctx_busy_r[ctx_pick]);
      assert (!fire || !rslot_busy_r[rfree_r[rfree_head_r]]);
      assert (!i_rslot_free_valid || rslot_busy_r[i_rslot_free]);
    end
  end
`endif

endmodule
