// AXI4 manager rules on the ports of sbr_axi, with the subordinate held to AXI4
module sbr_axi_bus_check
  import sbr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_drain,
    input logic                    i_drained,
    input logic [             3:0] i_cache,
    input logic [             2:0] i_prot,
    input logic [             3:0] i_outstanding,
    // Write address
    input logic [    AXI_ID_W-1:0] i_awid,
    input logic [  AXI_ADDR_W-1:0] i_awaddr,
    input logic [             7:0] i_awlen,
    input logic [             2:0] i_awsize,
    input logic [             1:0] i_awburst,
    input logic                    i_awlock,
    input logic [             3:0] i_awcache,
    input logic [             2:0] i_awprot,
    input logic                    i_awvalid,
    input logic                    i_awready,
    // Write data and response
    input logic [  AXI_DATA_W-1:0] i_wdata,
    input logic [AXI_DATA_W/8-1:0] i_wstrb,
    input logic                    i_wlast,
    input logic                    i_wvalid,
    input logic                    i_wready,
    input logic [    AXI_ID_W-1:0] i_bid,
    input logic [             1:0] i_bresp,
    input logic                    i_bvalid,
    input logic                    i_bready,
    // Read address
    input logic [    AXI_ID_W-1:0] i_arid,
    input logic [  AXI_ADDR_W-1:0] i_araddr,
    input logic [             7:0] i_arlen,
    input logic [             2:0] i_arsize,
    input logic [             1:0] i_arburst,
    input logic                    i_arlock,
    input logic [             3:0] i_arcache,
    input logic [             2:0] i_arprot,
    input logic                    i_arvalid,
    input logic                    i_arready,
    // Read data
    input logic [    AXI_ID_W-1:0] i_rid,
    input logic [  AXI_DATA_W-1:0] i_rdata,
    input logic [             1:0] i_rresp,
    input logic                    i_rlast,
    input logic                    i_rvalid,
    input logic                    i_rready
);

  localparam int BEAT_SIZE = 4;
  localparam int WRITE_LIMIT = 4;
  localparam int WRITE_BURST = 16;
  localparam logic [AXI_ID_W-1:0] READ_ID = '0;
  localparam logic [AXI_ID_W-1:0] WRITE_ID = AXI_ID_W'(1);

  // Read bursts in flight can reach the largest AXI_CFG.outstanding (15), so
  // the read queue has 16 entries. Writes stay within 4 in flight plus one
  // whose data went out ahead of its address, so 8 entries are enough.
  localparam int READ_DEPTH = 16;
  localparam int WRITE_DEPTH = 8;
  localparam int READ_COUNT_W = $clog2(READ_DEPTH) + 1;
  localparam int WRITE_COUNT_W = $clog2(WRITE_DEPTH) + 1;

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Handshakes
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = i_arvalid && i_arready;
  assign aw_fire = i_awvalid && i_awready;
  assign w_fire  = i_wvalid && i_wready;
  assign r_fire  = i_rvalid && i_rready;
  assign b_fire  = i_bvalid && i_bready;

  // Previous cycle
  logic                    past_valid_r;
  logic                    past_ar_wait_r;
  logic                    past_aw_wait_r;
  logic                    past_w_wait_r;
  logic                    past_r_wait_r;
  logic                    past_b_wait_r;
  logic                    past_ar_fire_r;
  logic [    AXI_ID_W-1:0] past_arid_r;
  logic [  AXI_ADDR_W-1:0] past_araddr_r;
  logic [             7:0] past_arlen_r;
  logic [             2:0] past_arsize_r;
  logic [             1:0] past_arburst_r;
  logic                    past_arlock_r;
  logic [             3:0] past_arcache_r;
  logic [             2:0] past_arprot_r;
  logic [    AXI_ID_W-1:0] past_awid_r;
  logic [  AXI_ADDR_W-1:0] past_awaddr_r;
  logic [             7:0] past_awlen_r;
  logic [             2:0] past_awsize_r;
  logic [             1:0] past_awburst_r;
  logic                    past_awlock_r;
  logic [             3:0] past_awcache_r;
  logic [             2:0] past_awprot_r;
  logic [  AXI_DATA_W-1:0] past_wdata_r;
  logic [AXI_DATA_W/8-1:0] past_wstrb_r;
  logic                    past_wlast_r;
  logic [    AXI_ID_W-1:0] past_rid_r;
  logic [  AXI_DATA_W-1:0] past_rdata_r;
  logic [             1:0] past_rresp_r;
  logic                    past_rlast_r;
  logic [    AXI_ID_W-1:0] past_bid_r;
  logic [             1:0] past_bresp_r;
  logic [             3:0] past_cache_r;
  logic [             2:0] past_prot_r;
  logic [             3:0] past_outstanding_r;

  always_ff @(posedge i_clk) begin
    past_valid_r       <= i_rst_n;
    past_ar_wait_r     <= i_arvalid && !i_arready;
    past_aw_wait_r     <= i_awvalid && !i_awready;
    past_w_wait_r      <= i_wvalid && !i_wready;
    past_r_wait_r      <= i_rvalid && !i_rready;
    past_b_wait_r      <= i_bvalid && !i_bready;
    past_ar_fire_r     <= ar_fire;
    past_arid_r        <= i_arid;
    past_araddr_r      <= i_araddr;
    past_arlen_r       <= i_arlen;
    past_arsize_r      <= i_arsize;
    past_arburst_r     <= i_arburst;
    past_arlock_r      <= i_arlock;
    past_arcache_r     <= i_arcache;
    past_arprot_r      <= i_arprot;
    past_awid_r        <= i_awid;
    past_awaddr_r      <= i_awaddr;
    past_awlen_r       <= i_awlen;
    past_awsize_r      <= i_awsize;
    past_awburst_r     <= i_awburst;
    past_awlock_r      <= i_awlock;
    past_awcache_r     <= i_awcache;
    past_awprot_r      <= i_awprot;
    past_wdata_r       <= i_wdata;
    past_wstrb_r       <= i_wstrb;
    past_wlast_r       <= i_wlast;
    past_rid_r         <= i_rid;
    past_rdata_r       <= i_rdata;
    past_rresp_r       <= i_rresp;
    past_rlast_r       <= i_rlast;
    past_bid_r         <= i_bid;
    past_bresp_r       <= i_bresp;
    past_cache_r       <= i_cache;
    past_prot_r        <= i_prot;
    past_outstanding_r <= i_outstanding;
  end

  // Both cycles out of reset, so a handshake rule spans them
  logic running;

  assign running = i_rst_n && past_valid_r && !init_r;

  // Read bursts in flight, from the AR handshake to the last R beat
  logic [READ_COUNT_W-1:0]               ar_count_r;
  logic [READ_COUNT_W-1:0]               r_count_r;
  logic [             7:0]               r_beat_r;
  logic [  READ_DEPTH-1:0][         7:0] read_len_r;
  logic [  READ_DEPTH-1:0][AXI_ID_W-1:0] read_id_r;
  logic [READ_COUNT_W-1:0]               read_flight;
  logic [READ_COUNT_W-2:0]               read_head;

  assign read_flight = ar_count_r - r_count_r;
  assign read_head   = r_count_r[READ_COUNT_W-2:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_count_r <= '0;
      r_count_r  <= '0;
      r_beat_r   <= '0;
    end else begin
      if (ar_fire) begin
        read_len_r[ar_count_r[READ_COUNT_W-2:0]] <= i_arlen;
        read_id_r[ar_count_r[READ_COUNT_W-2:0]]  <= i_arid;
        ar_count_r                               <= ar_count_r + 1'b1;
      end
      if (r_fire) begin
        r_beat_r <= i_rlast ? '0 : r_beat_r + 1'b1;
        if (i_rlast) r_count_r <= r_count_r + 1'b1;
      end
    end
  end

  // Write bursts, counted at the AW handshake, the last W beat and the B
  // handshake. A burst's data may go out before its address handshake.
  logic [WRITE_COUNT_W-1:0]               aw_count_r;
  logic [WRITE_COUNT_W-1:0]               w_count_r;
  logic [WRITE_COUNT_W-1:0]               b_count_r;
  logic [              7:0]               w_beat_r;
  logic [  WRITE_DEPTH-1:0][         7:0] write_len_r;
  logic [  WRITE_DEPTH-1:0][AXI_ID_W-1:0] write_id_r;
  logic [WRITE_COUNT_W-1:0]               write_flight;
  logic [WRITE_COUNT_W-1:0]               data_behind;
  logic [WRITE_COUNT_W-1:0]               data_unanswered;
  logic                                   data_address_known;
  logic [              7:0]               data_len;

  assign write_flight = aw_count_r - b_count_r;
  assign data_behind = aw_count_r - w_count_r;
  assign data_unanswered = w_count_r - b_count_r;
  assign data_address_known = data_behind != '0 && !data_behind[WRITE_COUNT_W-1];
  assign data_len = data_address_known ? write_len_r[w_count_r[WRITE_COUNT_W-2:0]] : i_awlen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      b_count_r  <= '0;
      w_beat_r   <= '0;
    end else begin
      if (aw_fire) begin
        write_len_r[aw_count_r[WRITE_COUNT_W-2:0]] <= i_awlen;
        write_id_r[aw_count_r[WRITE_COUNT_W-2:0]]  <= i_awid;
        aw_count_r                                 <= aw_count_r + 1'b1;
      end
      if (w_fire) begin
        w_beat_r <= i_wlast ? '0 : w_beat_r + 1'b1;
        if (i_wlast) w_count_r <= w_count_r + 1'b1;
      end
      if (b_fire) b_count_r <= b_count_r + 1'b1;
    end
  end

  // Oldest write burst with both its address and its data in
  logic                response_due;
  logic [AXI_ID_W-1:0] response_id;

  assign response_due = write_flight != '0 && !write_flight[WRITE_COUNT_W-1] &&
      data_unanswered != '0 && !data_unanswered[WRITE_COUNT_W-1];
  assign response_id = write_id_r[b_count_r[WRITE_COUNT_W-2:0]];

  // Subordinate
  // R answers the oldest read burst, which AXI requires here because every AR
  // carries the same ID. B comes after both the AW and the last W handshake.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_rvalid && !i_bvalid);
    if (i_rvalid) begin
      assume (read_flight != '0);
      assume (i_rid == read_id_r[read_head]);
      assume (i_rlast == (r_beat_r == read_len_r[read_head]));
    end
    if (i_bvalid) begin
      assume (response_due);
      assume (i_bid == response_id);
    end
    if (running && past_r_wait_r) begin
      assume (i_rvalid);
      assume (i_rid == past_rid_r && i_rdata == past_rdata_r);
      assume (i_rresp == past_rresp_r && i_rlast == past_rlast_r);
    end
    if (running && past_b_wait_r) begin
      assume (i_bvalid);
      assume (i_bid == past_bid_r && i_bresp == past_bresp_r);
    end
  end

  // AXI_CFG may change in any cycle. A burst takes its attributes and its
  // outstanding limit from AXI_CFG as it was in the cycle before its valid
  // rose, and keeps them while it waits.
  logic [3:0] ar_cache;
  logic [2:0] ar_prot;
  logic [3:0] ar_outstanding;
  logic [3:0] aw_cache;
  logic [2:0] aw_prot;
  logic [3:0] ar_cache_r;
  logic [2:0] ar_prot_r;
  logic [3:0] ar_outstanding_r;
  logic [3:0] aw_cache_r;
  logic [2:0] aw_prot_r;

  assign ar_cache       = past_ar_wait_r ? ar_cache_r : past_cache_r;
  assign ar_prot        = past_ar_wait_r ? ar_prot_r : past_prot_r;
  assign ar_outstanding = past_ar_wait_r ? ar_outstanding_r : past_outstanding_r;
  assign aw_cache       = past_aw_wait_r ? aw_cache_r : past_cache_r;
  assign aw_prot        = past_aw_wait_r ? aw_prot_r : past_prot_r;

  always_ff @(posedge i_clk) begin
    ar_cache_r       <= ar_cache;
    ar_prot_r        <= ar_prot;
    ar_outstanding_r <= ar_outstanding;
    aw_cache_r       <= aw_cache;
    aw_prot_r        <= aw_prot;
  end

`ifdef SBR_AXI_RESET
  // Valid outputs low in reset, ready outputs high from the second cycle after
  always_comb begin
    if (!i_rst_n) begin
      assert (!i_arvalid && !i_awvalid && !i_wvalid);
      assert (!i_rready && !i_bready);
    end
    if (running) assert (i_rready && i_bready);
  end
`endif

`ifdef SBR_AXI_HOLD
  // ARVALID and every payload hold until the handshake
  always_comb begin
    if (running && past_ar_wait_r) begin
      assert (i_arvalid);
      assert (i_arid == past_arid_r && i_araddr == past_araddr_r && i_arlen == past_arlen_r);
      assert (i_arsize == past_arsize_r && i_arburst == past_arburst_r);
      assert (i_arlock == past_arlock_r && i_arcache == past_arcache_r);
      assert (i_arprot == past_arprot_r);
    end
    if (running && past_aw_wait_r) begin
      assert (i_awid == past_awid_r && i_awaddr == past_awaddr_r && i_awlen == past_awlen_r);
      assert (i_awsize == past_awsize_r && i_awburst == past_awburst_r);
      assert (i_awlock == past_awlock_r && i_awcache == past_awcache_r);
      assert (i_awprot == past_awprot_r);
    end
    if (running && past_w_wait_r) begin
      assert (i_wdata == past_wdata_r && i_wstrb == past_wstrb_r && i_wlast == past_wlast_r);
    end
  end
`endif

`ifdef SBR_AXI_VALID_HOLD
  always_comb begin
    if (running && past_aw_wait_r) assert (i_awvalid);
    if (running && past_w_wait_r) assert (i_wvalid);
  end
`endif

`ifdef SBR_AXI_ATTRIBUTES
  // Fixed burst attributes, and the read's cache and protection from AXI_CFG
  always_comb begin
    if (i_rst_n && i_arvalid) begin
      assert (i_arid == READ_ID && i_arburst == AXI_BURST_INCR);
      assert (i_arsize == 3'(BEAT_SIZE) && !i_arlock);
    end
    if (i_rst_n && i_arvalid) assert (i_arcache == ar_cache && i_arprot == ar_prot);
    if (i_rst_n && i_awvalid) begin
      assert (i_awid == WRITE_ID && i_awburst == AXI_BURST_INCR);
      assert (i_awsize == 3'(BEAT_SIZE) && !i_awlock);
    end
  end
`endif

`ifdef SBR_AXI_WRITE_CACHE
  always_comb begin
    if (i_rst_n && i_awvalid) assert (i_awcache == aw_cache && i_awprot == aw_prot);
  end
`endif

`ifdef SBR_AXI_BOUNDARY
  // No burst across a 4 KB boundary, and write bursts of at most 16 beats
  always_comb begin
    if (i_rst_n && i_arvalid) begin
      assert ({1'b0, i_araddr[11:BEAT_SIZE]} + {1'b0, i_arlen} < 9'd256);
    end
    if (i_rst_n && i_awvalid) begin
      assert (32'(i_awlen) < WRITE_BURST);
      assert ({1'b0, i_awaddr[11:BEAT_SIZE]} + {1'b0, i_awlen} < 9'd256);
    end
  end
`endif

`ifdef SBR_AXI_READ_RATE
  // At most one AR every two cycles
  always_comb begin
    if (running && past_ar_fire_r) assert (!ar_fire);
  end
`endif

`ifdef SBR_AXI_WRITE_DATA
  // A burst's data goes out only once its AW is presented, and WLAST marks
  // exactly its AWLEN + 1st beat
  always_comb begin
    if (i_rst_n && i_wvalid) begin
      assert (data_address_known || (data_behind == '0 && i_awvalid));
      assert (i_wlast == (w_beat_r == data_len));
    end
  end
`endif

`ifdef SBR_AXI_READ_LIMIT
  // An AR is presented only below its limit, where 0 acts as 1. Drained
  // means no AR is presented or in flight.
  logic [3:0] read_limit;

  assign read_limit = (ar_outstanding == '0) ? 4'd1 : ar_outstanding;

  always_comb begin
    if (i_rst_n && i_arvalid) assert (read_flight < READ_COUNT_W'(read_limit));
    if (i_rst_n) assert (read_flight <= READ_COUNT_W'(15));
    if (running && i_drain && i_drained) assert (!i_arvalid && read_flight == '0);
  end
`endif

`ifdef SBR_AXI_WRITE_LIMIT
  // Write bursts count from AWVALID to the B handshake. Drained means no
  // write is presented or owed a response.
  always_comb begin
    if (i_rst_n) assert (32'(write_flight) + 32'(i_awvalid) <= WRITE_LIMIT);
    if (running && i_drain && i_drained) begin
      assert (!i_awvalid && !i_wvalid && write_flight == '0 && data_behind == '0);
    end
  end
`endif

endmodule
