// LLR conversion lane behind one engine. Each decided core step is paired with
// the BMU's sideband for the same context, turned into bit LLRs with the tie
// rule, made extrinsic, scaled and saturated, and gathered 16 steps at a time
// into a word that waits for the retirement store's write port.
module sbr_llr_lane
  import sbr_pkg::*;
  import sbr_llr_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_clear,
    input  logic                                 i_issue_valid,
    input  logic                                 i_issue_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    // The lane uses the slot, sub-detector, tracks, step range and rslot only.
    input  win_desc_t                            i_issue_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [   NUM_SLOTS-1:0][3:0] i_llr_scale,
    input  eng_out_t                             i_engine_out,
    input  side_t                                i_side,
    output logic         [NUM_CONTEXTS-1:0]      o_word_valid,
    output retire_word_t [NUM_CONTEXTS-1:0]      o_word,
    input  logic         [NUM_CONTEXTS-1:0]      i_word_grant,
    output logic         [NUM_CONTEXTS-1:0]      o_ctx_done,
    output logic                                 o_dec_write_valid,
    output logic         [      SLOT_W-1:0]      o_dec_write_slot,
    output logic         [      STEP_W-1:0]      o_dec_write_step,
    output logic                                 o_dec_write_bit
);

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [APR_W:0] apr_t;
  typedef logic signed [EXT_W-1:0] ext_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // Context registers
  logic [NUM_CONTEXTS-1:0] busy_r;
  logic [NUM_CONTEXTS-1:0][RSLOT_W-1:0] rslot_r;
  logic [NUM_CONTEXTS-1:0][SLOT_W-1:0] slot_r;
  logic [NUM_CONTEXTS-1:0] pair_r;
  logic [NUM_CONTEXTS-1:0] lower_r;
  logic [NUM_CONTEXTS-1:0][1:0] out_bits_r;
  logic [NUM_CONTEXTS-1:0][3:0] scale_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] step_r;
  logic [NUM_CONTEXTS-1:0][SLOT_WORD_W-1:0] word_r;
  logic [NUM_CONTEXTS-1:0][$clog2(WORD_STEPS)-1:0] lane_r;
  logic [NUM_CONTEXTS-1:0][QUALITY_W-1:0] quality_r;
  llr_word_t [NUM_CONTEXTS-1:0] gather_r;
  logic [NUM_CONTEXTS-1:0] pending_valid_r;
  retire_word_t [NUM_CONTEXTS-1:0] pending_r;

  // Side queues
  localparam int SIDE_PTR_W = $clog2(SIDE_DEPTH);
  localparam int SIDE_LEVEL_W = $clog2(SIDE_DEPTH + 1);

  logic [NUM_CONTEXTS-1:0] side_empty;
  logic [NUM_CONTEXTS-1:0] side_full;
  logic [NUM_CONTEXTS-1:0] side_in;
  logic [NUM_CONTEXTS-1:0] side_push;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] side_step_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] core_first_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] core_last_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] last_step_r;
  logic [NUM_CONTEXTS-1:0] words_done_r;
  logic [NUM_CONTEXTS-1:0] side_done_r;
  logic [NUM_CONTEXTS-1:0] side_pop;
  logic [NUM_CONTEXTS-1:0] side_write;
  logic [NUM_CONTEXTS-1:0] side_read;
  logic [NUM_CONTEXTS-1:0][SIDE_LEVEL_W-1:0] side_level;
  logic [NUM_CONTEXTS-1:0][SIDE_PTR_W-1:0] side_write_ptr_r;
  logic [NUM_CONTEXTS-1:0][SIDE_PTR_W-1:0] side_read_ptr_r;
  logic [NUM_CONTEXTS-1:0][SIDE_LEVEL_W-1:0] side_level_r;

  // Pipeline registers
  logic a_valid_r;
  logic a_ctx_r;
  logic a_last_r;
  logic [SYM_W-1:0] a_symbol_r;
  logic [NUM_SYMBOLS-1:0][REL_W-1:0] a_rel_r;

  logic b_valid_r;
  logic b_ctx_r;
  logic b_last_r;
  llr_t [1:0] b_llr_r;
  logic b_erase;
  apr_t [1:0] b_apr;

  logic c_valid_r;
  logic c_ctx_r;
  logic c_last_r;
  prod_t [1:0] c_prod_r;
  logic c_erase_r;
  logic [1:0] c_weak_r;

  // Side queues, one per context, in one RAM with the context as the top
  // address bit. The BMU sends every step of a window, and only core steps
  // are queued, so its last warm-up step is seen too.
  for (genvar ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin : g_side
    localparam logic CTX_BIT = ctx == 1;

    assign side_in[ctx] = i_side.valid && i_side.ctx == CTX_BIT;
    assign side_push[ctx] = side_in[ctx] && side_step_r[ctx] >= core_first_r[ctx]
        && side_step_r[ctx] <= core_last_r[ctx];
    assign side_pop[ctx] = i_engine_out.valid && i_engine_out.ctx == CTX_BIT;
    assign side_write[ctx] = side_push[ctx] && (!side_full[ctx] || side_read[ctx]);
    assign side_read[ctx] = side_pop[ctx] && !side_empty[ctx];
    assign side_empty[ctx] = side_level_r[ctx] == '0;
    assign side_full[ctx] = side_level_r[ctx] == SIDE_LEVEL_W'(SIDE_DEPTH);
    assign side_level[ctx] = side_level_r[ctx];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        side_write_ptr_r[ctx] <= '0;
        side_read_ptr_r[ctx]  <= '0;
        side_level_r[ctx]     <= '0;
      end else begin
        if (side_write[ctx]) side_write_ptr_r[ctx] <= side_write_ptr_r[ctx] + 1'b1;
        if (side_read[ctx]) side_read_ptr_r[ctx] <= side_read_ptr_r[ctx] + 1'b1;
        side_level_r[ctx] <= side_level_r[ctx] + SIDE_LEVEL_W'(side_write[ctx])
            - SIDE_LEVEL_W'(side_read[ctx]);
      end
    end
  end

  // Side RAM
  // Both ports are registered so that the macro pins are driven by flops. A
  // write lands one cycle after its side_t and a read one cycle after its
  // engine step, so an entry is still written at least a cycle before it is
  // read. The sideband then comes out of the RAM next to the stage B
  // registers, which is where the extrinsic first needs it.
  logic side_write_r;
  logic [SIDE_PTR_W:0] side_write_addr_r;
  logic [SIDE_W-1:0] side_write_data_r;
  logic side_read_r;
  logic [SIDE_PTR_W:0] side_read_addr_r;
  logic [SIDE_W-1:0] side_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      side_write_r <= 1'b0;
      side_read_r  <= 1'b0;
    end else begin
      side_write_r <= |side_write;
      side_read_r  <= |side_read;
    end
  end

  always_ff @(posedge i_clk) begin
    side_write_addr_r <= {i_side.ctx, side_write_ptr_r[i_side.ctx]};
    side_write_data_r <= {i_side.erase, i_side.apriori};
    side_read_addr_r  <= {i_engine_out.ctx, side_read_ptr_r[i_engine_out.ctx]};
  end

  sbr_ram_1r1w #(
      .WIDTH    (SIDE_W),
      .DEPTH    (NUM_CONTEXTS * SIDE_DEPTH),
      .MACRO_ANY(1'b1)
  ) u_side (
      .i_clk  (i_clk),
      .i_we   (side_write_r),
      .i_waddr(side_write_addr_r),
      .i_wdata(side_write_data_r),
      .i_re   (side_read_r),
      .i_raddr(side_read_addr_r),
      .o_rdata(side_head)
  );

  // Stage A: engine step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) a_valid_r <= 1'b0;
    else a_valid_r <= i_engine_out.valid;
  end

  always_ff @(posedge i_clk) begin
    a_ctx_r    <= i_engine_out.ctx;
    a_last_r   <= i_engine_out.last;
    a_symbol_r <= i_engine_out.symbol;
    a_rel_r    <= i_engine_out.rel;
  end

  // Stage B: bit LLRs
  function automatic logic [REL_W-1:0] rel_min(input logic [REL_W-1:0] a,
                                               input logic [REL_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // A tie gives one LSB with the sign of the decided bit.
  function automatic llr_t bit_llr(input logic [REL_W-1:0] rel_one,
                                   input logic [REL_W-1:0] rel_zero, input logic decided);
    llr_t diff;
    diff = llr_t'({1'b0, rel_one}) - llr_t'({1'b0, rel_zero});
    if (diff == '0) diff = decided ? -llr_t'(1) : llr_t'(1);
    return diff;
  endfunction

  llr_t [1:0] bit_llr_nxt;

  always_comb begin
    if (pair_r[a_ctx_r]) begin
      bit_llr_nxt[0] =
          bit_llr(rel_min(a_rel_r[1], a_rel_r[3]), rel_min(a_rel_r[0], a_rel_r[2]), a_symbol_r[0]);
      bit_llr_nxt[1] =
          bit_llr(rel_min(a_rel_r[2], a_rel_r[3]), rel_min(a_rel_r[0], a_rel_r[1]), a_symbol_r[1]);
    end else begin
      bit_llr_nxt[0] = bit_llr(a_rel_r[1], a_rel_r[0], a_symbol_r[0]);
      bit_llr_nxt[1] = llr_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) b_valid_r <= 1'b0;
    else b_valid_r <= a_valid_r;
  end

  always_ff @(posedge i_clk) begin
    b_ctx_r  <= a_ctx_r;
    b_last_r <= a_last_r;
    b_llr_r  <= bit_llr_nxt;
  end

  assign {b_erase, b_apr} = side_head;

  // Decision store writes from lower sub-detector windows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) o_dec_write_valid <= 1'b0;
    else o_dec_write_valid <= a_valid_r && lower_r[a_ctx_r];
  end

  always_ff @(posedge i_clk) begin
    o_dec_write_slot <= slot_r[a_ctx_r];
    o_dec_write_step <= step_r[a_ctx_r];
    o_dec_write_bit  <= a_symbol_r[0];
  end

  // Stage C: extrinsic and scaling
  prod_t [1:0] prod_nxt;
  logic  [1:0] weak_nxt;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ext_t extrinsic;
      logic [LLR_W-1:0] magnitude;
      extrinsic = ext_t'(b_llr_r[b]) - ext_t'(b_apr[b]);
      prod_nxt[b] = prod_t'(extrinsic) * prod_t'($signed({1'b0, scale_r[b_ctx_r]}));
      magnitude = unsigned'(b_llr_r[b][LLR_W-1] ? -b_llr_r[b] : b_llr_r[b]);
      weak_nxt[b] = out_bits_r[b_ctx_r][b] && !b_erase && magnitude < unsigned'(LLR_W'(QUALITY_LIMIT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) c_valid_r <= 1'b0;
    else c_valid_r <= b_valid_r;
  end

  always_ff @(posedge i_clk) begin
    c_ctx_r   <= b_ctx_r;
    c_last_r  <= b_last_r;
    c_prod_r  <= prod_nxt;
    c_erase_r <= b_erase;
    c_weak_r  <= weak_nxt;
  end

  // Stage D: rounding, saturation and erasure
  llr_t [1:0] out_llr;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [PROD_W-1:0] magnitude;
      logic [PROD_W-1:0] rounded;
      magnitude = unsigned'(c_prod_r[b][PROD_W-1] ? -c_prod_r[b] : c_prod_r[b]);
      rounded   = (magnitude + unsigned'(PROD_W'(4))) >> 3;
      if (rounded > unsigned'(PROD_W'(LLR_MAX))) rounded = unsigned'(PROD_W'(LLR_MAX));
      if (c_erase_r) out_llr[b] = '0;
      else if (c_prod_r[b][PROD_W-1]) out_llr[b] = -llr_t'(rounded);
      else out_llr[b] = llr_t'(rounded);
    end
  end

  // Context bookkeeping
  logic [NUM_CONTEXTS-1:0] word_done;
  llr_word_t [NUM_CONTEXTS-1:0] gather_nxt;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      gather_nxt[ctx] = gather_r[ctx];
      word_done[ctx]  = 1'b0;
      if (c_valid_r && c_ctx_r == ctx[0]) begin
        gather_nxt[ctx][0][lane_r[ctx]] = unsigned'(out_llr[0]);
        gather_nxt[ctx][1][lane_r[ctx]] = pair_r[ctx] ? unsigned'(out_llr[1]) : '0;
        word_done[ctx]                  = lane_r[ctx] == '1 || c_last_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r          <= '0;
      pending_valid_r <= '0;
      o_ctx_done      <= '0;
      words_done_r    <= '0;
      side_done_r     <= '0;
      side_step_r     <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
        // A context is done once its last word is written and the BMU has
        // sent its last step, which trails the last core step when
        // PATH_DEPTH is shorter than the warm-up.
        o_ctx_done[ctx] <= busy_r[ctx] && words_done_r[ctx] && side_done_r[ctx];
        if (busy_r[ctx] && words_done_r[ctx] && side_done_r[ctx]) busy_r[ctx] <= 1'b0;
        if (i_word_grant[ctx] && pending_r[ctx].last) words_done_r[ctx] <= 1'b1;
        if (side_in[ctx] && side_step_r[ctx] == last_step_r[ctx]) side_done_r[ctx] <= 1'b1;
        if (side_in[ctx]) side_step_r[ctx] <= side_step_r[ctx] + 1'b1;
        if (i_issue_valid && i_issue_ctx == ctx[0]) begin
          busy_r[ctx]       <= 1'b1;
          words_done_r[ctx] <= 1'b0;
          side_done_r[ctx]  <= 1'b0;
          side_step_r[ctx]  <= i_issue_desc.first_step;
        end
        if (word_done[ctx]) pending_valid_r[ctx] <= 1'b1;
        else if (i_word_grant[ctx]) pending_valid_r[ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      if (i_issue_valid && i_issue_ctx == ctx[0]) begin
        rslot_r[ctx] <= i_issue_desc.rslot;
        slot_r[ctx] <= i_issue_desc.slot;
        pair_r[ctx] <= i_issue_desc.sub != SUB_SINGLE;
        lower_r[ctx] <= i_issue_desc.sub == SUB_LOWER;
        out_bits_r[ctx] <= {
          i_issue_desc.sub != SUB_SINGLE && i_issue_desc.out_tracks[i_issue_desc.track_low+2'd1],
          i_issue_desc.out_tracks[i_issue_desc.track_low]
        };
        scale_r[ctx] <= i_llr_scale[i_issue_desc.slot];
        core_first_r[ctx] <= i_issue_desc.core_first;
        core_last_r[ctx] <= i_issue_desc.core_last;
        last_step_r[ctx] <= i_issue_desc.last_step;
        word_r[ctx] <= '0;
        lane_r[ctx] <= '0;
        quality_r[ctx] <= '0;
        gather_r[ctx] <= '0;
      end else if (c_valid_r && c_ctx_r == ctx[0]) begin
        gather_r[ctx]  <= gather_nxt[ctx];
        lane_r[ctx]    <= lane_r[ctx] + 1'b1;
        quality_r[ctx] <= quality_r[ctx] + QUALITY_W'(c_weak_r[0]) + QUALITY_W'(c_weak_r[1]);
        if (word_done[ctx]) word_r[ctx] <= word_r[ctx] + 1'b1;
      end

      if (i_issue_valid && i_issue_ctx == ctx[0]) step_r[ctx] <= i_issue_desc.core_first;
      else if (a_valid_r && a_ctx_r == ctx[0]) step_r[ctx] <= step_r[ctx] + 1'b1;

      if (word_done[ctx]) begin
        pending_r[ctx].rslot <= rslot_r[ctx];
        pending_r[ctx].word <= word_r[ctx];
        pending_r[ctx].last <= c_last_r;
        pending_r[ctx].quality <= quality_r[ctx] + QUALITY_W'(c_weak_r[0]) + QUALITY_W'(c_weak_r[1]);
        pending_r[ctx].llr <= gather_nxt[ctx];
      end
    end
  end

  assign o_word_valid = pending_valid_r;
  assign o_word       = pending_r;

`ifndef SYNTHESIS
  // Checks
  for (genvar ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin : g_check
    a_side_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) side_push[ctx] |-> !side_full[ctx])
    else $error("side queue of context %0d overflows", ctx);

    a_side_missing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) side_pop[ctx] |-> !side_empty[ctx])
    else $error("engine step on context %0d without its sideband", ctx);

    a_issue_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_issue_valid && i_issue_ctx == ctx |-> !busy_r[ctx] && side_level[ctx] == 0)
    else $error("window issued to busy context %0d", ctx);

    a_step_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      side_pop[ctx] |-> busy_r[ctx])
    else $error("engine step on idle context %0d", ctx);

    a_pending_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      word_done[ctx] |-> !pending_valid_r[ctx] || i_word_grant[ctx])
    else $error("word of context %0d finished before the previous one was written", ctx);

    a_grant_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_word_grant[ctx] |-> pending_valid_r[ctx])
    else $error("grant without a word on context %0d", ctx);
  end

  // Every engine step reads its sideband once, and no read meets a write of
  // the same entry
  a_side_read_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) side_read_r == a_valid_r)
  else $error("side RAM read without its engine step");

  a_side_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    side_write_r && side_read_r |-> side_write_addr_r != side_read_addr_r)
  else $error("side RAM entry %0d read and written in one cycle", side_read_addr_r);

  // The survivor's own reliability is zero, so every bit LLR carries the sign
  // of the decision.
  a_survivor_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    a_valid_r |-> a_rel_r[a_symbol_r] == '0)
  else $error("survivor symbol %0d has a nonzero reliability", a_symbol_r);

  for (genvar b = 0; b < 2; b++) begin : g_sign
    a_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      a_valid_r && (b == 0 || pair_r[a_ctx_r]) |->
        bit_llr_nxt[b] != '0 && unsigned'(bit_llr_nxt[b][LLR_W-1]) == a_symbol_r[b])
    else $error("bit %0d LLR sign differs from the decision", b);
  end
`endif

endmodule
