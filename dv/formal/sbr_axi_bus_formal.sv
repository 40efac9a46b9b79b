// Proof harness for the AXI4 manager's bus protocol
module sbr_axi_bus_formal
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input logic                                                   i_clk,
    input logic                                                   i_rst_n,
    input logic                                                   i_clear,
    input logic                                                   i_drain,
    input ctrl_t                                                  i_ctrl,
    input logic                                                   i_fetch_valid,
    input logic          [     SLOT_W-1:0]                        i_fetch_slot,
    input logic          [ AXI_ADDR_W-1:0]                        i_fetch_addr,
    input logic          [     STEP_W-1:0]                        i_fetch_len,
    input logic                                                   i_sector_start_valid,
    input sector_start_t                                          i_sector_start,
    input logic          [    NUM_REQ-1:0]                        i_rd_valid,
    input logic          [    NUM_REQ-1:0][SLOT_W-1:0]            i_rd_slot,
    input logic          [    NUM_REQ-1:0][WORD_W-1:0]            i_rd_word,
    input logic          [    NUM_REQ-1:0]                        i_rdata_pop,
    input logic                                                   i_stream_start,
    input logic          [     SLOT_W-1:0]                        i_stream_slot,
    input logic          [     STEP_W-1:0]                        i_stream_step,
    input capture_cfg_t                                           i_capture_cfg,
    input seq_t                                                   i_seq,
    input logic          [NUM_READERS-1:0][ LANES-1:0][ADC_W-1:0] i_adc_sample,
    input logic          [NUM_READERS-1:0][ LANES-1:0][ FE_W-1:0] i_fe_sample,
    input logic          [ NUM_TRACKS-1:0][ LANES-1:0][ EQ_W-1:0] i_eq_sample,
    input logic                                                   i_axi_awready,
    input logic                                                   i_axi_wready,
    input logic          [   AXI_ID_W-1:0]                        i_axi_bid,
    input logic          [            1:0]                        i_axi_bresp,
    input logic                                                   i_axi_bvalid,
    input logic                                                   i_axi_arready,
    input logic          [   AXI_ID_W-1:0]                        i_axi_rid,
    input logic          [ AXI_DATA_W-1:0]                        i_axi_rdata,
    input logic          [            1:0]                        i_axi_rresp,
    input logic                                                   i_axi_rlast,
    input logic                                                   i_axi_rvalid
);

  logic                                           drained;
  logic                                           fetch_ready;
  logic            [   NUM_SLOTS-1:0]             nbr_complete;
  logic            [   NUM_SLOTS-1:0][STEP_W-1:0] nbr_written;
  logic            [   NUM_SLOTS-1:0][STEP_W-1:0] nbr_error_bits;
  logic            [     NUM_REQ-1:0]             rd_ready;
  logic            [     NUM_REQ-1:0]             rdata_valid;
  nbr_word_t       [     NUM_REQ-1:0]             rdata;
  logic            [       LANES-1:0]             stream_bits;
  logic                                           ev_nbr_error;
  capture_status_t                                capture_status;
  logic            [    AXI_ID_W-1:0]             awid;
  logic            [  AXI_ADDR_W-1:0]             awaddr;
  logic            [             7:0]             awlen;
  logic            [             2:0]             awsize;
  logic            [             1:0]             awburst;
  logic                                           awlock;
  logic            [             3:0]             awcache;
  logic            [             2:0]             awprot;
  logic                                           awvalid;
  logic            [  AXI_DATA_W-1:0]             wdata;
  logic            [AXI_DATA_W/8-1:0]             wstrb;
  logic                                           wlast;
  logic                                           wvalid;
  logic                                           bready;
  logic            [    AXI_ID_W-1:0]             arid;
  logic            [  AXI_ADDR_W-1:0]             araddr;
  logic            [             7:0]             arlen;
  logic            [             2:0]             arsize;
  logic            [             1:0]             arburst;
  logic                                           arlock;
  logic            [             3:0]             arcache;
  logic            [             2:0]             arprot;
  logic                                           arvalid;
  logic                                           rready;

  sbr_axi u_axi (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_drain             (i_drain),
      .o_drained           (drained),
      .i_ctrl              (i_ctrl),
      .i_fetch_valid       (i_fetch_valid),
      .i_fetch_slot        (i_fetch_slot),
      .i_fetch_addr        (i_fetch_addr),
      .i_fetch_len         (i_fetch_len),
      .o_fetch_ready       (fetch_ready),
      .i_sector_start_valid(i_sector_start_valid),
      .i_sector_start      (i_sector_start),
      .o_nbr_complete      (nbr_complete),
      .o_nbr_written       (nbr_written),
      .o_nbr_error_bits    (nbr_error_bits),
      .i_rd_valid          (i_rd_valid),
      .i_rd_slot           (i_rd_slot),
      .i_rd_word           (i_rd_word),
      .o_rd_ready          (rd_ready),
      .o_rdata_valid       (rdata_valid),
      .o_rdata             (rdata),
      .i_rdata_pop         (i_rdata_pop),
      .i_stream_start      (i_stream_start),
      .i_stream_slot       (i_stream_slot),
      .i_stream_step       (i_stream_step),
      .o_stream_bits       (stream_bits),
      .o_ev_nbr_error      (ev_nbr_error),
      .i_capture_cfg       (i_capture_cfg),
      .o_capture_status    (capture_status),
      .i_seq               (i_seq),
      .i_adc_sample        (i_adc_sample),
      .i_fe_sample         (i_fe_sample),
      .i_eq_sample         (i_eq_sample),
      .o_axi_awid          (awid),
      .o_axi_awaddr        (awaddr),
      .o_axi_awlen         (awlen),
      .o_axi_awsize        (awsize),
      .o_axi_awburst       (awburst),
      .o_axi_awlock        (awlock),
      .o_axi_awcache       (awcache),
      .o_axi_awprot        (awprot),
      .o_axi_awvalid       (awvalid),
      .i_axi_awready       (i_axi_awready),
      .o_axi_wdata         (wdata),
      .o_axi_wstrb         (wstrb),
      .o_axi_wlast         (wlast),
      .o_axi_wvalid        (wvalid),
      .i_axi_wready        (i_axi_wready),
      .i_axi_bid           (i_axi_bid),
      .i_axi_bresp         (i_axi_bresp),
      .i_axi_bvalid        (i_axi_bvalid),
      .o_axi_bready        (bready),
      .o_axi_arid          (arid),
      .o_axi_araddr        (araddr),
      .o_axi_arlen         (arlen),
      .o_axi_arsize        (arsize),
      .o_axi_arburst       (arburst),
      .o_axi_arlock        (arlock),
      .o_axi_arcache       (arcache),
      .o_axi_arprot        (arprot),
      .o_axi_arvalid       (arvalid),
      .i_axi_arready       (i_axi_arready),
      .i_axi_rid           (i_axi_rid),
      .i_axi_rdata         (i_axi_rdata),
      .i_axi_rresp         (i_axi_rresp),
      .i_axi_rlast         (i_axi_rlast),
      .i_axi_rvalid        (i_axi_rvalid),
      .o_axi_rready        (rready)
  );

  sbr_axi_bus_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_drain      (i_drain),
      .i_drained    (drained),
      .i_cache      (i_ctrl.axi_cache),
      .i_prot       (i_ctrl.axi_prot),
      .i_outstanding(i_ctrl.nbr_outstanding),
      .i_awid       (awid),
      .i_awaddr     (awaddr),
      .i_awlen      (awlen),
      .i_awsize     (awsize),
      .i_awburst    (awburst),
      .i_awlock     (awlock),
      .i_awcache    (awcache),
      .i_awprot     (awprot),
      .i_awvalid    (awvalid),
      .i_awready    (i_axi_awready),
      .i_wdata      (wdata),
      .i_wstrb      (wstrb),
      .i_wlast      (wlast),
      .i_wvalid     (wvalid),
      .i_wready     (i_axi_wready),
      .i_bid        (i_axi_bid),
      .i_bresp      (i_axi_bresp),
      .i_bvalid     (i_axi_bvalid),
      .i_bready     (bready),
      .i_arid       (arid),
      .i_araddr     (araddr),
      .i_arlen      (arlen),
      .i_arsize     (arsize),
      .i_arburst    (arburst),
      .i_arlock     (arlock),
      .i_arcache    (arcache),
      .i_arprot     (arprot),
      .i_arvalid    (arvalid),
      .i_arready    (i_axi_arready),
      .i_rid        (i_axi_rid),
      .i_rdata      (i_axi_rdata),
      .i_rresp      (i_axi_rresp),
      .i_rlast      (i_axi_rlast),
      .i_rvalid     (i_axi_rvalid),
      .i_rready     (rready)
  );

  // Fetch lengths as the register block takes them from a command, whole
  // 16-bit words up to the longest sector. Address bits 3:0 stay free,
  // because the unit ignores them.
  always_comb begin
    assume (i_fetch_len[3:0] == '0 && 32'(i_fetch_len) <= MAX_DATA_STEPS);
  end

  // Soft-reset sequence of the register block
  // The drain holds until the clear, which comes only after drained was seen
  // and lasts one cycle. Both are low after a reset.
  logic past_rst_n_r;
  logic past_drain_r;
  logic past_clear_r;
  logic past_drained_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r   <= i_rst_n;
    past_drain_r   <= i_drain;
    past_clear_r   <= i_clear;
    past_drained_r <= drained;
  end

  always_comb begin
    if (!past_rst_n_r) assume (!i_drain && !i_clear);
    if (i_clear) assume (i_drain && past_drain_r && past_drained_r);
    if (past_rst_n_r && past_drain_r && !past_clear_r) assume (i_drain);
    if (past_clear_r) assume (!i_drain && !i_clear);
  end

  // Helper invariants
  // The checker sees only the ports, so these tie its counts to the unit's
  // own registers. They are proved along with the rule.
  logic helpers_on;

  assign helpers_on = !u_check.init_r;

