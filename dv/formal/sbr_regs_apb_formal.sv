// Proof harness for the APB4 register port
module sbr_regs_apb_formal
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic            [  APB_ADDR_W-1:0] i_paddr,
    input logic                               i_psel,
    input logic                               i_penable,
    input logic                               i_pwrite,
    input logic            [  APB_DATA_W-1:0] i_pwdata,
    input logic            [APB_DATA_W/8-1:0] i_pstrb,
    input logic            [             2:0] i_pprot,
    input logic            [   NUM_DRAIN-1:0] i_drained,
    input capture_status_t                    i_capture_status,
    input logic                               i_slot_free_valid,
    input logic            [      SLOT_W-1:0] i_slot_free,
    input logic                               i_cmd_pop,
    input logic                               i_fetch_ready,
    input logic                               i_retry_ready,
    input logic                               i_status_valid,
    input status_t                            i_status,
    input logic            [  NUM_EVENTS-1:0] i_events,
    input logic            [ NUM_READERS-1:0] i_reader_failed,
    input logic                               i_copy_rst_n,
    input logic            [  APB_ADDR_W-1:0] i_copy_paddr,
    input logic                               i_copy_psel,
    input logic                               i_copy_penable,
    input logic                               i_copy_pwrite,
    input logic            [  APB_DATA_W-1:0] i_copy_pwdata,
    input logic            [APB_DATA_W/8-1:0] i_copy_pstrb,
    input logic            [             2:0] i_copy_pprot,
    input logic            [   NUM_DRAIN-1:0] i_copy_drained,
    input capture_status_t                    i_copy_capture_status,
    input logic                               i_copy_slot_free_valid,
    input logic            [      SLOT_W-1:0] i_copy_slot_free,
    input logic                               i_copy_cmd_pop,
    input logic                               i_copy_fetch_ready,
    input logic                               i_copy_retry_ready,
    input logic                               i_copy_status_valid,
    input status_t                            i_copy_status,
    input logic            [  NUM_EVENTS-1:0] i_copy_events,
    input logic            [ NUM_READERS-1:0] i_copy_reader_failed
);

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  ctrl_t ctrl;
  logic drain;
  logic clear;
  capture_cfg_t capture_cfg;
  logic slot_take;
  logic cmd_valid;
  cmd_t cmd;
  zone_cfg_t cmd_zone;
  logic [SLOT_W-1:0] cmd_slot;
  logic fetch_valid;
  logic [SLOT_W-1:0] fetch_slot;
  logic [AXI_ADDR_W-1:0] fetch_addr;
  logic [STEP_W-1:0] fetch_len;
  logic retry_valid;
  retry_t retry;
  logic status_ready;
  logic irq;

  sbr_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_paddr          (i_paddr),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_ctrl           (ctrl),
      .o_drain          (drain),
      .i_drained        (i_drained),
      .o_clear          (clear),
      .o_capture_cfg    (capture_cfg),
      .i_capture_status (i_capture_status),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .o_slot_take      (slot_take),
      .o_cmd_valid      (cmd_valid),
      .o_cmd            (cmd),
      .o_cmd_zone       (cmd_zone),
      .o_cmd_slot       (cmd_slot),
      .i_cmd_pop        (i_cmd_pop),
      .o_fetch_valid    (fetch_valid),
      .o_fetch_slot     (fetch_slot),
      .o_fetch_addr     (fetch_addr),
      .o_fetch_len      (fetch_len),
      .i_fetch_ready    (i_fetch_ready),
      .o_retry_valid    (retry_valid),
      .o_retry          (retry),
      .i_retry_ready    (i_retry_ready),
      .i_status_valid   (i_status_valid),
      .i_status         (i_status),
      .o_status_ready   (status_ready),
      .i_events         (i_events),
      .i_reader_failed  (i_reader_failed),
      .o_irq            (irq)
  );

  sbr_regs_apb_check u_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_paddr  (i_paddr),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

