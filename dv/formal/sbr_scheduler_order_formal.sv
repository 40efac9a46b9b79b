// Formal harness: windows of every slot and kind are issued, and handed to
// retirement, once each and in step order, and the issue never stalls
module sbr_scheduler_order_formal
  import sbr_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_drain,
    input logic  [NUM_SLOTS-1:0]                   i_pass_start,
    input logic  [NUM_SLOTS-1:0][             1:0] i_kind_enable,
    input logic  [NUM_SLOTS-1:0]                   i_run,
    input pass_e [NUM_SLOTS-1:0]                   i_pass,
    input logic  [NUM_SLOTS-1:0][             1:0] i_iteration,
    input logic  [NUM_SLOTS-1:0]                   i_apriori,
    input mode_e [NUM_SLOTS-1:0]                   i_mode,
    input logic  [NUM_SLOTS-1:0]                   i_nbr_enable,
    input logic  [NUM_SLOTS-1:0][      STEP_W-1:0] i_data_len,
    input logic  [NUM_SLOTS-1:0][             1:0] i_rank,
    input logic  [NUM_SLOTS-1:0][      STEP_W-1:0] i_buf_written,
    input logic  [NUM_SLOTS-1:0][      STEP_W-1:0] i_apr_avail,
    input logic  [NUM_SLOTS-1:0]                   i_dec_ok,
    input logic  [NUM_SLOTS-1:0]                   i_abort_known,
    input logic  [NUM_SLOTS-1:0][      STEP_W-1:0] i_end_step,
    input logic  [NUM_LANES-1:0][NUM_CONTEXTS-1:0] i_ctx_done,
    input logic                                    i_rslot_free_valid,
    input logic  [  RSLOT_W-1:0]                   i_rslot_free
);

  localparam int COUNT_W = 10;
  localparam int NUM_GEN = 2 * NUM_SLOTS;
  localparam int NUM_CTX = NUM_LANES * NUM_CONTEXTS;

  logic      [  NUM_GEN-1:0]              gen_pending;
  logic      [  NUM_GEN-1:0]              gen_all_issued;
  logic      [  NUM_GEN-1:0][COUNT_W-1:0] gen_issued;
  logic      [  NUM_GEN-1:0][ STEP_W-1:0] gen_first_step;
  logic      [  NUM_GEN-1:0][ STEP_W-1:0] gen_core_first;
  logic      [  NUM_GEN-1:0][ STEP_W-1:0] gen_core_last;
  logic      [  NUM_GEN-1:0][ STEP_W-1:0] gen_last_step;
  logic      [  NUM_GEN-1:0]              gen_last_window;
  logic      [  NUM_GEN-1:0]              gen_issue;
  logic      [  NUM_GEN-1:0]              gen_done;
  logic      [NUM_LANES-1:0]              issue_valid;
  logic                                   issue_ctx;
  win_desc_t                              issue_desc;
  logic                                   retire_valid;
  win_desc_t                              retire_desc;
  logic                                   busy;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    for (genvar kind = 0; kind < 2; kind++) begin : g_kind
      sbr_scheduler_tiler #(
          .UPPER  (kind == 1),
          .COUNT_W(COUNT_W)
      ) u_tiler (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_clear      (1'b0),
          .i_start      (i_pass_start[slot]),
          .i_enable     (i_kind_enable[slot][kind]),
          .i_data_len   (i_data_len[slot]),
          .i_abort_known(i_abort_known[slot]),
          .i_end_step   (i_end_step[slot]),
          .i_issue      (gen_issue[2*slot+kind]),
          .o_pending    (gen_pending[2*slot+kind]),
          .o_all_issued (gen_all_issued[2*slot+kind]),
          .o_issued     (gen_issued[2*slot+kind]),
          .o_first_step (gen_first_step[2*slot+kind]),
          .o_core_first (gen_core_first[2*slot+kind]),
          .o_core_last  (gen_core_last[2*slot+kind]),
          .o_last_step  (gen_last_step[2*slot+kind]),
          .o_last_window(gen_last_window[2*slot+kind])
      );

      assign gen_done[2*slot+kind] = u_tiler.done_r;
    end
  end

  sbr_scheduler_issue #(
      .COUNT_W(COUNT_W)
  ) u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (1'b0),
      .i_drain           (i_drain),
      .i_run             (i_run),
      .i_pass            (i_pass),
      .i_iteration       (i_iteration),
      .i_apriori         (i_apriori),
      .i_mode            (i_mode),
      .i_nbr_enable      (i_nbr_enable),
      .i_data_len        (i_data_len),
      .i_rank            (i_rank),
      .i_buf_written     (i_buf_written),
      .i_apr_avail       (i_apr_avail),
      .i_dec_ok          (i_dec_ok),
      .i_pending         (gen_pending),
      .i_all_issued      (gen_all_issued),
      .i_issued          (gen_issued),
      .i_first_step      (gen_first_step),
      .i_core_first      (gen_core_first),
      .i_core_last       (gen_core_last),
      .i_last_step       (gen_last_step),
      .i_last_window     (gen_last_window),
      .o_gen_issue       (gen_issue),
      .i_ctx_done        (i_ctx_done),
      .i_rslot_free_valid(i_rslot_free_valid),
      .i_rslot_free      (i_rslot_free),
      .o_issue_valid     (issue_valid),
      .o_issue_ctx       (issue_ctx),
      .o_issue_desc      (issue_desc),
      .o_retire_valid    (retire_valid),
      .o_retire_desc     (retire_desc),
      .o_busy            (busy)
  );

  // Reference state kept by the harness
  logic                                     init_r = 1'b1;
  logic      [     NUM_GEN-1:0][STEP_W-1:0] expect_next_r;
  logic      [     NUM_GEN-1:0]             finished_r;
  logic      [     NUM_CTX-1:0]             ctx_busy_r;
  logic      [RETIRE_SLOTS-1:0]             rslot_held_r;
  logic                                     issue_seen_r;
  win_desc_t                                issue_prev_r;
  logic      [     NUM_CTX-1:0]             ctx_done_flat;
  int                                       gen;
  int                                       ctx;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int index = 0; index < NUM_CONTEXTS; index++) begin
        ctx_done_flat[lane*NUM_CONTEXTS+index] = i_ctx_done[lane][index];
      end
    end
  end

  assign gen = 2 * int'(issue_desc.slot) + int'(issue_desc.sub == SUB_UPPER);
  always_comb begin
    ctx = int'(issue_ctx);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (issue_valid[lane]) ctx = NUM_CONTEXTS * lane + int'(issue_ctx);
    end
  end

  // Environment: a pass starts only while its slot does not run, a sector's
  // length is a multiple of 16 up to the maximum and stays put, contexts
  // report done only when busy, and only held retirement slots come back.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      assume (!(i_pass_start[slot] && i_run[slot]));
      assume (i_data_len[slot][3:0] == '0);
      assume (32'(i_data_len[slot]) <= MAX_DATA_STEPS);
    end
    assume ((ctx_done_flat & ~ctx_busy_r) == '0);
    assume (32'(i_rslot_free) < RETIRE_SLOTS);
    assume (!i_rslot_free_valid || rslot_held_r[i_rslot_free]);
  end

  logic [NUM_SLOTS-1:0][STEP_W-1:0] data_len_r;

  always_ff @(posedge i_clk) begin
    init_r     <= 1'b0;
    data_len_r <= i_data_len;
    if (!init_r) assume (i_data_len == data_len_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_next_r <= '0;
      finished_r    <= '1;
      ctx_busy_r    <= '0;
      rslot_held_r  <= '0;
      issue_seen_r  <= 1'b0;
    end else begin
      issue_seen_r <= issue_valid != '0;
      issue_prev_r <= issue_desc;
      ctx_busy_r   <= ctx_busy_r & ~ctx_done_flat;
      if (i_rslot_free_valid) rslot_held_r[i_rslot_free] <= 1'b0;
      if (issue_valid != '0) begin
        expect_next_r[gen]             <= issue_desc.core_last + 1'b1;
        finished_r[gen]                <= issue_desc.last_window;
        ctx_busy_r[ctx]                <= 1'b1;
        rslot_held_r[issue_desc.rslot] <= 1'b1;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (i_pass_start[slot]) begin
          for (int kind = 0; kind < 2; kind++) begin
            expect_next_r[2*slot+kind] <= STEP_W'(STEP_BIAS);
            finished_r[2*slot+kind]    <= 1'b0;
          end
        end
      end
    end
  end

  // Each window once, in step order, and retirement in issue order
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      if (issue_valid != '0) begin
        assert (!finished_r[gen]);
        assert (issue_desc.core_first == expect_next_r[gen]);
        assert (issue_desc.core_last >= issue_desc.core_first);
        assert (!ctx_busy_r[ctx]);
        assert (!rslot_held_r[issue_desc.rslot]);
        assert ((issue_valid & (issue_valid - 1'b1)) == '0);
      end
      assert (retire_valid == issue_seen_r);
      if (retire_valid) assert (retire_desc == issue_prev_r);
    end
  end

  // Progress: while a window of a running slot has its inputs, a context and a
  // retirement slot are free and no drain is on, some window is issued within
  // PROGRESS_BOUND cycles. The count is kept per generator, because an abort
  // can take a window away after its dependencies were registered. A pass
  // must not stop running while a window of it is pending, which the sector
  // table guarantees.
  localparam int PROGRESS_BOUND = 3;

  logic [  NUM_GEN-1:0]      gen_inputs_in;
  logic                      resources_free;
  logic [  NUM_GEN-1:0][3:0] wait_r;
  logic [NUM_SLOTS-1:0]      run_r;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int kind = 0; kind < 2; kind++) begin
        int index;
        logic inputs_in;
        logic [STEP_W-1:0] data_end;
        logic [STEP_W-1:0] apr_need;
        index = 2 * slot + kind;
        data_end = STEP_W'(STEP_BIAS) + i_data_len[slot];
        apr_need  = (gen_last_step[index] + 1'b1 < data_end) ? gen_last_step[index] + 1'b1 : data_end;
        inputs_in = 1'b1;
        if (kind == 1) begin
          inputs_in = i_dec_ok[slot] && (gen_all_issued[2*slot] ||
              32'(gen_issued[2*slot]) >= 32'(gen_issued[index]) + 2);
        end
        if (i_pass[slot] == PASS_FIRST && kind == 0) begin
          inputs_in = i_buf_written[slot] > gen_core_first[index];
        end
        if (i_apriori[slot]) inputs_in = inputs_in && i_apr_avail[slot] >= apr_need;
        gen_inputs_in[index] = i_run[slot] && gen_pending[index] && inputs_in;
      end
    end
    resources_free = !i_drain && ctx_busy_r != '1 && rslot_held_r != '1;
  end

  always_ff @(posedge i_clk) begin
    run_r <= i_run;
    if (i_rst_n && !init_r) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        assume (!(run_r[slot] && !i_run[slot] && (gen_pending[2*slot] || gen_pending[2*slot+1])));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < NUM_GEN; index++) begin
      if (!i_rst_n || issue_valid != '0 || !(gen_inputs_in[index] && resources_free)) begin
        wait_r[index] <= '0;
      end else if (wait_r[index] != '1) begin
        wait_r[index] <= wait_r[index] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      for (int index = 0; index < NUM_GEN; index++) assert (32'(wait_r[index]) < PROGRESS_BOUND);
    end
  end

  // Strengthening for induction. The harness learns of an issue one cycle
  // after the tiler and the issue unit do, so each mirror equals the design's
  // own state but for the window now reported on issue_valid.
  logic                    reported;
  logic [     NUM_CTX-1:0] reported_ctx;
  logic [RETIRE_SLOTS-1:0] reported_rslot;

  assign reported       = issue_valid != '0;
  assign reported_ctx   = reported ? NUM_CTX'(1) << ctx : '0;
  assign reported_rslot = reported ? RETIRE_SLOTS'(1) << issue_desc.rslot : '0;

  function automatic int rfree_position(input int offset);
    return (int'(u_issue.rfree_head_r) + offset) % RETIRE_SLOTS;
  endfunction

  always_comb begin
    if (i_rst_n && !init_r) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int kind = 0; kind < 2; kind++) begin
          int index;
          logic [STEP_W-1:0] data_end;
          index    = 2 * slot + kind;
          data_end = STEP_W'(STEP_BIAS) + i_data_len[slot];
          if (reported && gen == index) begin
            assert (gen_done[index] == issue_desc.last_window);
            if (!issue_desc.last_window)
              assert (gen_core_first[index] == issue_desc.core_last + 1'b1);
          end
          if (!gen_done[index]) begin
            assert (gen_core_first[index] >= STEP_W'(STEP_BIAS));
            assert (gen_core_first[index] < data_end);
            if (!(reported && gen == index)) begin
              assert (!finished_r[index]);
              assert (gen_core_first[index] == expect_next_r[index]);
            end
          end
        end
      end

      assert (u_issue.ctx_busy_r == (ctx_busy_r | reported_ctx));
      assert ((ctx_busy_r & reported_ctx) == '0);
      assert (u_issue.rslot_busy_r == (rslot_held_r | reported_rslot));
      assert ((rslot_held_r & reported_rslot) == '0);

      assert (32'(u_issue.rfree_count_r) <= RETIRE_SLOTS);
      assert (32'(u_issue.rfree_head_r) < RETIRE_SLOTS);
      assert (int'(u_issue.rfree_tail_r) == rfree_position(int'(u_issue.rfree_count_r)));
      assert (32'(u_issue.rfree_count_r) + 32'($countones(u_issue.rslot_busy_r)) == RETIRE_SLOTS);
      for (int offset = 0; offset < RETIRE_SLOTS; offset++) begin
        logic [RSLOT_W-1:0] listed;
        listed = u_issue.rfree_r[rfree_position(offset)];
        if (offset < int'(u_issue.rfree_count_r)) begin
          assert (32'(listed) < RETIRE_SLOTS);
          assert (!u_issue.rslot_busy_r[listed]);
          for (int other = offset + 1; other < RETIRE_SLOTS; other++) begin
            if (other < int'(u_issue.rfree_count_r))
              assert (listed != u_issue.rfree_r[rfree_position(other)]);
          end
        end
      end

      for (int index = 0; index < NUM_GEN; index++) begin
        if (wait_r[index] != '0) assert (u_issue.ready_r[index] || reported);
        if (32'(wait_r[index]) >= 2) assert (reported);
      end
    end
  end

endmodule
