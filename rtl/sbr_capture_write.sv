// AXI4 write side of the diagnostic capture
//
// Packed beats wait in a RAM FIFO. A burst is issued only once all of its
// beats are in the FIFO, so W never waits on the source. Bursts are cut at 4 KB
// boundaries and at CAPTURE_BURST beats, and at the end of the capture the
// rest goes out as a shorter burst. During a drain no burst is issued, and the
// beats still owed to bursts already issued go out with WSTRB zero.
module sbr_capture_write
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_drain,
    input  logic [             3:0] i_axi_cache,
    input  logic [             2:0] i_axi_prot,
    // Capture control
    input  logic                    i_start,
    input  logic [  AXI_ADDR_W-1:0] i_addr,
    input  logic                    i_end,
    input  logic                    i_beat_valid,
    input  logic [  AXI_DATA_W-1:0] i_beat,
    output logic                    o_full,
    output logic                    o_full_nxt,
    output logic                    o_idle,
    output logic                    o_bursts_done,
    output logic                    o_error,
    output logic                    o_beat_written,
    // AXI4 write channels
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [             7:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic                    o_axi_awlock,
    output logic [             3:0] o_axi_awcache,
    output logic [             2:0] o_axi_awprot,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_W = $clog2(PAGE_BEATS + 1);
  localparam int BURST_W = $clog2(CAPTURE_BURST + 1);
  localparam int LEVEL_W = $clog2(CAPTURE_FIFO_DEPTH + 1);
  localparam int OUTSTANDING_W = $clog2(CAPTURE_OUTSTANDING + 1);
  localparam logic [PAGE_W-1:0] PAGE_BEATS_W = PAGE_W'(PAGE_BEATS);
  localparam logic [BURST_W-1:0] MAX_BURST = BURST_W'(CAPTURE_BURST);
  localparam logic [OUTSTANDING_W-1:0] MAX_OUTSTANDING = OUTSTANDING_W'(CAPTURE_OUTSTANDING);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_SHIFT);

  logic live_r;
  logic ending_r;

  // Beat FIFO
  logic fifo_pop;
  logic fifo_empty;
  logic fifo_full;
  logic [AXI_DATA_W-1:0] fifo_head;
  logic [LEVEL_W-1:0] unused_fifo_level;

  // Burst issue
  logic [AXI_ADDR_W-1:0] next_addr_r;
  logic [LEVEL_W-1:0] unissued_r;
  logic [PAGE_W-1:0] page_left;
  logic [BURST_W-1:0] burst_limit;
  logic [BURST_W-1:0] burst_beats;
  logic burst_ready;
  logic issue;
  logic awvalid_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [7:0] awlen_r;
  logic [3:0] awcache_r;
  logic [2:0] awprot_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;

  // Write data
  logic [BURST_W-1:0] w_burst_head;
  logic w_queue_full;
  logic w_queue_empty;
  logic w_queue_pop;
  logic [$clog2(CAPTURE_OUTSTANDING+1)-1:0] unused_w_queue_level;
  logic [BURST_W-1:0] w_count_r;
  logic w_load;
  logic w_last;
  logic wvalid_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic wstrb_on_r;
  logic wlast_r;
  logic w_done;
  logic b_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= 1'b0;
    else live_r <= 1'b1;
  end

  sbr_capture_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(CAPTURE_FIFO_DEPTH)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_push    (i_beat_valid),
      .i_wdata   (i_beat),
      .i_pop     (fifo_pop),
      .o_rdata   (fifo_head),
      .o_empty   (fifo_empty),
      .o_full    (fifo_full),
      .o_full_nxt(o_full_nxt),
      .o_level   (unused_fifo_level)
  );

  assign o_full = fifo_full;

  // Burst size
  // A burst waits for CAPTURE_BURST beats, or fewer up to a 4 KB boundary.
  // Once the capture has ended, whatever is left goes out.
  assign page_left = PAGE_BEATS_W - PAGE_W'(next_addr_r[11:BEAT_SHIFT]);
  assign burst_limit = (page_left < PAGE_W'(MAX_BURST)) ? BURST_W'(page_left) : MAX_BURST;
  assign burst_beats = (ending_r && unissued_r < LEVEL_W'(burst_limit)) ?
      BURST_W'(unissued_r) : burst_limit;
  assign burst_ready = (unissued_r != '0) && (unissued_r >= LEVEL_W'(burst_beats));
  assign issue = live_r && !i_drain && !awvalid_r && burst_ready &&
      (outstanding_r < MAX_OUTSTANDING) && !w_queue_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ending_r   <= 1'b0;
      unissued_r <= '0;
      awvalid_r  <= 1'b0;
    end else begin
      if (i_start) ending_r <= 1'b0;
      else if (i_end) ending_r <= 1'b1;
      unissued_r <= unissued_r + LEVEL_W'(i_beat_valid) - (issue ? LEVEL_W'(burst_beats) : '0);
      if (issue) awvalid_r <= 1'b1;
      else if (i_axi_awready) awvalid_r <= 1'b0;
    end
  end

  // Bits below a beat are ignored
  logic unused_addr;
  assign unused_addr = ^i_addr[BEAT_SHIFT-1:0];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      next_addr_r <= {i_addr[AXI_ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)};
    end else if (issue) begin
      next_addr_r <= next_addr_r + (AXI_ADDR_W'(burst_beats) << BEAT_SHIFT);
      awaddr_r    <= next_addr_r;
      awlen_r     <= 8'(burst_beats - 1'b1);
      awcache_r   <= i_axi_cache;
      awprot_r    <= i_axi_prot;
    end
  end

  // Bursts are counted from their issue to their response
  assign b_done = i_axi_bvalid && o_axi_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(issue) - OUTSTANDING_W'(b_done);
    end
  end

  // Burst lengths for the write data channel
  sbr_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(CAPTURE_OUTSTANDING)
  ) u_w_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (issue),
      .i_wdata(burst_beats),
      .i_pop  (w_queue_pop),
      .o_rdata(w_burst_head),
      .o_full (w_queue_full),
      .o_empty(w_queue_empty),
      .o_level(unused_w_queue_level)
  );

  // Write data
  // An issued burst's beats have all been pushed, so W waits at most for the
  // FIFO's read latency. In a drain the beats go out without their data and
  // the FIFO is left to the clear.
  assign w_done      = wvalid_r && i_axi_wready;
  assign w_load      = !w_queue_empty && (!wvalid_r || i_axi_wready) && (i_drain || !fifo_empty);
  assign w_last      = w_count_r == w_burst_head - 1'b1;
  assign w_queue_pop = w_load && w_last;
  assign fifo_pop    = w_load && !i_drain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wvalid_r  <= 1'b0;
      w_count_r <= '0;
    end else begin
      if (w_load) begin
        wvalid_r  <= 1'b1;
        w_count_r <= w_last ? '0 : w_count_r + 1'b1;
      end else if (i_axi_wready) begin
        wvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      wdata_r    <= i_drain ? '0 : fifo_head;
      wstrb_on_r <= !i_drain;
      wlast_r    <= w_last;
    end
  end

  // Outputs
  assign o_axi_awid     = CAPTURE_AXI_ID;
  assign o_axi_awaddr   = awaddr_r;
  assign o_axi_awlen    = awlen_r;
  assign o_axi_awsize   = AXI_SIZE_BEAT;
  assign o_axi_awburst  = AXI_BURST_INCR;
  assign o_axi_awlock   = 1'b0;
  assign o_axi_awcache  = awcache_r;
  assign o_axi_awprot   = awprot_r;
  assign o_axi_awvalid  = awvalid_r && i_rst_n;
  assign o_axi_wdata    = wdata_r;
  assign o_axi_wstrb    = {(AXI_DATA_W / 8) {wstrb_on_r}};
  assign o_axi_wlast    = wlast_r;
  assign o_axi_wvalid   = wvalid_r && i_rst_n;
  assign o_axi_bready   = live_r && i_rst_n;

  assign o_idle         = (outstanding_r == '0) && (unissued_r == '0) && !i_beat_valid;
  assign o_bursts_done  = outstanding_r == '0;
  assign o_error        = b_done && (i_axi_bresp != AXI_RESP_OKAY);
  assign o_beat_written = w_done && wstrb_on_r;

  // Checks
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ) && $stable(
      o_axi_awcache
  ) && $stable(
      o_axi_awprot
  ))
  else $error("sbr_capture_write: AW changed before its handshake");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ))
  else $error("sbr_capture_write: W changed before its handshake");

  a_no_4k_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid |->
                   13'(o_axi_awaddr[11:0]) + ((13'(o_axi_awlen) + 1'b1) << BEAT_SHIFT)
                   <= 13'h1000)
  else $error("sbr_capture_write: burst crosses a 4 KB boundary");

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= MAX_OUTSTANDING)
  else $error("sbr_capture_write: outstanding burst limit exceeded");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   b_done |-> outstanding_r != '0)
  else $error("sbr_capture_write: write response with no burst outstanding");

  a_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> i_axi_bid == CAPTURE_AXI_ID);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_beat_valid |-> !fifo_full);

  a_no_push_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   ending_r && !i_start |-> !i_beat_valid);
`endif

endmodule