`ifdef SBR_AXI_READ_HELPERS
  localparam int FETCH_BEAT_W = $clog2(MAX_DATA_STEPS / AXI_DATA_W + 1);
  localparam int READ_COUNT_W = 5;

  logic inv_issue;
  logic inv_fetch_queue;
  logic inv_read_flight;

  // Burst issue and the fetch queue
  always_comb begin
    inv_issue = 1'b1;
    if (u_axi.arvalid_r && !u_axi.issue_active_r) inv_issue = 1'b0;
    if (u_axi.issue_active_r && u_axi.issue_left_r == '0) inv_issue = 1'b0;
    if (u_axi.arvalid_r && (u_axi.araddr_r != u_axi.issue_addr_r ||
        u_axi.ar_beats_r != u_axi.burst_beats || u_axi.arlen_r != 8'(u_axi.ar_beats_r - 1'b1)))
      inv_issue = 1'b0;

    inv_fetch_queue = 1'b1;
    if (u_axi.u_fetch_queue.level_r > 3'(NUM_SLOTS)) inv_fetch_queue = 1'b0;
    if (u_axi.u_fetch_queue.wptr_r != u_axi.u_fetch_queue.rptr_r + 2'(u_axi.u_fetch_queue.level_r))
      inv_fetch_queue = 1'b0;
    for (int offset = 0; offset < NUM_SLOTS; offset++) begin
      logic [1:0] index;
      index = u_axi.u_fetch_queue.rptr_r + 2'(offset);
      if (3'(offset) < u_axi.u_fetch_queue.level_r &&
          u_axi.u_fetch_queue.mem[index][FETCH_BEAT_W-1:0] == '0)
        inv_fetch_queue = 1'b0;
    end
  end

  // Limit of the burst on AR, as the checker took it when ARVALID rose
  logic [4:0] issued_limit;

  assign issued_limit = (u_check.ar_outstanding == '0) ? 5'd1 : 5'(u_check.ar_outstanding);

  // Bursts in flight against the checker's read queue
  always_comb begin
    logic [READ_COUNT_W-1:0] flight;
    logic                    closing;
    logic [READ_COUNT_W-1:0] head;
    logic [             4:0] level;
    logic [             3:0] rptr;
    flight          = u_check.ar_count_r - u_check.r_count_r;
    closing         = u_axi.r_valid_r && u_axi.r_last_r;
    head            = u_check.r_count_r - READ_COUNT_W'(closing);
    level           = u_axi.u_burst_queue.level_r;
    rptr            = u_axi.u_burst_queue.rptr_r;

    inv_read_flight = 1'b1;
    if (u_axi.outstanding_r > 5'd15) inv_read_flight = 1'b0;
    if (u_axi.arvalid_r && u_axi.outstanding_r >= issued_limit) inv_read_flight = 1'b0;
    if (level > 5'd16 || u_axi.outstanding_r != level + 5'(u_axi.head_valid_r))
      inv_read_flight = 1'b0;
    if (flight > 5'd15 || u_axi.outstanding_r != flight + 5'(closing)) inv_read_flight = 1'b0;
    if (u_axi.u_burst_queue.wptr_r != rptr + 4'(level)) inv_read_flight = 1'b0;

    if (!u_axi.head_valid_r) begin
      if (u_axi.r_valid_r || u_axi.r_count_r != '0 || u_check.r_beat_r != '0)
        inv_read_flight = 1'b0;
    end else begin
      if (u_axi.burst_head_r.beats != {1'b0, u_check.read_len_r[head[3:0]]} + 1'b1)
        inv_read_flight = 1'b0;
      if (closing) begin
        if (u_axi.r_count_r != u_axi.burst_head_r.beats - 1'b1 || u_check.r_beat_r != '0)
          inv_read_flight = 1'b0;
      end else if (u_axi.r_valid_r) begin
        if (9'(u_check.r_beat_r) != u_axi.r_count_r + 1'b1 ||
            u_axi.r_count_r + 1'b1 >= u_axi.burst_head_r.beats)
          inv_read_flight = 1'b0;
      end else begin
        if (9'(u_check.r_beat_r) != u_axi.r_count_r || u_axi.r_count_r >= u_axi.burst_head_r.beats)
          inv_read_flight = 1'b0;
      end
    end

    for (int offset = 0; offset < 16; offset++) begin
      logic [READ_COUNT_W-1:0] burst;
      logic [             8:0] beats;
      burst = head + READ_COUNT_W'(u_axi.head_valid_r) + READ_COUNT_W'(offset);
      beats = u_axi.u_burst_queue.mem[rptr+4'(offset)][8:0];
      if (5'(offset) < level && beats != {1'b0, u_check.read_len_r[burst[3:0]]} + 1'b1)
        inv_read_flight = 1'b0;
    end
  end

  always_comb begin
    if (helpers_on) begin
      assert (inv_issue);
      assert (inv_fetch_queue);
      assert (inv_read_flight);
    end
  end
`endif

