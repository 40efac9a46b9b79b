// Defect monitor.
// Per-reader detectors flag asperities, clipping, drop-outs and failing readers
// on the front-end words. ADC samples beyond a zone level count as clipped,
// which catches short asperities that the front end's saturation would hide.
// The flags open an erasure span with margins on both sides, delivered to the
// buffer writer in line with the samples it covers, and a hold span for the
// loops that starts at the first flagged step.
module sbr_defect
  import sbr_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_clear,
    input  ctrl_t                                             i_ctrl,
    input  zone_cfg_t                                         i_zone,
    input  seq_t                                              i_seq,
    input  logic      [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_sample,
    input  logic      [NUM_READERS-1:0][LANES-1:0][ FE_W-1:0] i_fe_sample,
    input  logic      [NUM_READERS-1:0][LANES-1:0]            i_fe_clip,
    input  logic                                              i_fe_valid,
    output logic                                              o_loop_hold,
    output logic      [      LANES-1:0]                       o_erase,
    output logic      [NUM_READERS-1:0]                       o_reader_failed,
    output logic                                              o_fallback,
    output logic                                              o_defect_event,
    output logic                                              o_ev_reader_fail
);

  // Erasure flags meet the buffer writer 15 cycles after the equalizer output,
  // which runs EQ_LATENCY behind the front end. The span logic itself takes
  // SPAN_LATENCY cycles and the rest is a plain delay.
  localparam int WRITE_STAGE = 15;
  localparam int ERASE_LATENCY = EQ_LATENCY + WRITE_STAGE;
  localparam int SPAN_LATENCY = 23;
  localparam int ERASE_DELAY = ERASE_LATENCY - SPAN_LATENCY;
  localparam int PRE_MAX = 63;
  localparam int LOOKAHEAD_WORDS = (PRE_MAX + LANES) / LANES;
  localparam int LOOKAHEAD_BITS = (LOOKAHEAD_WORDS + 1) * LANES;
  localparam int SPAN_W = 9;

  if (ERASE_DELAY < 1) begin : g_delay_check
    $error("erasure delay shorter than the span pipeline");
  end

  // Only a few fields of the control, zone and sequencer structs are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_ctrl, i_zone, i_seq};
  /* verilator lint_on UNUSEDSIGNAL */

  // Zone fields, registered because they come from a wide mux in the sequencer
  logic [11:0] ta_threshold_r;
  logic [5:0] ta_adc_threshold_r;
  logic [FE_W-1:0] dropout_threshold_r;
  logic [7:0] dropout_len_r;
  logic [15:0] fail_len_r;
  logic [5:0] pre_margin_r;
  logic [SPAN_W-1:0] post_margin_r;
  logic [SPAN_W-1:0] span_length_r;
  logic [5:0] pre_margin;

  assign pre_margin = (i_zone.erase_pre > 8'(unsigned'(PRE_MAX))) ? 6'(unsigned'(PRE_MAX)) :
                      i_zone.erase_pre[5:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_threshold_r      <= '0;
      ta_adc_threshold_r  <= '0;
      dropout_threshold_r <= '0;
      dropout_len_r       <= '0;
      fail_len_r          <= '0;
      pre_margin_r        <= '0;
      post_margin_r       <= '0;
      span_length_r       <= '0;
    end else begin
      ta_threshold_r      <= i_zone.ta_threshold;
      ta_adc_threshold_r  <= i_zone.ta_adc_threshold;
      dropout_threshold_r <= i_zone.dropout_threshold;
      dropout_len_r       <= i_zone.dropout_len;
      fail_len_r          <= i_zone.fail_len;
      pre_margin_r        <= pre_margin;
      post_margin_r       <= SPAN_W'(i_zone.erase_post);
      span_length_r       <= SPAN_W'(pre_margin) + SPAN_W'(i_zone.erase_post);
    end
  end

  // ADC level flags, delayed to the front-end word of the same samples
  logic [NUM_READERS-1:0][LANES-1:0] adc_level;
  logic [NUM_READERS-1:0][LANES-1:0] adc_level_r[FE_LATENCY];
  logic signed [ADC_W:0] adc_limit;

  assign adc_limit = $signed({2'b00, ta_adc_threshold_r});

  always_comb begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [ADC_W:0] code;
        code = (ADC_W + 1)'($signed(i_adc_sample[reader][lane]));
        adc_level[reader][lane] = (ta_adc_threshold_r != '0) &&
                                  ((code >= adc_limit) || (code <= -adc_limit));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      adc_level_r <= '{default: '0};
    end else begin
      adc_level_r[0] <= adc_level;
      for (int stage = 1; stage < FE_LATENCY; stage++) begin
        adc_level_r[stage] <= adc_level_r[stage-1];
      end
    end
  end

  // Reader detectors
  logic [NUM_READERS-1:0][LANES-1:0] reader_event;
  logic [NUM_READERS-1:0][LANES-1:0] reader_fail_step;
  logic [NUM_READERS-1:0] failed;
  logic [NUM_READERS-1:0] failed_r;

  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader
    sbr_defect_reader u_reader (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_clear            (i_clear),
        .i_sample           (i_fe_sample[reader]),
        .i_clip             (i_fe_clip[reader] | adc_level_r[FE_LATENCY-1][reader]),
        .i_valid            (i_fe_valid),
        .i_active           (i_seq.active),
        .i_fail_clear       (i_ctrl.reader_fail_clear[reader]),
        .i_ta_threshold     (ta_threshold_r),
        .i_dropout_threshold(dropout_threshold_r),
        .i_dropout_len      (dropout_len_r),
        .i_fail_len         (fail_len_r),
        .o_event            (reader_event[reader]),
        .o_fail_step        (reader_fail_step[reader]),
        .o_failed           (failed[reader])
    );
  end

  // Failure reporting
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= '0;
    end else begin
      failed_r <= failed;
    end
  end

  assign o_reader_failed  = failed;
  assign o_fallback       = |(failed & ~failed_r);
  assign o_ev_reader_fail = o_fallback;

  // Step events
  logic [LANES-1:0] step_event;

  always_comb begin
    step_event = '0;
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      step_event = step_event | reader_event[reader] | reader_fail_step[reader];
    end
  end

  // Loop hold
  logic [LANES-1:0] hold_span;

  sbr_defect_span #(
      .LENGTH_W  (SPAN_W),
      .MAX_LENGTH(255)
  ) u_hold_span (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_flag  (step_event),
      .i_length(post_margin_r),
      .o_span  (hold_span)
  );

  assign o_loop_hold = |hold_span;

  // Pre-margin look-ahead: the oldest word of the history is the one being erased
  logic [LOOKAHEAD_BITS-LANES-1:0] lookahead_r;
  logic [LOOKAHEAD_BITS-1:0] lookahead;
  logic [LANES-1:0] shifted_event;

  assign lookahead = {step_event, lookahead_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lookahead_r <= '0;
    end else begin
      lookahead_r <= lookahead[LOOKAHEAD_BITS-1:LANES];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      shifted_event[lane] = lookahead[lane+int'(pre_margin_r)];
    end
  end

  // Erasure span
  logic [LANES-1:0] erase_span;
  logic last_erase_r;
  logic [LANES-1:0] span_start;

  sbr_defect_span #(
      .LENGTH_W  (SPAN_W),
      .MAX_LENGTH(PRE_MAX + 255)
  ) u_erase_span (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_flag  (shifted_event),
      .i_length(span_length_r),
      .o_span  (erase_span)
  );

  // Words presented before a reset or clear never show a span, even one that a
  // later event reaches back to with its pre-margin.
  logic [SPAN_LATENCY-1:0] present_r;
  logic [LANES-1:0] kept_span;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      present_r    <= '0;
      last_erase_r <= 1'b0;
    end else begin
      present_r    <= {present_r[SPAN_LATENCY-2:0], 1'b1};
      last_erase_r <= kept_span[LANES-1];
    end
  end

  assign kept_span  = present_r[SPAN_LATENCY-1] ? erase_span : '0;
  assign span_start = kept_span & ~{kept_span[LANES-2:0], last_erase_r};

  // Alignment with the buffer writer
  logic [LANES:0] erase_delay_r[ERASE_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      erase_delay_r <= '{default: '0};
    end else begin
      erase_delay_r[0] <= {|span_start, kept_span};
      for (int stage = 1; stage < ERASE_DELAY; stage++) begin
        erase_delay_r[stage] <= erase_delay_r[stage-1];
      end
    end
  end

  assign o_erase        = erase_delay_r[ERASE_DELAY-1][LANES-1:0];
  assign o_defect_event = erase_delay_r[ERASE_DELAY-1][LANES];

`ifndef SYNTHESIS
  // Assertions
  a_fallback_with_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fallback |-> (o_reader_failed != '0));

  a_failure_only_with_fallback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((o_reader_failed & ~$past(
      o_reader_failed
  )) != '0) |-> o_fallback);

  a_event_inside_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_defect_event |-> (o_erase != '0));
`endif

endmodule
