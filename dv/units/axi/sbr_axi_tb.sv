// Unit testbench of sbr_axi: AXI memory, lane requesters, stream checker and scoreboard
module sbr_axi_tb
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
;

  localparam int MAX_BURSTS = 64;
  localparam int STREAM_LATENCY = 6;
  localparam int FIRST_KNOWN = STEP_BIAS - NBR_EDGE_PRE;
  localparam int ERROR_LIMIT = 20;
  localparam longint CYCLE_LIMIT = 200_000;

  `include "dv/units/sbr_unit_checks.svh"

  // Knobs from plusargs
  int unsigned seed = 1;
  int rounds = 6;
  int error_percent = 10;
  int gap_percent = 30;
  int request_percent = 50;
  int pop_percent = 70;
  int outstanding = 4;
  int max_len = 4096;
  int same_bank = 0;
  string scenario = "";
  int reuse_len = 64;
  int ar_wait = 0;
  int checked_words = 0;
  int checked_stream = 0;
  int checked_cases = 0;

  // DUT ports
  logic clear = 1'b0;
  logic drain = 1'b0;
  logic drained;
  ctrl_t ctrl;
  logic fetch_valid = 1'b0;
  logic [SLOT_W-1:0] fetch_slot = '0;
  logic [AXI_ADDR_W-1:0] fetch_addr = '0;
  logic [STEP_W-1:0] fetch_len = '0;
  logic fetch_ready;
  logic sector_start_valid = 1'b0;
  sector_start_t sector_start;
  logic [NUM_SLOTS-1:0] nbr_complete;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] nbr_written;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] nbr_error_bits;
  logic [NUM_REQ-1:0] rd_valid = '0;
  logic [NUM_REQ-1:0][SLOT_W-1:0] rd_slot = '0;
  logic [NUM_REQ-1:0][WORD_W-1:0] rd_word = '0;
  logic [NUM_REQ-1:0] rd_ready;
  logic [NUM_REQ-1:0] rdata_valid;
  nbr_word_t [NUM_REQ-1:0] rdata;
  logic [NUM_REQ-1:0] rdata_pop = '0;
  logic stream_start = 1'b0;
  logic [SLOT_W-1:0] stream_slot = '0;
  logic [STEP_W-1:0] stream_step = '0;
  logic [LANES-1:0] stream_bits;
  logic ev_nbr_error;
  capture_status_t capture_status;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready = 1'b0;
  logic [AXI_DATA_W-1:0] rdata_axi = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic rready;

  sbr_axi u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained),
      .i_ctrl              (ctrl),
      .i_fetch_valid       (fetch_valid),
      .i_fetch_slot        (fetch_slot),
      .i_fetch_addr        (fetch_addr),
      .i_fetch_len         (fetch_len),
      .o_fetch_ready       (fetch_ready),
      .i_sector_start_valid(sector_start_valid),
      .i_sector_start      (sector_start),
      .o_nbr_complete      (nbr_complete),
      .o_nbr_written       (nbr_written),
      .o_nbr_error_bits    (nbr_error_bits),
      .i_rd_valid          (rd_valid),
      .i_rd_slot           (rd_slot),
      .i_rd_word           (rd_word),
      .o_rd_ready          (rd_ready),
      .o_rdata_valid       (rdata_valid),
      .o_rdata             (rdata),
      .i_rdata_pop         (rdata_pop),
      .i_stream_start      (stream_start),
      .i_stream_slot       (stream_slot),
      .i_stream_step       (stream_step),
      .o_stream_bits       (stream_bits),
      .o_ev_nbr_error      (ev_nbr_error),
      .i_capture_cfg       ('0),
      .o_capture_status    (capture_status),
      .i_seq               ('0),
      .i_adc_sample        ('0),
      .i_fe_sample         ('0),
      .i_eq_sample         ('0),
      .o_axi_awid          (awid),
      .o_axi_awaddr        (awaddr),
      .o_axi_awlen         (awlen),
      .o_axi_awsize        (awsize),
      .o_axi_awburst       (awburst),
      .o_axi_awlock        (awlock),
      .o_axi_awcache       (awcache),
      .o_axi_awprot        (awprot),
      .o_axi_awvalid       (awvalid),
      .i_axi_awready       (1'b1),
      .o_axi_wdata         (wdata),
      .o_axi_wstrb         (wstrb),
      .o_axi_wlast         (wlast),
      .o_axi_wvalid        (wvalid),
      .i_axi_wready        (1'b1),
      .i_axi_bid           ('0),
      .i_axi_bresp         ('0),
      .i_axi_bvalid        (1'b0),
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
      .i_axi_arready       (arready),
      .i_axi_rid           ('0),
      .i_axi_rdata         (rdata_axi),
      .i_axi_rresp         (rresp),
      .i_axi_rlast         (rlast),
      .i_axi_rvalid        (rvalid),
      .o_axi_rready        (rready)
  );

  // Memory image: a byte and an error flag per address, both hashed
  int unsigned salt = 0;

  function automatic logic [7:0] mem_byte(input logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] mix;
    mix = addr[31:0] ^ {24'(addr[39:32]), 8'h5A} ^ salt;
    mix = mix * 32'h9E37_79B1;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h85EB_CA6B;
    return mix[23:16];
  endfunction

  function automatic bit beat_error(input logic [AXI_ADDR_W-1:0] beat_addr);
    logic [31:0] mix;
    mix = (beat_addr[31:0] >> 4) ^ (salt * 32'h27D4_EB2F);
    mix = mix * 32'hC2B2_AE35;
    mix = mix ^ (mix >> 13);
    return (mix % 100) < 32'(error_percent);
  endfunction

  // Sector of each slot as the scoreboard sees it
  typedef struct {
    bit                      active;
    bit                      fetched;
    bit                      started;
    logic [AXI_ADDR_W-1:0]   addr;
    int                      len;
    logic [NBR_EDGE_PRE-1:0] pre;
    logic [EDGE_STEPS-1:0]   post;
  } sector_t;

  sector_t sectors[NUM_SLOTS];

  function automatic nbr_word_t expected_word(input int slot, input int word);
    nbr_word_t value;
    value = '0;
    for (int j = 0; j < WORD_STEPS; j++) begin
      int step;
      step = WORD_STEPS * word + j;
      if (step >= FIRST_KNOWN && step < STEP_BIAS) begin
        value.bits[j] = sectors[slot].pre[step-FIRST_KNOWN];
      end else if (step >= STEP_BIAS && step < STEP_BIAS + sectors[slot].len) begin
        int bit_index;
        logic [7:0] data_byte;
        bit_index      = step - STEP_BIAS;
        data_byte      = mem_byte(sectors[slot].addr + AXI_ADDR_W'(bit_index / 8));
        value.bits[j]  = data_byte[bit_index%8];
        value.error[j] = beat_error(sectors[slot].addr + AXI_ADDR_W'(16 * (bit_index / 128)));
      end else if (step >= STEP_BIAS + sectors[slot].len &&
                   step < STEP_BIAS + sectors[slot].len + EDGE_STEPS) begin
        value.bits[j] = sectors[slot].post[step-STEP_BIAS-sectors[slot].len];
      end
    end
    return value;
  endfunction

  function automatic int expected_error_bits(input int slot);
    int count;
    count = 0;
    for (int beat = 0; beat * 128 < sectors[slot].len; beat++) begin
      if (beat_error(sectors[slot].addr + AXI_ADDR_W'(16 * beat))) begin
        count += (sectors[slot].len - 128 * beat < 128) ? sectors[slot].len - 128 * beat : 128;
      end
    end
    return count;
  endfunction

  // AXI memory: random AR acceptance, bursts answered in order with gaps
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
  } burst_t;

  burst_t bursts[$];
  int in_flight = 0;
  int max_in_flight = 0;
  int beat_in_burst = 0;

  // Directed runs drive ARREADY or the R channel themselves and can hold back
  // read data
  bit ar_directed = 1'b0;
  bit r_directed = 1'b0;
  bit r_block = 1'b0;

  // A burst takes its attributes and its outstanding limit from AXI_CFG as it
  // was in the cycle before its ARVALID rose
  ctrl_t ctrl_before;
  ctrl_t ctrl_issued;
  bit ar_waiting = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bursts.delete();
      in_flight     = 0;
      beat_in_burst = 0;
      ar_waiting    = 1'b0;
    end else begin
      // Address channel
      if (arvalid && !ar_waiting) ctrl_issued = ctrl_before;
      ar_waiting = arvalid && !arready;
      if (arvalid && arready) begin
        burst_t burst;
        int limit;
        if (arid != '0) fail("ARID is not 0");
        if (arburst != AXI_BURST_INCR || arsize != 3'd4 || arlock) fail("AR attributes");
        if (arcache != ctrl_issued.axi_cache || arprot != ctrl_issued.axi_prot) begin
          fail("ARCACHE or ARPROT");
        end
        if (araddr[3:0] != 0) fail("unaligned ARADDR");
        if ((int'(araddr[11:0]) + 16 * (int'(arlen) + 1)) > 4096) fail("burst crosses 4 KB");
        burst.addr  = araddr;
        burst.beats = int'(arlen) + 1;
        bursts.push_back(burst);
        in_flight++;
        limit = (ctrl_issued.nbr_outstanding == 0) ? 1 : int'(ctrl_issued.nbr_outstanding);
        if (in_flight > limit) begin
          fail($sformatf("outstanding limit: %0d bursts in flight, limit %0d", in_flight, limit));
        end
        if (in_flight > max_in_flight) max_in_flight = in_flight;
      end
      if (!ar_directed) arready <= ($urandom_range(99) >= gap_percent);

      // Data channel
      if (rvalid && rready) begin
        if (rlast) begin
          void'(bursts.pop_front());
          in_flight--;
          beat_in_burst = 0;
        end else begin
          beat_in_burst++;
        end
      end
      if (!r_directed && !(rvalid && !rready)) begin
        if (bursts.size() > 0 && !r_block && $urandom_range(99) >= gap_percent) begin
          logic [AXI_ADDR_W-1:0] beat_addr;
          beat_addr = bursts[0].addr + AXI_ADDR_W'(16 * beat_in_burst);
          for (int k = 0; k < 16; k++) rdata_axi[8*k+:8] <= mem_byte(beat_addr + AXI_ADDR_W'(k));
          rresp  <= beat_error(beat_addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          rlast  <= beat_in_burst == bursts[0].beats - 1;
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
    ctrl_before = ctrl;
  end

  // Without a sync pulse no capture is armed, so the write channels stay idle
  logic live = 1'b0;
  always @(posedge clk) begin
    live <= rst_n;
    if (live && (awvalid || wvalid || !bready || capture_status.valid)) fail("write channels not idle");
  end

  // Lane requesters
  nbr_word_t expected_queue[NUM_REQ][$];
  int waited[NUM_REQ];
  int max_wait = 0;
  int request_queue[NUM_REQ][$];
  bit lanes_on = 1'b0;

  function automatic bit word_legal(input int slot, input int word);
    int len;
    len = sectors[slot].len;
    if (!sectors[slot].started) return 1'b0;
    if (word >= 4 + len / 16) return 1'b1;
    return 16 * (word + 1) <= int'(nbr_written[slot]);
  endfunction

  always @(posedge clk) begin
    for (int r = 0; r < NUM_REQ; r++) begin
      // A request held up by an earlier one that waits for its bank
      if (rd_valid[r] && !rd_ready[r] && expected_queue[r].size() < 4) waited[r]++;
      else waited[r] = 0;
      if (waited[r] > max_wait) max_wait = waited[r];
      if (waited[r] == 4 * NUM_REQ) fail($sformatf("requester %0d starved", r));

      // Request handshake
      if (rd_valid[r] && rd_ready[r]) begin
        expected_queue[r].push_back(expected_word(rd_slot[r], rd_word[r]));
        request_queue[r].push_back(int'(rd_slot[r]) * 65536 + int'(rd_word[r]));
        rd_valid[r] <= 1'b0;
      end
      if (!rd_valid[r] || rd_ready[r]) begin
        if (lanes_on && $urandom_range(99) < request_percent) begin
          int slot;
          int word;
          int top;
          slot = $urandom_range(NUM_SLOTS - 1);
          top  = 4 + sectors[slot].len / 16 + 3;
          word = $urandom_range(top);
          if (same_bank != 0 && word >= 4) word = word - ((word - 4) % 8) + $urandom_range(1);
          if (sectors[slot].active && word_legal(slot, word)) begin
            rd_valid[r] <= 1'b1;
            rd_slot[r]  <= SLOT_W'(slot);
            rd_word[r]  <= WORD_W'(word);
          end
        end
      end

      // Answers
      rdata_pop[r] <= 1'b0;
      if (rdata_pop[r]) begin
        if (expected_queue[r].size() == 0) begin
          fail($sformatf("requester %0d: answer without request", r));
        end else begin
          nbr_word_t want;
          int request;
          want    = expected_queue[r].pop_front();
          request = request_queue[r].pop_front();
          checked_words++;
          if (rdata[r] != want) begin
            fail($sformatf(
                 "requester %0d: slot %0d word %0d is %h, expected %h (len %0d)",
                 r,
                 request / 65536,
                 request % 65536,
                 rdata[r],
                 want,
                 sectors[request/65536].len
                 ));
          end
        end
      end
      // The unit's outputs are random until reset has been clocked in, so no
      // answer is taken while reset is applied.
      if (rst_n && rdata_valid[r] && !rdata_pop[r] && $urandom_range(99) < pop_percent) begin
        rdata_pop[r] <= 1'b1;
      end
    end
  end

  // Stream checker
  int stream_cycle = -1;
  int stream_slot_now = 0;
  int stream_first = 0;
  int stream_length = 0;

  always @(posedge clk) begin
    if (stream_start) begin
      stream_cycle    = 0;
      stream_slot_now = int'(stream_slot);
      stream_first    = int'(stream_step);
    end else if (stream_cycle >= 0) begin
      stream_cycle++;
    end
    if (stream_cycle >= STREAM_LATENCY && stream_cycle < STREAM_LATENCY + stream_length) begin
      int k;
      k = stream_cycle - STREAM_LATENCY;
      for (int lane = 0; lane < LANES; lane++) begin
        int step;
        nbr_word_t word;
        step = stream_first + 4 * k + lane;
        word = expected_word(stream_slot_now, step / 16);
        if (stream_bits[lane] != word.bits[step%16]) begin
          fail($sformatf(
               "stream step %0d: bit %0d, expected %0d", step, stream_bits[lane], word.bits[step%16]
               ));
        end
      end
      checked_stream++;
    end
  end

  // Progress of one slot against its latest fetch: 64 + 128 n after n beats,
  // 96 + data_len once complete, never falling and complete staying high
  int watch_slot = -1;
  int watch_written = 0;
  bit watch_complete = 1'b0;

  always @(posedge clk) begin
    if (watch_slot >= 0) begin
      int written;
      int len;
      written = int'(nbr_written[watch_slot]);
      len     = sectors[watch_slot].len;
      if (nbr_complete[watch_slot]) begin
        if (written != STEP_BIAS + len + EDGE_STEPS) begin
          fail($sformatf("slot %0d: written %0d when complete, expected %0d", watch_slot, written,
                         STEP_BIAS + len + EDGE_STEPS));
        end
      end else if (written < STEP_BIAS || (written - STEP_BIAS) % 128 != 0 ||
                   written - STEP_BIAS >= len) begin
        fail($sformatf("slot %0d: written %0d before the fetch of %0d bits is complete",
                       watch_slot, written, len));
      end
      if (written < watch_written) begin
        fail($sformatf("slot %0d: written fell from %0d to %0d", watch_slot, watch_written,
                       written));
      end
      if (watch_complete && !nbr_complete[watch_slot]) begin
        fail($sformatf("slot %0d: complete fell", watch_slot));
      end
      watch_written  = written;
      watch_complete = nbr_complete[watch_slot];
    end
  end

  task automatic watch(input int slot);
    watch_written  = 0;
    watch_complete = 1'b0;
    watch_slot     = slot;
  endtask

  task automatic wait_complete(input int slot);
    for (int guard = 0; guard < 5000 && !nbr_complete[slot]; guard++) step();
    repeat (4) step();
    if (!nbr_complete[slot]) fail($sformatf("slot %0d: fetch incomplete", slot));
  endtask

  task automatic check_fetch_end(input int slot);
    if (int'(nbr_written[slot]) != STEP_BIAS + sectors[slot].len + EDGE_STEPS) begin
      fail($sformatf("slot %0d: written %0d at the end, expected %0d", slot, nbr_written[slot],
                     STEP_BIAS + sectors[slot].len + EDGE_STEPS));
    end
    if (int'(nbr_error_bits[slot]) != expected_error_bits(slot)) begin
      fail($sformatf("slot %0d: %0d error bits, expected %0d", slot, nbr_error_bits[slot],
                     expected_error_bits(slot)));
    end
  endtask

  // Fetch requests are driven from a queue by a clocked process
  typedef struct {
    int                    slot;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
  } fetch_t;

  fetch_t fetch_queue[$];
  int fetches_sent = 0;
  int fetches_done = 0;

  always @(posedge clk) begin
    if (fetch_valid && fetch_ready) begin
      fetches_done++;
      fetch_valid <= 1'b0;
    end
    if ((!fetch_valid || fetch_ready) && fetch_queue.size() > 0) begin
      fetch_t next;
      next = fetch_queue.pop_front();
      fetch_valid <= 1'b1;
      fetch_slot  <= SLOT_W'(next.slot);
      fetch_addr  <= next.addr;
      fetch_len   <= STEP_W'(next.len);
    end
  end

  task automatic send_fetch(input int slot, input logic [AXI_ADDR_W-1:0] addr, input int len);
    fetch_t request;
    request.slot = slot;
    request.addr = addr;
    request.len  = len;
    fetch_queue.push_back(request);
    fetches_sent++;
    while (fetches_done != fetches_sent) step();
  endtask

  task automatic send_start(input int slot);
    send_command_start(slot, sectors[slot].len, 1'b1);
  endtask

  task automatic send_command_start(input int slot, input int len, input bit nbr_enable);
    sector_start                = '0;
    sector_start.slot           = SLOT_W'(slot);
    sector_start.cmd.data_len   = STEP_W'(len);
    sector_start.cmd.nbr_enable = nbr_enable;
    sector_start.edge_bits.pre  = sectors[slot].pre;
    sector_start.edge_bits.post = sectors[slot].post;
    sector_start_valid          = 1'b1;
    step();
    sector_start_valid    = 1'b0;
    sectors[slot].started = 1'b1;
  endtask

  task automatic run_stream(input int slot, input int cycles);
    int top;
    top           = STEP_BIAS + sectors[slot].len + EDGE_STEPS + 16;
    stream_length = cycles;
    stream_start  = 1'b1;
    stream_slot   = SLOT_W'(slot);
    stream_step   = STEP_W'($urandom_range(top));
    step();
    stream_start = 1'b0;
    repeat ($urandom_range(STREAM_LATENCY + cycles + 4)) step();
  endtask

  task automatic wait_lanes_idle();
    lanes_on = 1'b0;
    repeat (4) step();
    for (int guard = 0; guard < 2000; guard++) begin
      bit busy;
      busy = |rd_valid;
      for (int r = 0; r < NUM_REQ; r++) busy |= expected_queue[r].size() != 0;
      if (!busy) return;
      step();
    end
    fail("lane answers did not drain");
  endtask

  function automatic int random_len();
    int len;
    len = 16 * $urandom_range(max_len / 16);
    if ($urandom_range(9) == 0) len = 16 * $urandom_range(8);
    return len;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] random_addr();
    logic [AXI_ADDR_W-1:0] addr;
    addr      = {$urandom, $urandom};
    addr[3:0] = '0;
    if ($urandom_range(3) == 0) addr[11:4] = 8'hFF - 8'($urandom_range(3));
    return addr;
  endfunction

  // One round: fetch every slot, start the sectors, read and stream
  task automatic run_round(input int round);
    $display("TB INFO: round %0d at %0t", round, $time);
    salt = $urandom;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      sectors[slot].active  = 1'b1;
      sectors[slot].fetched = 1'b1;
      sectors[slot].started = 1'b0;
      sectors[slot].addr    = random_addr();
      sectors[slot].len     = random_len();
      sectors[slot].pre     = {$urandom, $urandom};
      sectors[slot].post    = $urandom;
    end
    lanes_on = 1'b1;

    // A fetch that is replaced at once must leave no trace
    send_fetch(round % NUM_SLOTS, random_addr(), 16 * $urandom_range(1, 600));
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      send_fetch(slot, sectors[slot].addr, sectors[slot].len);
      repeat ($urandom_range(20)) step();
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      repeat ($urandom_range(200)) step();
      send_start(slot);
    end

    // Wait for every fetch while the lanes read
    for (int guard = 0; guard < 40000 && nbr_complete != '1; guard++) step();
    step();
    if (nbr_complete != '1) fail($sformatf("fetches incomplete: %b", nbr_complete));
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (int'(nbr_error_bits[slot]) != expected_error_bits(slot)) begin
        fail($sformatf(
             "slot %0d: %0d error bits, expected %0d",
             slot,
             nbr_error_bits[slot],
             expected_error_bits(
                 slot
             )
             ));
      end
      if (int'(nbr_written[slot]) != STEP_BIAS + sectors[slot].len + EDGE_STEPS) begin
        fail($sformatf("slot %0d: written %0d at the end", slot, nbr_written[slot]));
      end
    end

    // Streams over complete fetches, with restarts
    for (int stream = 0; stream < 6; stream++) begin
      run_stream($urandom_range(NUM_SLOTS - 1), $urandom_range(20, 400));
    end
    repeat (STREAM_LATENCY + 400) step();
    stream_length = 0;
    wait_lanes_idle();
  endtask

  // Soft reset in mid-fetch
  task automatic run_drain();
    salt = $urandom;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      sectors[slot].active = 1'b0;
      send_fetch(slot, random_addr(), 16 * $urandom_range(100, 2000));
    end
    repeat ($urandom_range(10, 300)) step();
    drain = 1'b1;
    step();
    for (int guard = 0; guard < 20000 && !drained; guard++) begin
      if (fetch_ready) fail("fetch accepted during drain");
      step();
    end
    if (!drained) fail("drain never finished");
    if (in_flight != 0) fail("drained with bursts in flight");
    clear = 1'b1;
    step();
    clear = 1'b0;
    drain = 1'b0;
    step();
    if (nbr_complete != '0) fail("complete after clear");
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (int'(nbr_written[slot]) != FIRST_KNOWN) fail("written not reset by clear");
      if (nbr_error_bits[slot] != '0) fail("error bits not reset by clear");
    end
    repeat (50) step();
    if (arvalid || in_flight != 0) fail("AXI activity after clear");
  endtask

  function automatic void new_sector(input int slot, input logic [AXI_ADDR_W-1:0] addr,
                                     input int len);
    sectors[slot].active  = 1'b0;
    sectors[slot].fetched = 1'b1;
    sectors[slot].started = 1'b0;
    sectors[slot].addr    = addr;
    sectors[slot].len     = len;
    sectors[slot].pre     = {$urandom, $urandom};
    sectors[slot].post    = $urandom;
  endfunction

  // A sector of reuse_len bits without a fetch takes the slot of a 480-bit
  // sector with one, after its fetch is complete or while it is in flight.
  // Then the slot's next fetch starts over.
  task automatic run_slot_reuse(input bit during_fetch);
    $display("TB INFO: slot reuse by a %0d-bit sector, fetch in flight %0d", reuse_len,
             during_fetch);
    salt = $urandom;
    new_sector(0, random_addr(), 480);
    r_block = during_fetch;
    send_fetch(0, sectors[0].addr, sectors[0].len);
    send_start(0);
    watch(0);
    if (!during_fetch) wait_complete(0);
    repeat (10) step();

    sectors[0].pre  = {$urandom, $urandom};
    sectors[0].post = $urandom;
    send_command_start(0, reuse_len, 1'b0);
    repeat (20) step();
    r_block = 1'b0;
    wait_complete(0);
    repeat (50) step();
    check_fetch_end(0);
    watch_slot = -1;
    checked_cases++;

    new_sector(0, random_addr(), 256);
    send_fetch(0, sectors[0].addr, sectors[0].len);
    send_start(0);
    watch(0);
    wait_complete(0);
    check_fetch_end(0);
    watch_slot = -1;
    checked_cases++;
  endtask

  // AXI_CFG.outstanding drops from 6 to 0 (which acts as 1) at a range of
  // cycles around the AR handshake of a fetch's first burst, with the cache
  // and protection bits changed in the same cycle. The first burst waits for
  // ARREADY for three cycles and the second for ar_wait cycles. Read data is
  // held back until the limit has changed, so the bursts stay in flight.
  task automatic run_limit_lowered();
    localparam int HANDSHAKE = 3;
    for (int offset = -HANDSHAKE; offset <= ar_wait + 3; offset++) begin
      int slot;
      int second;
      logic [AXI_ADDR_W-1:0] addr;
      slot = (offset + HANDSHAKE) % NUM_SLOTS;
      salt = $urandom;
      ctrl.nbr_outstanding = 4'd6;
      ctrl.axi_cache       = 4'($urandom);
      ctrl.axi_prot        = 3'($urandom);
      ar_directed          = 1'b1;
      arready              = 1'b0;
      r_block              = 1'b1;
      max_in_flight        = 0;

      // Bursts of 1, 256 and 1 beats
      addr        = random_addr();
      addr[11:0]  = 12'hFF0;
      new_sector(slot, addr, 258 * 128);
      send_fetch(slot, sectors[slot].addr, sectors[slot].len);
      send_start(slot);
      watch(slot);
      for (int guard = 0; guard < 100 && !arvalid; guard++) step();
      if (!arvalid) fail("first burst not presented");

      second = -1;
      for (int cycle = 0; cycle < HANDSHAKE + ar_wait + 12; cycle++) begin
        if (cycle == HANDSHAKE + offset) begin
          ctrl.nbr_outstanding = 4'd0;
          ctrl.axi_cache       = ~ctrl.axi_cache;
          ctrl.axi_prot        = ~ctrl.axi_prot;
        end
        if (cycle > HANDSHAKE && second < 0 && arvalid) second = cycle;
        arready = (cycle == HANDSHAKE) || (second >= 0 && cycle >= second + ar_wait);
        step();
      end
      arready = 1'b1;
      r_block = 1'b0;
      wait_complete(slot);
      check_fetch_end(slot);
      watch_slot = -1;
      $display("TB INFO: limit lowered at offset %0d: second burst presented at cycle %0d, %0d in flight at most",
               offset, second, max_in_flight);
      checked_cases++;
    end
    ar_directed = 1'b0;
  endtask

  // Error pulses, counted in the cycles the register block would count them
  int error_pulses = 0;
  always @(posedge clk) if (rst_n && ev_nbr_error) error_pulses++;

  // A soft reset's drain rises in cycle 1, and a fetch of three beats has its
  // beats' R handshakes in cycles -6 (OKAY), at (SLVERR) and 4 (SLVERR, last).
  // Only a beat taken before cycle 1 may be written and counted, so the beat
  // at cycle 4 never is.
  task automatic run_drain_error(input int at);
    localparam int BEATS = 3;
    int slot;
    int first_beat;
    int last_beat;
    int written;
    int error_bits;
    int pulses_before;
    int pulses;
    bit kept;
    int beat;
    logic [AXI_ADDR_W-1:0] addr;

    slot       = (at + 8) % NUM_SLOTS;
    first_beat = -6;
    last_beat  = 4;
    kept       = at <= 0;
    salt       = $urandom;
    r_directed = 1'b1;
    rvalid     = 1'b0;
    addr       = random_addr();
    addr[11:0] = 12'h100;
    new_sector(slot, addr, BEATS * 128);
    send_fetch(slot, sectors[slot].addr, sectors[slot].len);
    send_start(slot);
    for (int guard = 0; guard < 100 && bursts.size() == 0; guard++) step();
    if (bursts.size() != 1 || bursts[0].beats != BEATS) fail("fetch not addressed as one burst");
    repeat (4) step();
    pulses_before = error_pulses;

    // Drive each cycle's inputs from cycle -8 on
    beat = 0;
    for (int cycle = -8; cycle <= last_beat + 4; cycle++) begin
      drain  = cycle >= 1;
      rvalid = cycle == first_beat || cycle == at || cycle == last_beat;
      if (rvalid) begin
        logic [AXI_ADDR_W-1:0] beat_addr;
        if (!rready) fail("RREADY low before the drain ends");
        beat_addr = sectors[slot].addr + AXI_ADDR_W'(16 * beat);
        for (int k = 0; k < 16; k++) rdata_axi[8*k+:8] = mem_byte(beat_addr + AXI_ADDR_W'(k));
        rresp = (cycle == first_beat) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
        rlast = cycle == last_beat;
        beat++;
      end
      step();
    end
    rvalid = 1'b0;
    rlast  = 1'b0;

    // Kept beats only, in the progress outputs and the pulse count
    written    = int'(nbr_written[slot]);
    error_bits = int'(nbr_error_bits[slot]);
    pulses     = error_pulses - pulses_before;
    if (written != STEP_BIAS + 128 * (kept ? 2 : 1)) begin
      fail($sformatf("error beat at cycle %0d: written %0d, expected %0d", at, written,
                     STEP_BIAS + 128 * (kept ? 2 : 1)));
    end
    if (error_bits != (kept ? 128 : 0)) begin
      fail($sformatf("error beat at cycle %0d: %0d error bits, expected %0d", at, error_bits,
                     kept ? 128 : 0));
    end
    if (pulses != (kept ? 1 : 0)) begin
      fail($sformatf("error beat at cycle %0d: %0d error pulses, expected %0d", at, pulses,
                     kept ? 1 : 0));
    end
    $display("TB INFO: error beat at cycle %0d: %0d error pulses, written %0d, %0d error bits",
             at, pulses, written, error_bits);

    // Drained once the last beat is in, then cleared
    for (int guard = 0; guard < 20 && !drained; guard++) step();
    if (!drained) fail("drain never finished");
    if (in_flight != 0) fail("drained with bursts in flight");
    clear = 1'b1;
    step();
    clear = 1'b0;
    drain = 1'b0;
    r_directed = 1'b0;
    repeat (4) step();
    if (error_pulses - pulses_before != pulses) fail("error pulse after the drain");
    if (nbr_complete != '0 || nbr_error_bits[slot] != '0) fail("progress not reset by clear");
    checked_cases++;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("reuse_len=%d", reuse_len));
    void'($value$plusargs("ar_wait=%d", ar_wait));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("error_percent=%d", error_percent));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    void'($value$plusargs("request_percent=%d", request_percent));
    void'($value$plusargs("outstanding=%d", outstanding));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("same_bank=%d", same_bank));
    void'($urandom(seed));

    ctrl                 = '0;
    ctrl.axi_cache       = 4'($urandom);
    ctrl.axi_prot        = 3'($urandom);
    ctrl.nbr_outstanding = 4'(outstanding);
    for (int slot = 0; slot < NUM_SLOTS; slot++) sectors[slot] = '{default: 0};

    // Ready outputs stay low in reset
    repeat (4) begin
      step();
      if (fetch_ready || rready || bready || |rd_ready || arvalid) fail("ready or valid in reset");
    end
    rst_n = 1'b1;
    step();

    if (scenario == "reuse_complete") begin
      run_slot_reuse(1'b0);
    end else if (scenario == "reuse_during_fetch") begin
      run_slot_reuse(1'b1);
    end else if (scenario == "limit_lowered") begin
      run_limit_lowered();
    end else if (scenario == "drain_error") begin
      for (int at = -2; at <= 2; at++) run_drain_error(at);
    end else if (scenario != "") begin
      fail({"unknown scenario ", scenario});
    end

    if (scenario != "") begin
      if (checked_cases == 0) fail("nothing was checked");
    end else begin
      for (int round = 0; round < rounds; round++) begin
        run_round(round);
        if (round % 3 == 2) run_drain();
      end

      $display("TB INFO: %0d words and %0d stream cycles checked, %0d bursts in flight at most",
               checked_words, checked_stream, max_in_flight);
      $display("TB INFO: longest wait for a bank %0d cycles", max_wait);
      if (checked_words == 0 || checked_stream == 0) fail("nothing was checked");
    end
    finish_run();
  end

endmodule
