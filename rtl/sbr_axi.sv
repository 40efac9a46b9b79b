// AXI4 manager: neighbor-track fetch into the neighbor buffer, and the
// diagnostic capture on the write channels
//
// Fetch requests queue up and are split into INCR bursts of 128-bit beats that
// never cross a 4 KB boundary, all on one ID so data returns in order. Each
// beat is written to the neighbor buffer at its slot and beat index, and the
// per-slot counters tell the lanes how far the fetch has got. A fetch tagged
// with an older generation of its slot is discarded, so a slot reused while
// its old fetch is still in flight never sees stale data.
module sbr_axi
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic                                                      i_clear,
    input  logic                                                      i_drain,
    output logic                                                      o_drained,
    input  ctrl_t                                                     i_ctrl,
    // Fetch requests
    input  logic                                                      i_fetch_valid,
    input  logic            [      SLOT_W-1:0]                        i_fetch_slot,
    input  logic            [  AXI_ADDR_W-1:0]                        i_fetch_addr,
    input  logic            [      STEP_W-1:0]                        i_fetch_len,
    output logic                                                      o_fetch_ready,
    // Sector start and fetch progress
    input  logic                                                      i_sector_start_valid,
    input  sector_start_t                                             i_sector_start,
    output logic            [   NUM_SLOTS-1:0]                        o_nbr_complete,
    output logic            [   NUM_SLOTS-1:0][STEP_W-1:0]            o_nbr_written,
    output logic            [   NUM_SLOTS-1:0][STEP_W-1:0]            o_nbr_error_bits,
    // Lane reads
    input  logic            [     NUM_REQ-1:0]                        i_rd_valid,
    input  logic            [     NUM_REQ-1:0][SLOT_W-1:0]            i_rd_slot,
    input  logic            [     NUM_REQ-1:0][WORD_W-1:0]            i_rd_word,
    output logic            [     NUM_REQ-1:0]                        o_rd_ready,
    output logic            [     NUM_REQ-1:0]                        o_rdata_valid,
    output nbr_word_t       [     NUM_REQ-1:0]                        o_rdata,
    input  logic            [     NUM_REQ-1:0]                        i_rdata_pop,
    // Equalizer stream
    input  logic                                                      i_stream_start,
    input  logic            [      SLOT_W-1:0]                        i_stream_slot,
    input  logic            [      STEP_W-1:0]                        i_stream_step,
    output logic            [       LANES-1:0]                        o_stream_bits,
    output logic                                                      o_ev_nbr_error,
    // Diagnostic capture
    input  capture_cfg_t                                              i_capture_cfg,
    output capture_status_t                                           o_capture_status,
    input  seq_t                                                      i_seq,
    input  logic            [ NUM_READERS-1:0][ LANES-1:0][ADC_W-1:0] i_adc_sample,
    input  logic            [ NUM_READERS-1:0][ LANES-1:0][ FE_W-1:0] i_fe_sample,
    input  logic            [  NUM_TRACKS-1:0][ LANES-1:0][ EQ_W-1:0] i_eq_sample,
    // AXI4 write address
    output logic            [    AXI_ID_W-1:0]                        o_axi_awid,
    output logic            [  AXI_ADDR_W-1:0]                        o_axi_awaddr,
    output logic            [             7:0]                        o_axi_awlen,
    output logic            [             2:0]                        o_axi_awsize,
    output logic            [             1:0]                        o_axi_awburst,
    output logic                                                      o_axi_awlock,
    output logic            [             3:0]                        o_axi_awcache,
    output logic            [             2:0]                        o_axi_awprot,
    output logic                                                      o_axi_awvalid,
    input  logic                                                      i_axi_awready,
    // AXI4 write data and response
    output logic            [  AXI_DATA_W-1:0]                        o_axi_wdata,
    output logic            [AXI_DATA_W/8-1:0]                        o_axi_wstrb,
    output logic                                                      o_axi_wlast,
    output logic                                                      o_axi_wvalid,
    input  logic                                                      i_axi_wready,
    input  logic            [    AXI_ID_W-1:0]                        i_axi_bid,
    input  logic            [             1:0]                        i_axi_bresp,
    input  logic                                                      i_axi_bvalid,
    output logic                                                      o_axi_bready,
    // AXI4 read address
    output logic            [    AXI_ID_W-1:0]                        o_axi_arid,
    output logic            [  AXI_ADDR_W-1:0]                        o_axi_araddr,
    output logic            [             7:0]                        o_axi_arlen,
    output logic            [             2:0]                        o_axi_arsize,
    output logic            [             1:0]                        o_axi_arburst,
    output logic                                                      o_axi_arlock,
    output logic            [             3:0]                        o_axi_arcache,
    output logic            [             2:0]                        o_axi_arprot,
    output logic                                                      o_axi_arvalid,
    input  logic                                                      i_axi_arready,
    // AXI4 read data
    input  logic            [    AXI_ID_W-1:0]                        i_axi_rid,
    input  logic            [  AXI_DATA_W-1:0]                        i_axi_rdata,
    input  logic            [             1:0]                        i_axi_rresp,
    input  logic                                                      i_axi_rlast,
    input  logic                                                      i_axi_rvalid,
    output logic                                                      o_axi_rready
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int MAX_BEATS = MAX_DATA_STEPS / AXI_DATA_W;
  localparam int BEAT_W = $clog2(MAX_BEATS + 1);
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int BURST_W = BEAT_W;
  localparam int GEN_W = 2;
  localparam int BURST_DEPTH = 16;
  localparam int OUTSTANDING_W = $clog2(BURST_DEPTH + 1);
  localparam int STREAM_LATENCY = 6;
  localparam int STREAM_TAG = 2;
  localparam int BEAT_STEP_SHIFT = $clog2(AXI_DATA_W);
  localparam logic [STEP_W-1:0] FIRST_KNOWN_STEP = STEP_W'(STEP_BIAS - NBR_EDGE_PRE);
  localparam logic [STEP_W-1:0] DATA_STEP0 = STEP_W'(STEP_BIAS);
  localparam logic [STEP_W-1:0] POST_STEPS = STEP_W'(EDGE_STEPS);
  localparam logic [STEP_W-1:0] BEAT_STEPS = STEP_W'(AXI_DATA_W);
  localparam logic [BURST_W-1:0] PAGE_BEATS_W = BURST_W'(PAGE_BEATS);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_SHIFT);

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [GEN_W-1:0]      gen;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0]     beats;
  } fetch_t;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   gen;
    logic [BURST_W-1:0] beats;
  } burst_t;

  logic live_r;

  // Per-slot fetch state
  logic [NUM_SLOTS-1:0][GEN_W-1:0] gen_r;
  logic [NUM_SLOTS-1:0] fetched_r;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] len_r;
  logic [NUM_SLOTS-1:0][BEAT_W-1:0] total_r;
  logic [NUM_SLOTS-1:0][BEAT_W-1:0] beats_r;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] error_bits_r;
  logic [NUM_SLOTS-1:0] edge_loaded_r;
  logic [NUM_SLOTS-1:0][NBR_EDGE_PRE-1:0] edge_pre_r;
  logic [NUM_SLOTS-1:0][EDGE_STEPS-1:0] edge_post_r;
  logic [NUM_SLOTS-1:0][WORD_W-1:0] len_words;

  // Fetch queue and burst issue
  fetch_t fetch_in;
  fetch_t fetch_head;
  logic fetch_accept;
  logic fetch_enqueue;
  logic fetch_full;
  logic fetch_empty;
  logic fetch_load;
  logic [$clog2(NUM_SLOTS+1)-1:0] unused_fetch_level;
  logic issue_active_r;
  logic [SLOT_W-1:0] issue_slot_r;
  logic [GEN_W-1:0] issue_gen_r;
  logic [AXI_ADDR_W-1:0] issue_addr_r;
  logic [BEAT_W-1:0] issue_left_r;
  logic [BURST_W-1:0] page_left;
  logic [BURST_W-1:0] burst_beats;
  logic [BURST_W-1:0] ar_beats_r;
  logic arvalid_r;
  logic [AXI_ADDR_W-1:0] araddr_r;
  logic [7:0] arlen_r;
  logic [3:0] arcache_r;
  logic [2:0] arprot_r;
  logic ar_done;
  logic issue_stale;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [OUTSTANDING_W-1:0] outstanding_limit;

  // Read data
  burst_t burst_head_r;
  burst_t queue_head;
  logic head_valid_r;
  logic [BEAT_W-1:0] head_index_r;
  logic head_load;
  logic burst_full;
  logic burst_empty;
  logic queue_empty;
  logic burst_pop;
  logic [OUTSTANDING_W-1:0] unused_burst_level;
  logic r_valid_r;
  logic r_drain_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic r_error_r;
  logic r_last_r;
  logic [BURST_W-1:0] r_count_r;
  logic beat_keep;
  logic [BEAT_W-1:0] beat_index;
  logic ev_nbr_error_r;
  logic error_add_r;
  logic [SLOT_W-1:0] error_slot_r;
  logic [GEN_W-1:0] error_gen_r;
  logic [BEAT_W-1:0] error_index_r;
  logic [STEP_W-1:0] error_left;
  logic [STEP_W-1:0] error_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= 1'b0;
    else live_r <= 1'b1;
  end

  // Fetch requests
  assign o_fetch_ready = live_r && !i_drain && !fetch_full;
  assign fetch_accept  = i_fetch_valid && o_fetch_ready;
  assign fetch_enqueue = fetch_accept && (i_fetch_len != '0);

  always_comb begin
    fetch_in.slot  = i_fetch_slot;
    fetch_in.gen   = gen_r[i_fetch_slot] + 1'b1;
    fetch_in.addr  = {i_fetch_addr[AXI_ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)};
    fetch_in.beats = BEAT_W'((i_fetch_len + BEAT_STEPS - 1'b1) >> BEAT_STEP_SHIFT);
  end

  sbr_fifo #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(NUM_SLOTS)
  ) u_fetch_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (fetch_enqueue),
      .i_wdata(fetch_in),
      .i_pop  (fetch_load),
      .o_rdata(fetch_head),
      .o_full (fetch_full),
      .o_empty(fetch_empty),
      .o_level(unused_fetch_level)
  );

  // Burst issue
  assign fetch_load = !issue_active_r && !fetch_empty;
  assign page_left = PAGE_BEATS_W - BURST_W'(issue_addr_r[11:BEAT_SHIFT]);
  assign burst_beats = (issue_left_r < page_left) ? issue_left_r : page_left;
  assign ar_done = o_axi_arvalid && i_axi_arready;
  assign issue_stale = issue_gen_r != gen_r[issue_slot_r];
  assign outstanding_limit = (i_ctrl.nbr_outstanding == '0) ?
      OUTSTANDING_W'(1) : OUTSTANDING_W'(i_ctrl.nbr_outstanding);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      issue_active_r <= 1'b0;
      arvalid_r      <= 1'b0;
    end else begin
      if (fetch_load) begin
        issue_active_r <= fetch_head.gen == gen_r[fetch_head.slot];
      end else if (issue_active_r && !arvalid_r && issue_stale) begin
        issue_active_r <= 1'b0;
      end else if (issue_active_r && !arvalid_r && !i_drain && outstanding_r < outstanding_limit
                   && !burst_full) begin
        arvalid_r <= 1'b1;
      end else if (ar_done) begin
        arvalid_r <= 1'b0;
        if (issue_left_r == ar_beats_r) issue_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_load) begin
      issue_slot_r <= fetch_head.slot;
      issue_gen_r  <= fetch_head.gen;
      issue_addr_r <= fetch_head.addr;
      issue_left_r <= fetch_head.beats;
    end else if (issue_active_r && !arvalid_r) begin
      araddr_r   <= issue_addr_r;
      arlen_r    <= 8'(burst_beats - 1'b1);
      ar_beats_r <= burst_beats;
      arcache_r  <= i_ctrl.axi_cache;
      arprot_r   <= i_ctrl.axi_prot;
    end else if (ar_done) begin
      issue_addr_r <= issue_addr_r + (AXI_ADDR_W'(ar_beats_r) << BEAT_SHIFT);
      issue_left_r <= issue_left_r - ar_beats_r;
    end
  end

  // Bursts in flight
  sbr_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (ar_done),
      .i_wdata({issue_slot_r, issue_gen_r, ar_beats_r}),
      .i_pop  (head_load),
      .o_rdata(queue_head),
      .o_full (burst_full),
      .o_empty(queue_empty),
      .o_level(unused_burst_level)
  );

  // The burst being received is held in flops, because its slot steers most
  // of the read path. A burst reaches the head one cycle after it enters an
  // empty queue, well before its first beat can be back.
  assign head_load   = !queue_empty && (!head_valid_r || burst_pop);
  assign burst_empty = !head_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_valid_r <= 1'b0;
    end else if (head_load) begin
      head_valid_r <= 1'b1;
    end else if (burst_pop) begin
      head_valid_r <= 1'b0;
    end
  end

  // The head burst's next beat index follows its slot's count, so the count
  // is not selected by slot in the beat's cycle. A beat of the same slot in
  // the load cycle is already counted.
  always_ff @(posedge i_clk) begin
    if (head_load) begin
      burst_head_r <= queue_head;
      head_index_r <= (beat_keep && burst_head_r.slot == queue_head.slot) ?
          head_index_r + 1'b1 : beats_r[queue_head.slot];
    end else if (beat_keep) begin
      head_index_r <= head_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(ar_done) - OUTSTANDING_W'(burst_pop);
    end
  end

  // Read data, registered before it is sorted to its slot
  // A beat is kept or thrown away by the drain of its handshake cycle, so the
  // drain flag is registered with it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      r_valid_r <= 1'b0;
      r_drain_r <= 1'b0;
      r_count_r <= '0;
    end else begin
      r_valid_r <= i_axi_rvalid && o_axi_rready;
      r_drain_r <= i_drain;
      if (r_valid_r) r_count_r <= burst_pop ? '0 : r_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    r_data_r  <= i_axi_rdata;
    r_error_r <= i_axi_rresp != AXI_RESP_OKAY;
    r_last_r  <= i_axi_rlast;
  end

  assign burst_pop  = r_valid_r && (r_count_r == burst_head_r.beats - 1'b1);
  assign beat_keep  = r_valid_r && !r_drain_r && (burst_head_r.gen == gen_r[burst_head_r.slot]);
  assign beat_index = head_index_r;

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      gen_r          <= '0;
      fetched_r      <= '0;
      len_r          <= '0;
      total_r        <= '0;
      beats_r        <= '0;
      error_bits_r   <= '0;
      edge_loaded_r  <= '0;
      ev_nbr_error_r <= 1'b0;
      error_add_r    <= 1'b0;
    end else begin
      ev_nbr_error_r <= beat_keep && r_error_r;
      error_add_r    <= beat_keep && r_error_r;
      if (beat_keep) beats_r[burst_head_r.slot] <= beat_index + 1'b1;
      if (error_add_r && error_gen_r == gen_r[error_slot_r]) begin
        error_bits_r[error_slot_r] <= error_bits_r[error_slot_r] + error_count;
      end
      // A sector start loads only the edge bits. Length and progress stay those
      // of the slot's latest fetch, which may still be in flight.
      if (i_sector_start_valid) edge_loaded_r[i_sector_start.slot] <= 1'b1;
      if (fetch_accept) begin
        gen_r[i_fetch_slot]         <= fetch_in.gen;
        fetched_r[i_fetch_slot]     <= 1'b1;
        len_r[i_fetch_slot]         <= i_fetch_len;
        total_r[i_fetch_slot]       <= fetch_in.beats;
        beats_r[i_fetch_slot]       <= '0;
        error_bits_r[i_fetch_slot]  <= '0;
        edge_loaded_r[i_fetch_slot] <= 1'b0;
      end
    end
  end

  // The error bits of a beat are worked out and added in the cycle after it,
  // from its registered slot and index, to keep the burst queue's head out of
  // the subtract.
  always_ff @(posedge i_clk) begin
    error_slot_r  <= burst_head_r.slot;
    error_gen_r   <= burst_head_r.gen;
    error_index_r <= beat_index;
  end

  assign error_left  = len_r[error_slot_r] - (STEP_W'(error_index_r) << BEAT_STEP_SHIFT);
  assign error_count = (error_left < BEAT_STEPS) ? error_left : BEAT_STEPS;

  always_ff @(posedge i_clk) begin
    if (i_sector_start_valid) begin
      edge_pre_r[i_sector_start.slot]  <= i_sector_start.edge_bits.pre;
      edge_post_r[i_sector_start.slot] <= i_sector_start.edge_bits.post;
    end
  end

  // Progress per slot
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_progress
    logic complete;
    assign complete            = fetched_r[s] && (beats_r[s] == total_r[s]);
    assign o_nbr_complete[s]   = complete;
    assign o_nbr_error_bits[s] = error_bits_r[s];
    assign len_words[s]        = WORD_W'(len_r[s] >> $clog2(WORD_STEPS));

    always_comb begin
      if (!edge_loaded_r[s]) o_nbr_written[s] = FIRST_KNOWN_STEP;
      else if (complete) o_nbr_written[s] = DATA_STEP0 + len_r[s] + POST_STEPS;
      else o_nbr_written[s] = DATA_STEP0 + (STEP_W'(beats_r[s]) << BEAT_STEP_SHIFT);
    end
  end

  // Neighbor buffer and stream
  logic stream_req_valid;
  logic [SLOT_W-1:0] stream_req_slot;
  logic [WORD_W-1:0] stream_req_word;
  logic [STREAM_TAG-1:0] stream_req_tag;
  logic stream_word_valid;
  logic [WORD_STEPS-1:0] stream_word;
  logic [STREAM_TAG-1:0] stream_word_tag;

  sbr_axi_nbr_buffer #(
      .MAX_BEATS (MAX_BEATS),
      .BEAT_W    (BEAT_W),
      .STREAM_TAG(STREAM_TAG)
  ) u_buffer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_live             (live_r),
      .i_beat_valid       (beat_keep),
      .i_beat_slot        (burst_head_r.slot),
      .i_beat_index       (beat_index),
      .i_beat_data        (r_data_r),
      .i_beat_error       (r_error_r),
      .i_len_words        (len_words),
      .i_edge_pre         (edge_pre_r),
      .i_edge_post        (edge_post_r),
      .i_rd_valid         (i_rd_valid),
      .i_rd_slot          (i_rd_slot),
      .i_rd_word          (i_rd_word),
      .o_rd_ready         (o_rd_ready),
      .o_rdata_valid      (o_rdata_valid),
      .o_rdata            (o_rdata),
      .i_rdata_pop        (i_rdata_pop),
      .i_stream_valid     (stream_req_valid),
      .i_stream_slot      (stream_req_slot),
      .i_stream_word      (stream_req_word),
      .i_stream_tag       (stream_req_tag),
      .o_stream_word_valid(stream_word_valid),
      .o_stream_word      (stream_word),
      .o_stream_word_tag  (stream_word_tag)
  );

  sbr_axi_stream #(
      .LATENCY (STREAM_LATENCY),
      .TAG_BITS(STREAM_TAG)
  ) u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_start     (i_stream_start),
      .i_slot      (i_stream_slot),
      .i_step      (i_stream_step),
      .o_req_valid (stream_req_valid),
      .o_req_slot  (stream_req_slot),
      .o_req_word  (stream_req_word),
      .o_req_tag   (stream_req_tag),
      .i_word_valid(stream_word_valid),
      .i_word      (stream_word),
      .i_word_tag  (stream_word_tag),
      .o_bits      (o_stream_bits)
  );

  // Read channel outputs
  assign o_axi_arid     = '0;
  assign o_axi_araddr   = araddr_r;
  assign o_axi_arlen    = arlen_r;
  assign o_axi_arsize   = AXI_SIZE_BEAT;
  assign o_axi_arburst  = AXI_BURST_INCR;
  assign o_axi_arlock   = 1'b0;
  assign o_axi_arcache  = arcache_r;
  assign o_axi_arprot   = arprot_r;
  assign o_axi_arvalid  = arvalid_r && i_rst_n;
  assign o_axi_rready   = live_r && i_rst_n;
  assign o_ev_nbr_error = ev_nbr_error_r;

  // Diagnostic capture
  logic capture_drained;

  sbr_capture u_capture (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_drain             (i_drain),
      .o_drained           (capture_drained),
      .i_ctrl              (i_ctrl),
      .i_cfg               (i_capture_cfg),
      .o_status            (o_capture_status),
      .i_seq               (i_seq),
      .i_sector_start_valid(i_sector_start_valid),
      .i_sector_start      (i_sector_start),
      .i_adc_sample        (i_adc_sample),
      .i_fe_sample         (i_fe_sample),
      .i_eq_sample         (i_eq_sample),
      .o_axi_awid          (o_axi_awid),
      .o_axi_awaddr        (o_axi_awaddr),
      .o_axi_awlen         (o_axi_awlen),
      .o_axi_awsize        (o_axi_awsize),
      .o_axi_awburst       (o_axi_awburst),
      .o_axi_awlock        (o_axi_awlock),
      .o_axi_awcache       (o_axi_awcache),
      .o_axi_awprot        (o_axi_awprot),
      .o_axi_awvalid       (o_axi_awvalid),
      .i_axi_awready       (i_axi_awready),
      .o_axi_wdata         (o_axi_wdata),
      .o_axi_wstrb         (o_axi_wstrb),
      .o_axi_wlast         (o_axi_wlast),
      .o_axi_wvalid        (o_axi_wvalid),
      .i_axi_wready        (i_axi_wready),
      .i_axi_bid           (i_axi_bid),
      .i_axi_bresp         (i_axi_bresp),
      .i_axi_bvalid        (i_axi_bvalid),
      .o_axi_bready        (o_axi_bready)
  );

  // Address bits below a beat are ignored
  logic unused_fetch_addr;
  assign unused_fetch_addr = ^i_fetch_addr[BEAT_SHIFT-1:0];

  // Drain
  assign o_drained = i_drain && !arvalid_r && (outstanding_r == '0) && !r_valid_r && capture_drained;

  // Checks
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ) && $stable(
      o_axi_arcache
  ) && $stable(
      o_axi_arprot
  ))
  else $error("sbr_axi: AR changed before its handshake");

  a_no_4k_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_arvalid |->
                   13'(o_axi_araddr[11:0]) + ((13'(o_axi_arlen) + 1'b1) << BEAT_SHIFT)
                   <= 13'h1000)
  else $error("sbr_axi: burst crosses a 4 KB boundary");

  // A burst on AR cannot be withdrawn, so it is held to the limit it was
  // issued under, not to a lower one written while it waits for ARREADY.
  logic [OUTSTANDING_W-1:0] ar_limit_r;

  always_ff @(posedge i_clk) begin
    if (!arvalid_r) ar_limit_r <= outstanding_limit;
  end

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_done |-> outstanding_r < ar_limit_r)
  else $error("sbr_axi: outstanding burst limit exceeded");

  a_burst_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) ar_done |-> !burst_full);

  a_fetch_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   fetch_enqueue |-> !fetch_full);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) r_valid_r |-> !burst_empty)
  else $error("sbr_axi: read data with no burst outstanding");

  a_rlast_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   r_valid_r |-> r_last_r == burst_pop)
  else $error("sbr_axi: RLAST does not match the burst length");

  a_rid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> i_axi_rid == '0);

  a_head_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   beat_keep |-> head_index_r == beats_r[burst_head_r.slot]);

  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   beat_keep |-> beat_index < total_r[burst_head_r.slot]);

  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_fetch_valid && !o_fetch_ready && !i_drain |=> i_fetch_valid);

  // Progress of a slot only moves up until its next fetch or a clear
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_progress_checks
    localparam logic [SLOT_W-1:0] SLOT = SLOT_W'(s);
    logic restart_r;
    logic complete_r;
    logic [STEP_W-1:0] written_r;

    always_ff @(posedge i_clk) begin
      restart_r  <= !i_rst_n || i_clear || (fetch_accept && (i_fetch_slot == SLOT));
      complete_r <= o_nbr_complete[s];
      written_r  <= o_nbr_written[s];
    end

    a_written_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !restart_r |-> o_nbr_written[s] >= written_r);

    a_complete_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !restart_r && complete_r |-> o_nbr_complete[s]);
  end
`endif

endmodule
