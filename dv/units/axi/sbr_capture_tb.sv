// Unit testbench of sbr_capture: random source words, one triggering sector
// and an AXI write memory. The test checks the records it writes.
module sbr_capture_tb
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
;

  localparam int ACTIVE_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Knobs from plusargs
  int unsigned seed = 1;
  int source = 0;
  int track = 0;
  int start = 0;
  int beats = 32;
  longint addr = 'h1000;
  int lane = 0;
  int sync_at = 100;
  int start_gap = 4;
  int second_sync_at = -1;
  int second_gap = 4;
  longint second_addr = -1;
  int capture_bit = 1;
  int capture_enable = 1;
  int aw_percent = 100;
  int w_percent = 100;
  int b_delay = 2;
  int first_b_at = -1;
  int stall_at = -1;
  int stall_len = 0;
  int error_burst = -1;
  int error_all = 0;
  int drain_at = -1;
  int max_cycles = 20000;
  string outdir = ".";

  // DUT ports
  logic clear = 1'b0;
  logic drain = 1'b0;
  logic drained;
  ctrl_t ctrl;
  capture_cfg_t cfg;
  capture_status_t status;
  seq_t seq;
  logic sector_start_valid;
  sector_start_t sector_start;
  logic [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] adc;
  logic [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] fe;
  logic [NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] eq;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  sbr_capture u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained),
      .i_ctrl              (ctrl),
      .i_cfg               (cfg),
      .o_status            (status),
      .i_seq               (seq),
      .i_sector_start_valid(sector_start_valid),
      .i_sector_start      (sector_start),
      .i_adc_sample        (adc),
      .i_fe_sample         (fe),
      .i_eq_sample         (eq),
      .o_axi_awid          (awid),
      .o_axi_awaddr        (awaddr),
      .o_axi_awlen         (awlen),
      .o_axi_awsize        (awsize),
      .o_axi_awburst       (awburst),
      .o_axi_awlock        (awlock),
      .o_axi_awcache       (awcache),
      .o_axi_awprot        (awprot),
      .o_axi_awvalid       (awvalid),
      .i_axi_awready       (awready),
      .o_axi_wdata         (wdata),
      .o_axi_wstrb         (wstrb),
      .o_axi_wlast         (wlast),
      .o_axi_wvalid        (wvalid),
      .i_axi_wready        (wready),
      .i_axi_bid           (bid),
      .i_axi_bresp         (bresp),
      .i_axi_bvalid        (bvalid),
      .o_axi_bready        (bready)
  );

  longint cycle = 0;
  int errors = 0;
  int stim_file;
  int aw_file;
  int w_file;
  int b_file;

  function automatic void fail(input string text);
    errors++;
    $display("TB ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle == longint'(max_cycles)) begin
      $fatal(1, "TB FAIL watchdog: no verdict after %0d cycles", cycle);
    end
  end

  // Records of what the DUT sampled in each cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      $fdisplay(stim_file, "%0d %0d %0d %0d %0d %h %h %h %0d", cycle, seq.sync_pulse, seq.step,
                sector_start_valid, drain, adc, fe, eq, status.busy);
      if (awvalid && awready) begin
        $fdisplay(aw_file, "%0d %h %0d %0d %0d %0d %0d %0d %0d", cycle, awaddr, awlen, awid,
                  awsize, awburst, awlock, awcache, awprot);
      end
      if (bvalid && bready) $fdisplay(b_file, "%0d %0d", cycle, bresp);
    end
  end

  // Write memory: AW queue, W beats placed at their address, one B per burst
  typedef struct {
    longint              addr;
    int                  len;
    logic [AXI_ID_W-1:0] id;
  } burst_t;

  typedef struct {
    longint              due;
    logic [1:0]          resp;
    logic [AXI_ID_W-1:0] id;
  } response_t;

  burst_t bursts[$];
  response_t responses[$];
  int beat_in_burst = 0;
  int bursts_done = 0;

  function automatic bit stalled(longint at);
    return stall_at >= 0 && at >= longint'(stall_at) && at < longint'(stall_at + stall_len);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr = longint'(awaddr);
        burst.len  = int'(awlen);
        burst.id   = awid;
        bursts.push_back(burst);
      end
      if (wvalid && wready) begin
        longint beat_addr;
        beat_addr = bursts[0].addr + 16 * longint'(beat_in_burst);
        $fdisplay(w_file, "%0d %h %h %h %0d", cycle, beat_addr, wstrb, wdata, wlast);
        if (wlast != (beat_in_burst == bursts[0].len)) begin
          fail($sformatf("WLAST %0d at beat %0d of %0d", wlast, beat_in_burst, bursts[0].len + 1));
        end
        if (beat_in_burst == bursts[0].len) begin
          response_t response;
          response.due  = cycle + longint'(b_delay);
          // The first response can be held so that its handshake falls in a set cycle
          if (bursts_done == 0 && response.due < longint'(first_b_at) - 1) begin
            response.due = longint'(first_b_at) - 1;
          end
          response.resp = (bursts_done == error_burst || error_all != 0) ?
              AXI_RESP_SLVERR : AXI_RESP_OKAY;
          response.id   = bursts[0].id;
          responses.push_back(response);
          bursts_done++;
          beat_in_burst = 0;
          void'(bursts.pop_front());
        end else begin
          beat_in_burst++;
        end
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && responses.size() != 0 && responses[0].due <= cycle) begin
        bvalid <= 1'b1;
        bid    <= responses[0].id;
        bresp  <= responses[0].resp;
        void'(responses.pop_front());
      end
      awready <= $urandom_range(99) < aw_percent;
      wready  <= bursts.size() != 0 && !stalled(cycle + 1) && $urandom_range(99) < w_percent;
    end
  end

  // Random words every cycle
  task automatic draw_words();
    for (int r = 0; r < NUM_READERS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        adc[r][l] = ADC_W'($urandom);
        fe[r][l]  = FE_W'($urandom);
      end
    end
    for (int t = 0; t < NUM_TRACKS; t++) begin
      for (int l = 0; l < LANES; l++) eq[t][l] = EQ_W'($urandom);
    end
  endtask

  initial begin
    longint drained_at = -1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("source=%d", source));
    void'($value$plusargs("track=%d", track));
    void'($value$plusargs("start=%d", start));
    void'($value$plusargs("beats=%d", beats));
    void'($value$plusargs("addr=%h", addr));
    void'($value$plusargs("lane=%d", lane));
    void'($value$plusargs("sync_at=%d", sync_at));
    void'($value$plusargs("start_gap=%d", start_gap));
    void'($value$plusargs("second_sync_at=%d", second_sync_at));
    void'($value$plusargs("second_gap=%d", second_gap));
    void'($value$plusargs("second_addr=%h", second_addr));
    void'($value$plusargs("capture=%d", capture_bit));
    void'($value$plusargs("enable=%d", capture_enable));
    void'($value$plusargs("aw_percent=%d", aw_percent));
    void'($value$plusargs("w_percent=%d", w_percent));
    void'($value$plusargs("b_delay=%d", b_delay));
    void'($value$plusargs("first_b_at=%d", first_b_at));
    void'($value$plusargs("stall_at=%d", stall_at));
    void'($value$plusargs("stall_len=%d", stall_len));
    void'($value$plusargs("error_burst=%d", error_burst));
    void'($value$plusargs("error_all=%d", error_all));
    void'($value$plusargs("drain_at=%d", drain_at));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("outdir=%s", outdir));
    void'($urandom(seed));

    stim_file                = $fopen({outdir, "/stim.txt"}, "w");
    aw_file                  = $fopen({outdir, "/aw.txt"}, "w");
    w_file                   = $fopen({outdir, "/w.txt"}, "w");
    b_file                   = $fopen({outdir, "/b.txt"}, "w");

    ctrl                     = '0;
    ctrl.capture_enable      = capture_enable[0];
    ctrl.capture_addr        = AXI_ADDR_W'(addr);
    ctrl.capture_beats       = 16'(beats);
    ctrl.axi_cache           = 4'hB;
    ctrl.axi_prot            = 3'h2;
    cfg.source               = capture_source_e'(source);
    cfg.track                = 2'(track);
    cfg.start                = STEP_W'(start);
    seq                      = '0;
    sector_start_valid       = 1'b0;
    sector_start             = '0;
    sector_start.cmd.tag     = 8'h5A;
    sector_start.cmd.capture = capture_bit[0];
    sector_start.epoch       = 2'd3;
    draw_words();

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Cycle numbers count rising edges after reset, and the values set
    // after edge n are sampled at edge n + 1.
    forever begin
      longint next;
      @(posedge clk);
      #1;
      next = cycle;
      draw_words();
      seq = '0;
      if (next >= longint'(sync_at) && next < longint'(sync_at + ACTIVE_CYCLES)) begin
        seq.active     = 1'b1;
        seq.sync_pulse = next == longint'(sync_at);
        seq.step       = STEP_W'(135 - lane + 4 * int'(next - longint'(sync_at)));
      end
      sector_start_valid   = next == longint'(sync_at + start_gap);
      sector_start.cmd.tag = 8'h5A;

      // A second capture sector, with its own steps, while the first is busy
      if (second_sync_at >= 0 && next >= longint'(second_sync_at)) begin
        seq.active     = 1'b1;
        seq.sync_pulse = next == longint'(second_sync_at);
        seq.step       = STEP_W'(135 - lane + 4 * int'(next - longint'(second_sync_at)));
      end
      if (second_sync_at >= 0 && next == longint'(second_sync_at + second_gap)) begin
        sector_start_valid   = 1'b1;
        sector_start.cmd.tag = 8'h77;
      end

      // A new capture address, written while the first capture is busy
      if (second_addr >= 0 && next == longint'(sync_at + start_gap + 1)) begin
        ctrl.capture_addr = AXI_ADDR_W'(second_addr);
      end

      if (drain_at >= 0 && next == longint'(drain_at)) drain = 1'b1;
      clear = 1'b0;
      if (drain && drained && drained_at < 0) begin
        drained_at = cycle;
        clear      = 1'b1;
        drain      = 1'b0;
      end
      if (next > longint'(sync_at + 8) && !drain && !clear && !status.busy && bursts.size() == 0 &&
          responses.size() == 0 && !bvalid && cycle > longint'(stall_at + stall_len) &&
          next > longint'(second_sync_at + second_gap + 8)) begin
        break;
      end
    end
    repeat (8) @(posedge clk);
    if (status.busy) fail("capture still busy at the end");
    if (awvalid || wvalid) fail("write channels active at the end");

    $fdisplay(stim_file, "# status %0d %0d %0d %0d %0d %0d %h %0d %0d drained %0d", status.valid,
              status.busy, status.done, status.overrun, status.aborted, status.errors, status.tag,
              status.epoch, status.beats, drained_at);
    $fclose(stim_file);
    $fclose(aw_file);
    $fclose(w_file);
    $fclose(b_file);
    if (errors == 0) $display("TB PASS after %0d cycles", cycle);
    else $display("TB FAIL %0d errors", errors);
    $finish;
  end

endmodule