`ifdef SBR_AXI_WRITE_HELPERS
  localparam int WRITE_COUNT_W = 4;

  logic inv_capture;
  logic inv_write_issue;
  logic inv_write_flight;

  // Capture window against the writer
  // Once a capture is over, nothing is left to issue unless a drain still
  // waits for its clear.
  always_comb begin
    inv_capture = 1'b1;
    if (!u_axi.u_capture.busy_r && (u_axi.u_capture.armed_r || u_axi.u_capture.taking_r ||
        u_axi.u_capture.beat_valid_r || u_axi.u_capture.u_write.outstanding_r != '0))
      inv_capture = 1'b0;
    if ((u_axi.u_capture.ended_r || u_axi.u_capture.beat_last_r) &&
        (u_axi.u_capture.armed_r || u_axi.u_capture.taking_r))
      inv_capture = 1'b0;
    if (u_axi.u_capture.armed_r && u_axi.u_capture.taking_r) inv_capture = 1'b0;
    if (u_axi.u_capture.beat_push_r && !u_axi.u_capture.beat_valid_r) inv_capture = 1'b0;
    if (!u_axi.u_capture.busy_r && !(past_rst_n_r && past_drain_r && !past_clear_r) &&
        u_axi.u_capture.u_write.unissued_r != '0)
      inv_capture = 1'b0;
  end

  // Write address
  always_comb begin
    inv_write_issue = 1'b1;
    if (u_axi.u_capture.u_write.awvalid_r) begin
      if (u_axi.u_capture.u_write.awlen_r > 8'd15) inv_write_issue = 1'b0;
      if ({1'b0, u_axi.u_capture.u_write.awaddr_r[11:4]} +
          {1'b0, u_axi.u_capture.u_write.awlen_r} > 9'd255)
        inv_write_issue = 1'b0;
      if (u_axi.u_capture.u_write.awcache_r != u_check.aw_cache ||
          u_axi.u_capture.u_write.awprot_r != u_check.aw_prot)
        inv_write_issue = 1'b0;
    end
  end

  // Bursts from issue to response against the checker's write queue
  always_comb begin
    logic [WRITE_COUNT_W-1:0] flight;
    logic [WRITE_COUNT_W-1:0] unanswered;
    logic [WRITE_COUNT_W-1:0] unsent;
    logic [WRITE_COUNT_W-1:0] outstanding;
    logic                     closing;
    logic [              2:0] level;
    logic [              1:0] rptr;
    logic [              4:0] head_beats;
    logic [              7:0] closing_len;
    flight = u_check.aw_count_r - u_check.b_count_r;
    unanswered = u_check.w_count_r - u_check.b_count_r;
    unsent      = u_check.aw_count_r + WRITE_COUNT_W'(u_axi.u_capture.u_write.awvalid_r) -
        u_check.w_count_r;
    outstanding = WRITE_COUNT_W'(u_axi.u_capture.u_write.outstanding_r);
    closing = u_axi.u_capture.u_write.wvalid_r && u_axi.u_capture.u_write.wlast_r;
    level = u_axi.u_capture.u_write.u_w_queue.level_r;
    rptr = u_axi.u_capture.u_write.u_w_queue.rptr_r;
    head_beats = u_axi.u_capture.u_write.u_w_queue.mem[rptr];

    inv_write_flight = 1'b1;
    if (outstanding > WRITE_COUNT_W'(CAPTURE_OUTSTANDING) ||
        flight > WRITE_COUNT_W'(CAPTURE_OUTSTANDING))
      inv_write_flight = 1'b0;
    if (outstanding != flight + WRITE_COUNT_W'(u_axi.u_capture.u_write.awvalid_r))
      inv_write_flight = 1'b0;
    if (unanswered > outstanding || unsent > outstanding || unanswered + unsent != outstanding)
      inv_write_flight = 1'b0;
    if (unsent != WRITE_COUNT_W'(level) + WRITE_COUNT_W'(closing)) inv_write_flight = 1'b0;
    if (level > 3'(CAPTURE_OUTSTANDING) ||
        u_axi.u_capture.u_write.u_w_queue.wptr_r != rptr + 2'(level))
      inv_write_flight = 1'b0;

    // Beat counts of the burst on W
    closing_len = (unanswered < flight) ? u_check.write_len_r[u_check.w_count_r[2:0]] :
        u_axi.u_capture.u_write.awlen_r;
    if (closing) begin
      if (u_axi.u_capture.u_write.w_count_r != '0 || u_check.w_beat_r != closing_len)
        inv_write_flight = 1'b0;
    end else if (u_axi.u_capture.u_write.wvalid_r) begin
      if (level == '0 || 8'(u_axi.u_capture.u_write.w_count_r) != u_check.w_beat_r + 1'b1 ||
          u_axi.u_capture.u_write.w_count_r >= head_beats)
        inv_write_flight = 1'b0;
    end else begin
      if (8'(u_axi.u_capture.u_write.w_count_r) != u_check.w_beat_r) inv_write_flight = 1'b0;
      if (level == '0 && u_axi.u_capture.u_write.w_count_r != '0) inv_write_flight = 1'b0;
      if (level != '0 && u_axi.u_capture.u_write.w_count_r >= head_beats) inv_write_flight = 1'b0;
    end

    // Queued burst lengths, the newest one possibly still on AW
    for (int offset = 0; offset < CAPTURE_OUTSTANDING; offset++) begin
      logic [WRITE_COUNT_W-1:0] burst;
      logic [              4:0] beats;
      burst = u_check.w_count_r + WRITE_COUNT_W'(closing) + WRITE_COUNT_W'(offset);
      beats = u_axi.u_capture.u_write.u_w_queue.mem[rptr+2'(offset)];
      if (3'(offset) < level) begin
        if (beats == '0 || beats > 5'd16) inv_write_flight = 1'b0;
        if (burst - u_check.b_count_r < flight) begin
          if (8'(beats) != u_check.write_len_r[burst[2:0]] + 1'b1) inv_write_flight = 1'b0;
        end else begin
          if (burst != u_check.aw_count_r || !u_axi.u_capture.u_write.awvalid_r ||
              8'(beats) != u_axi.u_capture.u_write.awlen_r + 1'b1)
            inv_write_flight = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (helpers_on) begin
      assert (inv_capture);
      assert (inv_write_issue);
      assert (inv_write_flight);
    end
  end
`endif

endmodule
