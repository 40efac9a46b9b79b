// Diagnostic capture of sample-path words into memory over AXI4
//
// The selected source (ADC words, front-end words or one track's equalized
// words) is formatted into bytes and sent through a delay line, so that a
// capture can begin a little before the sync mark that triggers it. The
// start record of a sector with capture set arms the unit, the first word at
// or after the programmed start step opens the window, and the words are then
// packed back to back into 128-bit beats until the programmed number of beats
// is reached. The sample path is never stalled: a beat that finds the FIFO
// full ends the capture as an overrun.
module sbr_capture
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_clear,
    input  logic                                                     i_drain,
    output logic                                                     o_drained,
    input  ctrl_t                                                    i_ctrl,
    input  capture_cfg_t                                             i_cfg,
    output capture_status_t                                          o_status,
    // Trigger
    input  seq_t                                                     i_seq,
    input  logic                                                     i_sector_start_valid,
    input  sector_start_t                                            i_sector_start,
    // Sources
    input  logic            [ NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_sample,
    input  logic            [ NUM_READERS-1:0][LANES-1:0][ FE_W-1:0] i_fe_sample,
    input  logic            [  NUM_TRACKS-1:0][LANES-1:0][ EQ_W-1:0] i_eq_sample,
    // AXI4 write channels
    output logic            [    AXI_ID_W-1:0]                       o_axi_awid,
    output logic            [  AXI_ADDR_W-1:0]                       o_axi_awaddr,
    output logic            [             7:0]                       o_axi_awlen,
    output logic            [             2:0]                       o_axi_awsize,
    output logic            [             1:0]                       o_axi_awburst,
    output logic                                                     o_axi_awlock,
    output logic            [             3:0]                       o_axi_awcache,
    output logic            [             2:0]                       o_axi_awprot,
    output logic                                                     o_axi_awvalid,
    input  logic                                                     i_axi_awready,
    output logic            [  AXI_DATA_W-1:0]                       o_axi_wdata,
    output logic            [AXI_DATA_W/8-1:0]                       o_axi_wstrb,
    output logic                                                     o_axi_wlast,
    output logic                                                     o_axi_wvalid,
    input  logic                                                     i_axi_wready,
    input  logic            [    AXI_ID_W-1:0]                       i_axi_bid,
    input  logic            [             1:0]                       i_axi_bresp,
    input  logic                                                     i_axi_bvalid,
    output logic                                                     o_axi_bready
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BYTES_W = $clog2(BEAT_BYTES);
  localparam int LABEL_W = STEP_W + 2;
  localparam int RING_DEPTH = 64;
  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int SYNC_TO_START = 4;
  localparam int SOFT_SYNC_TO_START = 2;
  localparam int WIDE_W = AXI_DATA_W + CAPTURE_WORD_W;
  localparam int EQ_BYTE_W = 16;

  // The ring is read RING_LAG cycles after it is written. A register before
  // the write and the RAM read plus a register after it make up the rest of
  // CAPTURE_DELAY.
  localparam logic [RING_ADDR_W-1:0] RING_LAG = RING_ADDR_W'(CAPTURE_DELAY - 3);

  // Step of lane 0 of the word at the packer, relative to the front-end word
  // of the same cycle
  localparam logic signed [LABEL_W-1:0] LABEL_BASE = LABEL_W'(LANES - LANES * CAPTURE_DELAY);
  localparam logic signed [LABEL_W-1:0] LABEL_ADC = LABEL_W'(LANES * FE_LATENCY);
  localparam logic signed [LABEL_W-1:0] LABEL_EQ = LABEL_W'(-LANES * EQ_LATENCY);
  localparam logic signed [LABEL_W-1:0] LABEL_LAST_LANE = LABEL_W'(LANES - 1);
  localparam logic signed [LABEL_W-1:0] DATA_STEP0 = LABEL_W'(STEP_BIAS);

  localparam logic [BYTES_W:0] ADC_BYTES = (BYTES_W + 1)'(CAPTURE_ADC_BYTES);
  localparam logic [BYTES_W:0] FE_BYTES = (BYTES_W + 1)'(CAPTURE_FE_BYTES);
  localparam logic [BYTES_W:0] EQ_BYTES = (BYTES_W + 1)'(CAPTURE_EQ_BYTES);

  logic live_r;

  // Source words and delay line
  logic [1:0] eq_track;
  logic [CAPTURE_WORD_W-1:0] source_word;
  logic [CAPTURE_WORD_W-1:0] source_word_r;
  logic [RING_ADDR_W-1:0] ring_addr_r;
  logic [RING_ADDR_W-1:0] ring_read_addr_r;
  logic [CAPTURE_WORD_W-1:0] ring_rdata;
  logic [CAPTURE_WORD_W-1:0] word_r;
  logic [BYTES_W:0] word_bytes;
  logic signed [LABEL_W-1:0] label_offset;

  // Step numbering
  logic [STEP_W-1:0] sector_step;
  logic [STEP_W-1:0] sector_step_r;
  logic [STEP_W-1:0] fe_step;
  logic [STEP_W-1:0] fe_step_r;
  logic signed [LABEL_W-1:0] word_label_r;
  logic [SYNC_TO_START-1:0] sync_history_r;

  // Window
  logic arm;
  logic busy_r;
  logic armed_r;
  logic taking_r;
  logic ended_r;
  logic signed [LABEL_W-1:0] target_r;
  logic [15:0] beats_left_r;
  logic start_hit;
  logic take;

  // Packer
  logic [BYTES_W-1:0] fill_r;
  logic [CAPTURE_WORD_W-1:0] held_r;
  logic [WIDE_W-1:0] combined;
  logic [BYTES_W:0] fill_sum;
  logic emit;
  logic beat_valid_r;
  logic beat_push_r;
  logic beat_last_r;
  logic [AXI_DATA_W-1:0] beat_r;
  logic push;
  logic overrun_now;
  logic end_pulse;

  // Writer and status
  logic fifo_full;
  logic fifo_full_nxt;
  logic writer_idle;
  logic bursts_done;
  logic write_error;
  logic beat_written;
  logic finish;
  logic done_r;
  logic overrun_r;
  logic aborted_r;
  logic status_valid_r;
  logic [7:0] errors_r;
  logic [15:0] beats_written_r;
  logic [TAG_W-1:0] tag_r;
  logic [EPOCH_W-1:0] epoch_r;

  // Fields used by other units
  logic unused_inputs;
  assign unused_inputs = ^{i_seq, i_sector_start, i_ctrl};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= 1'b0;
    else live_r <= 1'b1;
  end

  // Source select
  // Track 3 does not exist and selects T2.
  assign eq_track = (i_cfg.track == 2'd3) ? 2'd2 : i_cfg.track;

  always_comb begin
    source_word  = '0;
    word_bytes   = ADC_BYTES;
    label_offset = LABEL_ADC;
    case (i_cfg.source)
      CAPTURE_FE: begin
        source_word  = CAPTURE_WORD_W'(i_fe_sample);
        word_bytes   = FE_BYTES;
        label_offset = '0;
      end
      CAPTURE_EQ: begin
        for (int lane = 0; lane < LANES; lane++) begin
          source_word[EQ_BYTE_W*lane+:EQ_BYTE_W] = {
            {(EQ_BYTE_W - EQ_W) {i_eq_sample[eq_track][lane][EQ_W-1]}}, i_eq_sample[eq_track][lane]
          };
        end
        word_bytes   = EQ_BYTES;
        label_offset = LABEL_EQ;
      end
      default: begin
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            source_word[8*(LANES*reader+lane)+:8] = {
              {(8 - ADC_W) {i_adc_sample[reader][lane][ADC_W-1]}}, i_adc_sample[reader][lane]
            };
          end
        end
      end
    endcase
  end

  // Delay line
  // The read address has its own counter so that the ring's pins come from
  // flops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_addr_r      <= '0;
      ring_read_addr_r <= '0 - RING_LAG;
    end else begin
      ring_addr_r      <= ring_addr_r + 1'b1;
      ring_read_addr_r <= ring_read_addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    source_word_r <= source_word;
    word_r        <= ring_rdata;
  end

  sbr_ram_1r1w #(
      .WIDTH(CAPTURE_WORD_W),
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .i_clk  (i_clk),
      .i_we   (1'b1),
      .i_waddr(ring_addr_r),
      .i_wdata(source_word_r),
      .i_re   (1'b1),
      .i_raddr(ring_read_addr_r),
      .o_rdata(ring_rdata)
  );

  // Step numbering
  // The sequencer's step is valid only inside a sector, so the latest
  // sector's step is taken at every sync pulse and counted on from there.
  // The words are numbered from that count whenever no capture is busy, so a
  // capture armed in the cycle its predecessor ends numbers them from its
  // own sector. A busy capture keeps counting the steps of its own sector.
  assign sector_step = i_seq.sync_pulse ? i_seq.step : sector_step_r;
  assign fe_step     = busy_r ? fe_step_r : sector_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sector_step_r  <= '0;
      fe_step_r      <= '0;
      word_label_r   <= '0;
      sync_history_r <= '0;
    end else begin
      sector_step_r  <= sector_step + STEP_W'(LANES);
      fe_step_r      <= fe_step + STEP_W'(LANES);
      word_label_r   <= $signed({2'b00, fe_step}) + LABEL_BASE + label_offset;
      sync_history_r <= {sync_history_r[SYNC_TO_START-2:0], i_seq.sync_pulse};
    end
  end

  // Arming
  assign arm = live_r && i_sector_start_valid &&
      (sync_history_r[SYNC_TO_START-1] || sync_history_r[SOFT_SYNC_TO_START-1]) &&
      i_sector_start.cmd.capture && i_ctrl.capture_enable && !busy_r && !i_drain;

  assign start_hit = armed_r && (word_label_r + LABEL_LAST_LANE >= target_r);
  assign take = !i_drain && (taking_r || start_hit);

  // Packer
  // Words are laid into the byte stream behind the bytes already held. The
  // bytes of a word above its size are zero, so an OR is enough. Whether a
  // beat finds room is decided when it is packed, from the FIFO's level in
  // the next cycle, so that the push into the FIFO's RAM comes from a flop.
  assign fill_sum = {1'b0, fill_r} + word_bytes;
  assign emit = take && fill_sum[BYTES_W];
  assign combined = (WIDE_W'(word_r) << (8 * fill_r)) | WIDE_W'(held_r);
  assign push = beat_push_r;
  assign overrun_now = beat_valid_r && !beat_push_r;
  assign end_pulse = (push && beat_last_r) || overrun_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r       <= 1'b0;
      armed_r      <= 1'b0;
      taking_r     <= 1'b0;
      ended_r      <= 1'b0;
      fill_r       <= '0;
      held_r       <= '0;
      beat_valid_r <= 1'b0;
      beat_push_r  <= 1'b0;
      beat_last_r  <= 1'b0;
    end else begin
      beat_valid_r <= emit && !overrun_now;
      beat_push_r  <= emit && !overrun_now && !fifo_full_nxt;
      beat_last_r  <= emit && (beats_left_r == 16'd1);
      if (arm) begin
        busy_r   <= i_ctrl.capture_beats != '0;
        armed_r  <= i_ctrl.capture_beats != '0;
        taking_r <= 1'b0;
        ended_r  <= 1'b0;
        fill_r   <= '0;
        held_r   <= '0;
      end else begin
        if (take) begin
          fill_r <= fill_sum[BYTES_W-1:0];
          held_r <= emit ? combined[WIDE_W-1-:CAPTURE_WORD_W] : combined[CAPTURE_WORD_W-1:0];
        end
        if (start_hit) begin
          armed_r  <= 1'b0;
          taking_r <= 1'b1;
        end
        if ((emit && beats_left_r == 16'd1) || overrun_now || i_drain) begin
          armed_r  <= 1'b0;
          taking_r <= 1'b0;
        end
        if (end_pulse) ended_r <= 1'b1;
        if (finish) busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (arm) begin
      target_r <= DATA_STEP0 + $signed({{(LABEL_W - STEP_W) {i_cfg.start[STEP_W-1]}}, i_cfg.start});
      beats_left_r <= i_ctrl.capture_beats;
    end else if (emit) begin
      beats_left_r <= beats_left_r - 1'b1;
    end
    if (emit) beat_r <= combined[AXI_DATA_W-1:0];
  end

  // The capture is over once its last beat has been answered, or once a
  // drain has let every burst already issued finish.
  assign finish = busy_r &&
      ((ended_r && writer_idle && !beat_valid_r) || (i_drain && bursts_done && !beat_valid_r));

  sbr_capture_write u_write (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_drain       (i_drain),
      .i_axi_cache   (i_ctrl.axi_cache),
      .i_axi_prot    (i_ctrl.axi_prot),
      .i_start       (arm),
      .i_addr        (i_ctrl.capture_addr),
      .i_end         (end_pulse),
      .i_beat_valid  (push),
      .i_beat        (beat_r),
      .o_full        (fifo_full),
      .o_full_nxt    (fifo_full_nxt),
      .o_idle        (writer_idle),
      .o_bursts_done (bursts_done),
      .o_error       (write_error),
      .o_beat_written(beat_written),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awlock  (o_axi_awlock),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready)
  );

  // Status of the latest capture, kept through a soft reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_valid_r  <= 1'b0;
      done_r          <= 1'b0;
      overrun_r       <= 1'b0;
      aborted_r       <= 1'b0;
      errors_r        <= '0;
      beats_written_r <= '0;
      tag_r           <= '0;
      epoch_r         <= '0;
    end else if (arm) begin
      status_valid_r  <= 1'b1;
      done_r          <= i_ctrl.capture_beats == '0;
      overrun_r       <= 1'b0;
      aborted_r       <= 1'b0;
      errors_r        <= '0;
      beats_written_r <= '0;
      tag_r           <= i_sector_start.cmd.tag;
      epoch_r         <= i_sector_start.epoch;
    end else begin
      if (finish) done_r <= 1'b1;
      if (overrun_now && busy_r) overrun_r <= 1'b1;
      if (i_drain && busy_r && !done_r && !(ended_r && writer_idle)) aborted_r <= 1'b1;
      if (write_error && !(&errors_r)) errors_r <= errors_r + 1'b1;
      if (beat_written) beats_written_r <= beats_written_r + 1'b1;
    end
  end

  always_comb begin
    o_status         = '0;
    o_status.busy    = busy_r;
    o_status.done    = done_r;
    o_status.overrun = overrun_r;
    o_status.aborted = aborted_r;
    o_status.errors  = errors_r;
    o_status.beats   = beats_written_r;
    o_status.tag     = tag_r;
    o_status.epoch   = epoch_r;
    o_status.valid   = status_valid_r;
  end

  assign o_drained = i_drain && !busy_r;

  // Checks
`ifndef SYNTHESIS
  a_take_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) take |-> busy_r);

  a_push_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) push |-> busy_r);

  a_one_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !(armed_r && taking_r));

  a_beats_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) emit |-> beats_left_r != '0)
  else $error("sbr_capture: beat past the end of the window");

  a_no_arm_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) arm |-> !busy_r);

  a_push_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   beat_push_r == (beat_valid_r && !fifo_full));

  a_ring_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ring_read_addr_r == ring_addr_r - RING_LAG);

  a_drained_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_drained |-> !o_axi_awvalid && !o_axi_wvalid)
  else $error("sbr_capture: drained with a write in progress");
`endif

endmodule
