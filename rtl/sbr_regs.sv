// APB4 register block: control, command and status queues, counters, interrupt and soft reset
//
// Every transfer has one wait state. The first access cycle decodes the
// address, takes the read data and decides PSLVERR, and the second completes
// the transfer and applies the write. Zone-table accesses go to the RAM in
// the preparer and wait while it loads a zone. The RAM's pins come from flops,
// so zone requests are handed over a cycle before the RAM serves them.
module sbr_regs
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // APB4
    input  logic            [  APB_ADDR_W-1:0] i_paddr,
    input  logic                               i_psel,
    input  logic                               i_penable,
    input  logic                               i_pwrite,
    input  logic            [  APB_DATA_W-1:0] i_pwdata,
    input  logic            [APB_DATA_W/8-1:0] i_pstrb,
    input  logic            [             2:0] i_pprot,
    output logic            [  APB_DATA_W-1:0] o_prdata,
    output logic                               o_pready,
    output logic                               o_pslverr,
    // Control and soft reset
    output ctrl_t                              o_ctrl,
    output logic                               o_drain,
    input  logic            [   NUM_DRAIN-1:0] i_drained,
    output logic                               o_clear,
    // Diagnostic capture
    output capture_cfg_t                       o_capture_cfg,
    input  capture_status_t                    i_capture_status,
    // Slots and prepared commands
    input  logic                               i_slot_free_valid,
    input  logic            [      SLOT_W-1:0] i_slot_free,
    output logic                               o_slot_take,
    output logic                               o_cmd_valid,
    output cmd_t                               o_cmd,
    output zone_cfg_t                          o_cmd_zone,
    output logic            [      SLOT_W-1:0] o_cmd_slot,
    input  logic                               i_cmd_pop,
    // Neighbor fetch
    output logic                               o_fetch_valid,
    output logic            [      SLOT_W-1:0] o_fetch_slot,
    output logic            [  AXI_ADDR_W-1:0] o_fetch_addr,
    output logic            [      STEP_W-1:0] o_fetch_len,
    input  logic                               i_fetch_ready,
    // Retry
    output logic                               o_retry_valid,
    output retry_t                             o_retry,
    input  logic                               i_retry_ready,
    // Status and events
    input  logic                               i_status_valid,
    input  status_t                            i_status,
    output logic                               o_status_ready,
    input  logic            [  NUM_EVENTS-1:0] i_events,
    input  logic            [ NUM_READERS-1:0] i_reader_failed,
    output logic                               o_irq
);

  localparam int REG_INDEX_W = APB_ADDR_W - 2;
  localparam int ZONE_ADDR_W = ZONE_W + $clog2(ZONE_WORDS);
  localparam int COUNT_W = 16;
  localparam int CMD_LEVEL_W = $clog2(CMD_DEPTH + 1);
  localparam int STATUS_LEVEL_W = $clog2(STATUS_DEPTH + 1);
  localparam int NUM_IRQ = NUM_EVENTS + 4;
  localparam int LEN_ALIGN_W = $clog2(WORD_STEPS);
  localparam int ADDR_ALIGN_W = $clog2(AXI_DATA_W / 8);
  localparam logic [1:0] MODE_UNUSED = 2'd3;

  // Register word indices (byte offset / 4)
  localparam logic [REG_INDEX_W-1:0] REG_CTRL = 'h00;
  localparam logic [REG_INDEX_W-1:0] REG_AXI_CFG = 'h01;
  localparam logic [REG_INDEX_W-1:0] REG_CAPTURE_ADDR_LO = 'h02;
  localparam logic [REG_INDEX_W-1:0] REG_CAPTURE_ADDR_HI = 'h03;
  localparam logic [REG_INDEX_W-1:0] REG_CAPTURE_BEATS = 'h04;
  localparam logic [REG_INDEX_W-1:0] REG_READER_FAIL = 'h05;
  localparam logic [REG_INDEX_W-1:0] REG_BLOCK_STATUS = 'h06;
  localparam logic [REG_INDEX_W-1:0] REG_IRQ_STATUS = 'h08;
  localparam logic [REG_INDEX_W-1:0] REG_IRQ_ENABLE = 'h09;
  localparam logic [REG_INDEX_W-1:0] REG_IRQ_CLEAR = 'h0A;
  localparam logic [REG_INDEX_W-1:0] REG_CAPTURE_CFG = 'h0C;
  localparam logic [REG_INDEX_W-1:0] REG_CAPTURE_STATUS = 'h0D;
  localparam logic [REG_INDEX_W-1:0] REG_CAPTURE_WRITTEN = 'h0E;
  localparam logic [REG_INDEX_W-1:0] REG_CMD_WORD0 = 'h10;
  localparam logic [REG_INDEX_W-1:0] REG_CMD_WORD1 = 'h11;
  localparam logic [REG_INDEX_W-1:0] REG_CMD_WORD2 = 'h12;
  localparam logic [REG_INDEX_W-1:0] REG_CMD_WORD3 = 'h13;
  localparam logic [REG_INDEX_W-1:0] REG_CMD_PUSH = 'h14;
  localparam logic [REG_INDEX_W-1:0] REG_CMD_DROPPED = 'h15;
  localparam logic [REG_INDEX_W-1:0] REG_RETRY = 'h18;
  localparam logic [REG_INDEX_W-1:0] REG_STATUS_WORD0 = 'h20;
  localparam logic [REG_INDEX_W-1:0] REG_STATUS_WORD5 = 'h25;
  localparam logic [REG_INDEX_W-1:0] REG_STATUS_POP = 'h26;
  localparam logic [REG_INDEX_W-1:0] REG_ERR_COUNT0 = 'h30;
  localparam logic [REG_INDEX_W-1:0] REG_ERR_COUNT_LAST = 'h37;
  localparam logic [2:0] ZONE_REGION = 3'b001;

  // Bits of the command words that hold a field
  localparam logic [3:0][APB_DATA_W-1:0] CMD_WORD_BITS = {
    32'h0000_00FF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'h0F73_37FF
  };

  typedef enum logic [1:0] {
    RESET_IDLE,
    RESET_DRAIN,
    RESET_CLEAR
  } reset_state_e;

  // Capture outcome added to a status record of the captured sector
  typedef struct packed {
    logic       done;
    logic       error;
    logic       overrun;
    logic [7:0] errors;
  } capture_note_t;

  // APB state
  logic pready_r;
  logic pslverr_r;
  logic cleared_in_access_r;
  logic [APB_DATA_W-1:0] prdata_r;
  logic zone_read_r;
  logic access_first;
  logic access_last;
  logic zone_access;
  logic zone_stall;
  logic zone_read_due_r;
  logic zone_read_missed;
  logic [REG_INDEX_W-1:0] reg_index;
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] read_data;
  logic decode_error;
  logic write_ok;
  logic staged_invalid;
  logic retry_invalid;
  logic cmd_range_error;
  logic retry_range_error;

  // Registers
  logic enable_r;
  logic capture_enable_r;
  logic [3:0] axi_cache_r;
  logic [2:0] axi_prot_r;
  logic [3:0] nbr_outstanding_r;
  logic [AXI_ADDR_W-1:0] capture_addr_r;
  logic [15:0] capture_beats_r;
  capture_cfg_t capture_cfg_r;
  logic [NUM_READERS-1:0] reader_fail_clear_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [NUM_IRQ-1:1] irq_sticky_r;
  logic [NUM_IRQ-1:0] irq_status;
  logic [3:0][APB_DATA_W-1:0] cmd_word_r;
  logic [NUM_EVENTS-1:0][COUNT_W-1:0] err_count_r;
  logic [COUNT_W-1:0] cmd_dropped_r;
  reset_state_e reset_state_r;
  logic reset_busy;

  // Queues, retry and preparer
  cmd_t staged_cmd;
  cmd_t cmd_head;
  logic cmd_push;
  logic cmd_dequeue;
  logic cmd_full;
  logic cmd_empty;
  logic [CMD_LEVEL_W-1:0] cmd_level;
  status_t status_head;
  logic status_push;
  logic status_pop;
  logic status_full;
  logic status_empty;
  logic [STATUS_LEVEL_W-1:0] status_level;
  logic [5:0][APB_DATA_W-1:0] status_word;
  capture_note_t capture_note;
  capture_note_t capture_note_head;
  logic unused_note_full;
  logic unused_note_empty;
  logic [STATUS_LEVEL_W-1:0] unused_note_level;
  logic retry_valid_r;
  retry_t retry_r;
  logic zone_read_nxt;
  logic zone_write_nxt;
  logic zone_write_done;
  logic zone_full_word;
  logic [APB_DATA_W-1:0] zone_rdata;
  logic [APB_DATA_W-1:0] zone_wdata;
  logic zone_busy;
  logic zone_busy_nxt;
  logic preparing;

  // PPROT carries no meaning for this block.
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  // Decode
  assign reg_index    = i_paddr[APB_ADDR_W-1:2];
  assign zone_access  = i_paddr[APB_ADDR_W-1:APB_ADDR_W-3] == ZONE_REGION;
  assign zone_stall   = zone_access && (zone_busy || zone_read_missed);
  assign access_first = i_psel && i_penable && !pready_r && !zone_stall;
  assign access_last  = i_psel && i_penable && pready_r;
  assign write_ok     = access_last && i_pwrite && !pslverr_r;

  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  // Status record as words
  always_comb begin
    status_word = '0;
    if (!status_empty) begin
      status_word[0][7:0]   = status_head.tag;
      status_word[0][9:8]   = status_head.epoch;
      status_word[0][11:10] = status_head.pass;
      status_word[0][13:12] = status_head.iteration;
      status_word[0][16]    = status_head.sync_fail;
      status_word[0][17]    = status_head.abort_lock;
      status_word[0][18]    = status_head.abort_servo;
      status_word[0][19]    = status_head.abort_overflow;
      status_word[0][20]    = status_head.abort_read_gate;
      status_word[0][21]    = status_head.nbr_in_time;
      status_word[0][26:24] = status_head.sync_miss;
      status_word[0][30:28] = status_head.reader_failed;
      status_word[0][22]    = capture_note_head.done;
      status_word[0][23]    = capture_note_head.error;
      status_word[0][27]    = capture_note_head.overrun;
      status_word[1][15:0]  = status_head.end_step;
      status_word[1][27:16] = status_head.sync_offset;
      status_word[2][15:0]  = status_head.erased_steps;
      status_word[2][23:16] = status_head.defect_events;
      status_word[2][31:24] = status_head.sync_retries;
      status_word[3][15:0]  = status_head.nbr_error_bits;
      status_word[3][31:16] = status_head.quality;
      status_word[4][15:0]  = status_head.mse[0];
      status_word[4][31:16] = status_head.mse[1];
      status_word[5][15:0]  = status_head.mse[2];
      status_word[5][23:16] = capture_note_head.errors;
    end
  end

  // Read mux and errors
  always_comb begin
    read_data    = '0;
    decode_error = 1'b0;
    if (zone_access) begin
      read_data = '0;
    end else begin
      case (reg_index)
        REG_CTRL: begin
          read_data[0] = enable_r;
          read_data[1] = reset_busy;
          read_data[2] = capture_enable_r;
        end
        REG_AXI_CFG: begin
          read_data[3:0]  = axi_cache_r;
          read_data[6:4]  = axi_prot_r;
          read_data[11:8] = nbr_outstanding_r;
        end
        REG_CAPTURE_ADDR_LO: read_data = capture_addr_r[31:0];
        REG_CAPTURE_ADDR_HI: read_data[AXI_ADDR_W-33:0] = capture_addr_r[AXI_ADDR_W-1:32];
        REG_CAPTURE_BEATS: read_data[15:0] = capture_beats_r;
        REG_READER_FAIL: read_data[NUM_READERS-1:0] = i_reader_failed;
        REG_CAPTURE_CFG: begin
          read_data[1:0]   = capture_cfg_r.source;
          read_data[5:4]   = capture_cfg_r.track;
          read_data[31:16] = capture_cfg_r.start;
        end
        REG_CAPTURE_STATUS: begin
          read_data[0]     = i_capture_status.busy;
          read_data[1]     = i_capture_status.done;
          read_data[2]     = i_capture_status.overrun;
          read_data[3]     = i_capture_status.aborted;
          read_data[4]     = i_capture_status.valid;
          read_data[15:8]  = i_capture_status.errors;
          read_data[23:16] = i_capture_status.tag;
          read_data[25:24] = i_capture_status.epoch;
          decode_error     = i_pwrite;
        end
        REG_CAPTURE_WRITTEN: begin
          read_data[15:0] = i_capture_status.beats;
          decode_error    = i_pwrite;
        end
        REG_BLOCK_STATUS: begin
          read_data[0]    = reset_busy;
          read_data[3:2]  = epoch_r;
          read_data[7:4]  = cmd_level;
          read_data[11:8] = status_level;
          read_data[12]   = o_cmd_valid;
          read_data[13]   = preparing;
          read_data[14]   = retry_valid_r;
          decode_error    = i_pwrite;
        end
        REG_IRQ_STATUS: begin
          read_data[NUM_IRQ-1:0] = irq_status;
          decode_error           = i_pwrite;
        end
        REG_IRQ_ENABLE: read_data[NUM_IRQ-1:0] = irq_enable_r;
        REG_IRQ_CLEAR: ;
        REG_CMD_WORD0, REG_CMD_WORD1, REG_CMD_WORD2, REG_CMD_WORD3:
        read_data = cmd_word_r[reg_index[1:0]];
        REG_CMD_PUSH: decode_error = i_pwrite && (cmd_full || reset_busy || staged_invalid);
        REG_CMD_DROPPED: read_data[COUNT_W-1:0] = cmd_dropped_r;
        REG_RETRY: decode_error = i_pwrite && (retry_valid_r || reset_busy || retry_invalid);
        REG_STATUS_POP: decode_error = i_pwrite && status_empty;
        default: begin
          if (reg_index >= REG_STATUS_WORD0 && reg_index <= REG_STATUS_WORD5) begin
            read_data    = status_word[3'(reg_index-REG_STATUS_WORD0)];
            decode_error = i_pwrite;
          end else if (reg_index >= REG_ERR_COUNT0 && reg_index <= REG_ERR_COUNT_LAST) begin
            read_data[COUNT_W-1:0] = err_count_r[3'(reg_index-REG_ERR_COUNT0)];
          end else begin
            decode_error = 1'b1;
          end
        end
      endcase
    end
  end

  // APB response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r            <= 1'b0;
      pslverr_r           <= 1'b0;
      cleared_in_access_r <= 1'b0;
      prdata_r            <= '0;
      zone_read_r         <= 1'b0;
    end else begin
      pready_r            <= access_first;
      pslverr_r           <= access_first && decode_error;
      cleared_in_access_r <= access_first && o_clear;
      prdata_r            <= (access_first && !i_pwrite && !decode_error) ? read_data : '0;
      zone_read_r         <= access_first && zone_access && !i_pwrite;
    end
  end

  assign o_pready = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata = zone_read_r ? zone_rdata : prdata_r;

  // Zone table port
  // The RAM reads a zone word in the first access cycle, as requested in the
  // setup phase or in the last stalled cycle. A whole-word write is requested
  // in the first access cycle and written in the second, like a register. A
  // write with byte strobes cleared must merge the word it has just read, so
  // it is requested in the second cycle and reaches the RAM in the cycle after
  // PREADY. The next zone access can read the RAM two cycles after that
  // PREADY at the earliest, so it sees the write.
  assign zone_full_word = &i_pstrb;
  assign zone_read_nxt  = i_psel && zone_access && !pready_r
      && (!i_penable || zone_busy || zone_read_missed) && !zone_busy_nxt;

  // A setup phase in the last cycle of reset loses its early read, so the
  // transfer then waits a cycle and asks again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) zone_read_due_r <= 1'b0;
    else zone_read_due_r <= zone_read_nxt;
  end

  assign zone_read_missed = i_penable && !zone_read_due_r;
  assign zone_write_nxt = zone_access && i_pwrite
      && ((access_first && zone_full_word) || (write_ok && !zone_full_word));
  assign zone_write_done = zone_write_nxt && write_ok;
  assign zone_wdata = (zone_rdata & ~write_mask) | (i_pwdata & write_mask);

  // Writable registers
  function automatic logic reg_write(input logic [REG_INDEX_W-1:0] index);
    return write_ok && !zone_access && reg_index == index;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r            <= 1'b0;
      capture_enable_r    <= 1'b0;
      axi_cache_r         <= 4'h3;
      axi_prot_r          <= '0;
      nbr_outstanding_r   <= 4'd4;
      capture_addr_r      <= '0;
      capture_beats_r     <= '0;
      capture_cfg_r       <= '0;
      irq_enable_r        <= '0;
      cmd_word_r          <= '0;
      reader_fail_clear_r <= '0;
    end else begin
      if (reg_write(REG_CTRL) && i_pstrb[0]) begin
        enable_r         <= i_pwdata[0];
        capture_enable_r <= i_pwdata[2];
      end
      if (reg_write(REG_AXI_CFG)) begin
        if (i_pstrb[0]) begin
          axi_cache_r <= i_pwdata[3:0];
          axi_prot_r  <= i_pwdata[6:4];
        end
        if (i_pstrb[1]) nbr_outstanding_r <= i_pwdata[11:8];
      end
      if (reg_write(REG_CAPTURE_ADDR_LO)) begin
        capture_addr_r[31:0] <= (capture_addr_r[31:0] & ~write_mask) | (i_pwdata & write_mask);
      end
      if (reg_write(REG_CAPTURE_ADDR_HI) && i_pstrb[0]) begin
        capture_addr_r[AXI_ADDR_W-1:32] <= i_pwdata[AXI_ADDR_W-33:0];
      end
      if (reg_write(REG_CAPTURE_BEATS)) begin
        if (i_pstrb[0]) capture_beats_r[7:0] <= i_pwdata[7:0];
        if (i_pstrb[1]) capture_beats_r[15:8] <= i_pwdata[15:8];
      end
      if (reg_write(REG_CAPTURE_CFG)) begin
        if (i_pstrb[0]) begin
          capture_cfg_r.source <= capture_source_e'(i_pwdata[1:0]);
          capture_cfg_r.track  <= i_pwdata[5:4];
        end
        if (i_pstrb[2]) capture_cfg_r.start[7:0] <= i_pwdata[23:16];
        if (i_pstrb[3]) capture_cfg_r.start[15:8] <= i_pwdata[31:24];
      end
      if (reg_write(REG_IRQ_ENABLE)) begin
        irq_enable_r <= (irq_enable_r & ~write_mask[NUM_IRQ-1:0])
            | (i_pwdata[NUM_IRQ-1:0] & write_mask[NUM_IRQ-1:0]);
      end
      for (int w = 0; w < 4; w++) begin
        if (reg_write(REG_CMD_WORD0 + REG_INDEX_W'(unsigned'(w)))) begin
          cmd_word_r[w] <= ((cmd_word_r[w] & ~write_mask) | (i_pwdata & write_mask))
              & CMD_WORD_BITS[w];
        end
      end
      reader_fail_clear_r <= reg_write(REG_READER_FAIL) ? i_pwdata[NUM_READERS-1:0] : '0;
    end
  end

  // Staged command
  always_comb begin
    staged_cmd            = '0;
    staged_cmd.tag        = cmd_word_r[0][7:0];
    staged_cmd.zone       = cmd_word_r[0][8+:ZONE_W];
    staged_cmd.mode       = mode_e'(cmd_word_r[0][13:12]);
    staged_cmd.iterations = cmd_word_r[0][17:16];
    staged_cmd.hold       = cmd_word_r[0][20];
    staged_cmd.nbr_enable = cmd_word_r[0][21];
    staged_cmd.capture    = cmd_word_r[0][22];
    staged_cmd.llr_scale  = cmd_word_r[0][27:24];
    staged_cmd.data_len   = cmd_word_r[1][STEP_W-1:0];
    staged_cmd.nbr_addr   = {cmd_word_r[3][AXI_ADDR_W-33:0], cmd_word_r[2]};
  end

  // Command range check
  // A push or retry with a field out of range is refused, because the AXI
  // manager and the datapath rely on these ranges. The staging words change
  // only through APB writes, so the check holds still for the whole transfer.
  assign staged_invalid = staged_cmd.data_len == '0
      || staged_cmd.data_len[LEN_ALIGN_W-1:0] != '0
      || 32'(staged_cmd.data_len) > MAX_DATA_STEPS
      || cmd_word_r[0][13:12] == MODE_UNUSED
      || (staged_cmd.nbr_enable && staged_cmd.nbr_addr[ADDR_ALIGN_W-1:0] != '0);
  assign retry_invalid = i_pwdata[9:8] == MODE_UNUSED;

  assign cmd_range_error = access_last && i_pwrite && !zone_access && reg_index == REG_CMD_PUSH
      && staged_invalid;
  assign retry_range_error = access_last && i_pwrite && !zone_access && reg_index == REG_RETRY
      && retry_invalid;

  // Command queue
  assign cmd_push = reg_write(REG_CMD_PUSH);

  sbr_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(o_clear),
      .i_push (cmd_push),
      .i_wdata(staged_cmd),
      .i_pop  (cmd_dequeue),
      .o_rdata(cmd_head),
      .o_full (cmd_full),
      .o_empty(cmd_empty),
      .o_level(cmd_level)
  );

  // Status queue
  assign o_status_ready = i_rst_n && !status_full;
  assign status_push    = i_status_valid && o_status_ready;
  // A pop is decided on the queue of the first access cycle. When that cycle
  // is the clear cycle the queue it saw is gone, so the pop is dropped.
  assign status_pop     = reg_write(REG_STATUS_POP) && !cleared_in_access_r;

  sbr_fifo #(
      .WIDTH($bits(status_t)),
      .DEPTH(STATUS_DEPTH)
  ) u_status_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(o_clear),
      .i_push (status_push),
      .i_wdata(i_status),
      .i_pop  (status_pop),
      .o_rdata(status_head),
      .o_full (status_full),
      .o_empty(status_empty),
      .o_level(status_level)
  );

  // Capture notes, one per status record. A record gets the state of the
  // latest capture when its tag and epoch match, as it stands at the push.
  always_comb begin
    capture_note = '0;
    if (i_capture_status.valid && i_capture_status.tag == i_status.tag &&
        i_capture_status.epoch == i_status.epoch) begin
      capture_note.done    = i_capture_status.done;
      capture_note.error   = i_capture_status.errors != '0;
      capture_note.overrun = i_capture_status.overrun;
      capture_note.errors  = i_capture_status.errors;
    end
  end

  sbr_fifo #(
      .WIDTH($bits(capture_note_t)),
      .DEPTH(STATUS_DEPTH)
  ) u_capture_notes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(o_clear),
      .i_push (status_push),
      .i_wdata(capture_note),
      .i_pop  (status_pop),
      .o_rdata(capture_note_head),
      .o_full (unused_note_full),
      .o_empty(unused_note_empty),
      .o_level(unused_note_level)
  );

  assign o_capture_cfg = capture_cfg_r;

  logic unused_notes;
  assign unused_notes = ^{unused_note_full, unused_note_empty, unused_note_level};

  // Retry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_clear) begin
      retry_valid_r <= 1'b0;
    end else if (reg_write(REG_RETRY)) begin
      retry_valid_r <= 1'b1;
    end else if (i_retry_ready) begin
      retry_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reg_write(REG_RETRY)) begin
      retry_r.tag          <= i_pwdata[7:0];
      retry_r.mode         <= mode_e'(i_pwdata[9:8]);
      retry_r.llr_scale    <= i_pwdata[15:12];
      retry_r.release_hold <= i_pwdata[16];
      retry_r.apriori      <= i_pwdata[17];
    end
  end

  assign o_retry_valid = retry_valid_r;
  assign o_retry       = retry_r;

  // Counters
  function automatic logic [COUNT_W-1:0] count_next(input logic [COUNT_W-1:0] count,
                                                    input logic clear, input logic event_hit);
    logic [COUNT_W-1:0] base;
    base = clear ? '0 : count;
    return (event_hit && !(&base)) ? base + 1'b1 : base;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_count_r   <= '0;
      cmd_dropped_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        err_count_r[e] <= count_next(
            err_count_r[e], reg_write(REG_ERR_COUNT0 + REG_INDEX_W'(unsigned'(e))), i_events[e]);
      end
      cmd_dropped_r <= count_next(
          cmd_dropped_r,
          reg_write(
              REG_CMD_DROPPED
          ),
          access_last && i_pwrite && pslverr_r && !zone_access && reg_index == REG_CMD_PUSH
      );
    end
  end

  // Interrupts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_sticky_r <= '0;
    end else begin
      irq_sticky_r <= (irq_sticky_r & ~(reg_write(REG_IRQ_CLEAR) ? i_pwdata[NUM_IRQ-1:1] : '0)) |
          {retry_range_error, cmd_range_error, reset_state_r == RESET_CLEAR, i_events};
    end
  end

  assign irq_status = {irq_sticky_r, !status_empty};
  assign o_irq      = |(irq_status & irq_enable_r);

  // Datapath soft reset
  // A write of soft_reset whose first access cycle is the clear cycle met a
  // soft reset in progress, so it starts none.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_state_r <= RESET_IDLE;
      epoch_r       <= '0;
    end else begin
      case (reset_state_r)
        RESET_IDLE: begin
          if (reg_write(REG_CTRL) && i_pstrb[0] && i_pwdata[1] && !cleared_in_access_r) begin
            reset_state_r <= RESET_DRAIN;
          end
        end
        RESET_DRAIN: begin
          if (&i_drained) reset_state_r <= RESET_CLEAR;
        end
        RESET_CLEAR: begin
          reset_state_r <= RESET_IDLE;
          epoch_r       <= epoch_r + 1'b1;
        end
        default: reset_state_r <= RESET_IDLE;
      endcase
    end
  end

  assign reset_busy = reset_state_r != RESET_IDLE;
  assign o_drain    = reset_busy;
  assign o_clear    = reset_state_r == RESET_CLEAR;

  // Command preparer and zone table
  sbr_regs_prep u_prep (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (o_clear),
      .i_allow          (enable_r && !reset_busy),
      .i_cmd_available  (!cmd_empty),
      .i_cmd_head       (cmd_head),
      .o_cmd_dequeue    (cmd_dequeue),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .o_slot_take      (o_slot_take),
      .o_cmd_valid      (o_cmd_valid),
      .o_cmd            (o_cmd),
      .o_cmd_zone       (o_cmd_zone),
      .o_cmd_slot       (o_cmd_slot),
      .i_cmd_pop        (i_cmd_pop),
      .o_fetch_valid    (o_fetch_valid),
      .o_fetch_slot     (o_fetch_slot),
      .o_fetch_addr     (o_fetch_addr),
      .o_fetch_len      (o_fetch_len),
      .i_fetch_ready    (i_fetch_ready),
      .i_zone_read      (zone_read_nxt),
      .i_zone_write     (zone_write_nxt),
      .i_zone_write_done(zone_write_done),
      .i_zone_addr      (i_paddr[2+:ZONE_ADDR_W]),
      .i_zone_wdata     (zone_wdata),
      .o_zone_rdata     (zone_rdata),
      .o_zone_busy      (zone_busy),
      .o_zone_busy_nxt  (zone_busy_nxt),
      .o_preparing      (preparing)
  );

  // Control out
  always_comb begin
    o_ctrl                   = '0;
    o_ctrl.enable            = enable_r;
    o_ctrl.epoch             = epoch_r;
    o_ctrl.reader_fail_clear = reader_fail_clear_r;
    o_ctrl.axi_cache         = axi_cache_r;
    o_ctrl.axi_prot          = axi_prot_r;
    o_ctrl.nbr_outstanding   = nbr_outstanding_r;
    o_ctrl.capture_enable    = capture_enable_r;
    o_ctrl.capture_addr      = capture_addr_r;
    o_ctrl.capture_beats     = capture_beats_r;
  end

  // Checks
`ifndef SYNTHESIS
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);

  a_pready_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable && !o_pready |=>
                   $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && i_psel);

  a_status_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_clear)
                   i_status_valid && !o_status_ready |=> i_status_valid && $stable(
      i_status
  ));

  a_retry_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_clear)
                   o_retry_valid && !i_retry_ready |=> o_retry_valid && $stable(
      o_retry
  ));

  a_push_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_push |-> !staged_invalid);

  a_range_error_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cmd_range_error || retry_range_error |-> o_pslverr);

  a_retry_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_retry_valid |-> 2'(o_retry.mode) != MODE_UNUSED);

  a_pop_of_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_pop |-> !status_empty);

  a_notes_follow_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unused_note_level == status_level);

  a_clear_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |=> !o_clear);

  a_clear_after_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |-> $past(&i_drained));

  // The zone read requested a cycle early is exactly the read of the first
  // access cycle, and a whole-word write requested early does complete
  a_zone_read_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   zone_read_nxt |=> access_first && zone_access);

  a_zone_read_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access_first && zone_access |-> zone_read_due_r);

  a_zone_write_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   zone_write_nxt && access_first |=> write_ok && zone_access);
`endif

endmodule