`ifdef SBR_APB_READ_DEFINED
  // Second copy on the same inputs
  // Its registers start from their own free values, so after a reset the two
  // copies can only disagree on a value that depends on state left unset. The
  // copy's inputs are separate ports held equal by assumption, because with
  // shared inputs Yosys merges the two copies into one.

  always_comb begin
    assume (i_copy_rst_n == i_rst_n);
    assume (i_copy_paddr == i_paddr);
    assume (i_copy_psel == i_psel);
    assume (i_copy_penable == i_penable);
    assume (i_copy_pwrite == i_pwrite);
    assume (i_copy_pwdata == i_pwdata);
    assume (i_copy_pstrb == i_pstrb);
    assume (i_copy_pprot == i_pprot);
    assume (i_copy_drained == i_drained);
    assume (i_copy_capture_status == i_capture_status);
    assume (i_copy_slot_free_valid == i_slot_free_valid);
    assume (i_copy_slot_free == i_slot_free);
    assume (i_copy_cmd_pop == i_cmd_pop);
    assume (i_copy_fetch_ready == i_fetch_ready);
    assume (i_copy_retry_ready == i_retry_ready);
    assume (i_copy_status_valid == i_status_valid);
    assume (i_copy_status == i_status);
    assume (i_copy_events == i_events);
    assume (i_copy_reader_failed == i_reader_failed);
  end

  logic [APB_DATA_W-1:0] prdata_copy;
  logic pready_copy;
  logic pslverr_copy;
  ctrl_t ctrl_copy;
  logic drain_copy;
  logic clear_copy;
  capture_cfg_t capture_cfg_copy;
  logic slot_take_copy;
  logic cmd_valid_copy;
  cmd_t cmd_copy;
  zone_cfg_t cmd_zone_copy;
  logic [SLOT_W-1:0] cmd_slot_copy;
  logic fetch_valid_copy;
  logic [SLOT_W-1:0] fetch_slot_copy;
  logic [AXI_ADDR_W-1:0] fetch_addr_copy;
  logic [STEP_W-1:0] fetch_len_copy;
  logic retry_valid_copy;
  retry_t retry_copy;
  logic status_ready_copy;
  logic irq_copy;

  sbr_regs u_copy (
      .i_clk            (i_clk),
      .i_rst_n          (i_copy_rst_n),
      .i_paddr          (i_copy_paddr),
      .i_psel           (i_copy_psel),
      .i_penable        (i_copy_penable),
      .i_pwrite         (i_copy_pwrite),
      .i_pwdata         (i_copy_pwdata),
      .i_pstrb          (i_copy_pstrb),
      .i_pprot          (i_copy_pprot),
      .o_prdata         (prdata_copy),
      .o_pready         (pready_copy),
      .o_pslverr        (pslverr_copy),
      .o_ctrl           (ctrl_copy),
      .o_drain          (drain_copy),
      .i_drained        (i_copy_drained),
      .o_clear          (clear_copy),
      .o_capture_cfg    (capture_cfg_copy),
      .i_capture_status (i_copy_capture_status),
      .i_slot_free_valid(i_copy_slot_free_valid),
      .i_slot_free      (i_copy_slot_free),
      .o_slot_take      (slot_take_copy),
      .o_cmd_valid      (cmd_valid_copy),
      .o_cmd            (cmd_copy),
      .o_cmd_zone       (cmd_zone_copy),
      .o_cmd_slot       (cmd_slot_copy),
      .i_cmd_pop        (i_copy_cmd_pop),
      .o_fetch_valid    (fetch_valid_copy),
      .o_fetch_slot     (fetch_slot_copy),
      .o_fetch_addr     (fetch_addr_copy),
      .o_fetch_len      (fetch_len_copy),
      .i_fetch_ready    (i_copy_fetch_ready),
      .o_retry_valid    (retry_valid_copy),
      .o_retry          (retry_copy),
      .i_retry_ready    (i_copy_retry_ready),
      .i_status_valid   (i_copy_status_valid),
      .i_status         (i_copy_status),
      .o_status_ready   (status_ready_copy),
      .i_events         (i_copy_events),
      .i_reader_failed  (i_copy_reader_failed),
      .o_irq            (irq_copy)
  );

  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // The zone table is a RAM that keeps what it held, so its words are left out
  logic zone;

  assign zone = i_paddr >= 16'h2000 && i_paddr <= 16'h3FFF;

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      assert (pready == pready_copy && pslverr == pslverr_copy);
      if (i_psel && i_penable && pready && !i_pwrite && !zone) assert (prdata == prdata_copy);
    end
  end

`ifdef SBR_APB_COPY_HELPERS
  // Helper invariants
  // After a reset the copies hold the same state, apart from queue words
  // outside the queues and the registers without reset, which only feed the
  // datapath outputs. They are proved along with the rule.
  logic inv_registers;
  logic inv_preparer;
  logic inv_queues;

  always_comb begin
    inv_registers = {u_regs.pready_r, u_regs.pslverr_r, u_regs.cleared_in_access_r,
                     u_regs.prdata_r, u_regs.zone_read_r,
                     u_regs.zone_read_due_r, u_regs.enable_r, u_regs.capture_enable_r,
                     u_regs.axi_cache_r, u_regs.axi_prot_r, u_regs.nbr_outstanding_r,
                     u_regs.capture_addr_r, u_regs.capture_beats_r, u_regs.capture_cfg_r,
                     u_regs.reader_fail_clear_r, u_regs.irq_enable_r, u_regs.irq_sticky_r,
                     u_regs.cmd_word_r, u_regs.err_count_r, u_regs.cmd_dropped_r,
                     u_regs.reset_state_r, u_regs.epoch_r, u_regs.retry_valid_r} ==
                    {u_copy.pready_r, u_copy.pslverr_r, u_copy.cleared_in_access_r,
                     u_copy.prdata_r, u_copy.zone_read_r,
                     u_copy.zone_read_due_r, u_copy.enable_r, u_copy.capture_enable_r,
                     u_copy.axi_cache_r, u_copy.axi_prot_r, u_copy.nbr_outstanding_r,
                     u_copy.capture_addr_r, u_copy.capture_beats_r, u_copy.capture_cfg_r,
                     u_copy.reader_fail_clear_r, u_copy.irq_enable_r, u_copy.irq_sticky_r,
                     u_copy.cmd_word_r, u_copy.err_count_r, u_copy.cmd_dropped_r,
                     u_copy.reset_state_r, u_copy.epoch_r, u_copy.retry_valid_r};

    inv_preparer = {u_regs.u_prep.state_r, u_regs.u_prep.fetch_pending_r,
                    u_regs.u_prep.reading_r, u_regs.u_prep.read_index_r,
                    u_regs.u_prep.capture_r, u_regs.u_prep.load_read_r,
                    u_regs.u_prep.ram_enable_r, u_regs.u_prep.ram_write_r} ==
                   {u_copy.u_prep.state_r, u_copy.u_prep.fetch_pending_r,
                    u_copy.u_prep.reading_r, u_copy.u_prep.read_index_r,
                    u_copy.u_prep.capture_r, u_copy.u_prep.load_read_r,
                    u_copy.u_prep.ram_enable_r, u_copy.u_prep.ram_write_r};
  end

  // Queue pointers and the words between them
  always_comb begin
    inv_queues = 1'b1;
    if ({u_regs.u_cmd_queue.wptr_r, u_regs.u_cmd_queue.rptr_r, u_regs.u_cmd_queue.level_r,
         u_regs.u_status_queue.wptr_r, u_regs.u_status_queue.rptr_r,
         u_regs.u_status_queue.level_r, u_regs.u_capture_notes.wptr_r,
         u_regs.u_capture_notes.rptr_r, u_regs.u_capture_notes.level_r} !=
        {u_copy.u_cmd_queue.wptr_r, u_copy.u_cmd_queue.rptr_r, u_copy.u_cmd_queue.level_r,
         u_copy.u_status_queue.wptr_r, u_copy.u_status_queue.rptr_r,
         u_copy.u_status_queue.level_r, u_copy.u_capture_notes.wptr_r,
         u_copy.u_capture_notes.rptr_r, u_copy.u_capture_notes.level_r})
      inv_queues = 1'b0;
    if (u_regs.u_cmd_queue.level_r > 4'(CMD_DEPTH) ||
        u_regs.u_cmd_queue.wptr_r != u_regs.u_cmd_queue.rptr_r + 3'(u_regs.u_cmd_queue.level_r))
      inv_queues = 1'b0;
    if (u_regs.u_status_queue.level_r > 4'(STATUS_DEPTH) || u_regs.u_status_queue.wptr_r !=
        u_regs.u_status_queue.rptr_r + 3'(u_regs.u_status_queue.level_r))
      inv_queues = 1'b0;
    if (u_regs.u_capture_notes.level_r != u_regs.u_status_queue.level_r ||
        u_regs.u_capture_notes.rptr_r != u_regs.u_status_queue.rptr_r ||
        u_regs.u_capture_notes.wptr_r != u_regs.u_status_queue.wptr_r)
      inv_queues = 1'b0;
    for (int offset = 0; offset < CMD_DEPTH; offset++) begin
      logic [2:0] index;
      index = u_regs.u_cmd_queue.rptr_r + 3'(offset);
      if (4'(offset) < u_regs.u_cmd_queue.level_r &&
          u_regs.u_cmd_queue.mem[index] != u_copy.u_cmd_queue.mem[index])
        inv_queues = 1'b0;
    end
    for (int offset = 0; offset < STATUS_DEPTH; offset++) begin
      logic [2:0] index;
      index = u_regs.u_status_queue.rptr_r + 3'(offset);
      if (4'(offset) < u_regs.u_status_queue.level_r &&
          (u_regs.u_status_queue.mem[index] != u_copy.u_status_queue.mem[index] ||
           u_regs.u_capture_notes.mem[index] != u_copy.u_capture_notes.mem[index]))
        inv_queues = 1'b0;
    end
  end

  always_comb begin
    if (reset_seen_r) begin
      assert (inv_registers);
      assert (inv_preparer);
      assert (inv_queues);
    end
  end
`endif
`endif

`ifdef SBR_APB_ZONE_HELPERS
  // Helper invariants
  // A waiting zone-table access can only be held by a zone load, which reads
  // one word a cycle, and the checker's wait count stays within the words the
  // load has read. They are proved along with the rule.
  logic access;
  logic [7:0] last_word;
  logic zone_waiting;
  logic inv_wait;
  logic inv_load;

  assign access       = i_psel && i_penable;
  assign last_word    = u_regs.u_prep.LAST_WORD;
  assign zone_waiting = access && !u_regs.pready_r && u_regs.zone_access;

  always_comb begin
    inv_wait = 1'b1;
    if (u_check.wait_r != '0 && !u_check.past_waiting) inv_wait = 1'b0;
    if (u_regs.pready_r && !(u_check.past_rst_n_r && u_check.past_psel_r &&
        u_check.past_penable_r && !u_check.past_pready_r))
      inv_wait = 1'b0;
    if (access && !u_regs.pready_r && !u_regs.zone_access && u_check.wait_r != '0) inv_wait = 1'b0;
    if (zone_waiting && u_regs.u_prep.reading_r && (!u_regs.u_prep.load_read_r ||
        32'(u_check.wait_r) > 32'(u_regs.u_prep.read_index_r)))
      inv_wait = 1'b0;
    if (zone_waiting && !u_regs.u_prep.reading_r &&
        (!u_regs.zone_read_due_r || 32'(u_check.wait_r) > 32'(last_word) + 1))
      inv_wait = 1'b0;
  end

  always_comb begin
    inv_load = 1'b1;
    if (u_regs.u_prep.reading_r && (u_regs.u_prep.state_r != 2'd1 ||
        u_regs.u_prep.read_index_r > last_word))
      inv_load = 1'b0;
    if (u_regs.u_prep.load_read_r && !u_regs.u_prep.reading_r) inv_load = 1'b0;
    if (u_regs.u_prep.reading_r && !u_regs.u_prep.load_read_r && !u_regs.u_prep.ram_write_r)
      inv_load = 1'b0;
    if (u_regs.u_prep.ram_write_r && !u_regs.pready_r && !(u_check.past_psel_r &&
        u_check.past_penable_r && u_check.past_pready_r))
      inv_load = 1'b0;
  end

  always_comb begin
    if (!u_check.init_r) begin
      assert (inv_wait);
      assert (inv_load);
    end
  end
`endif

endmodule
