// Reader front end, one lane per reader
module sbr_frontend
  import sbr_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_clear,
    input  logic      [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_sample,
    input  logic                                              i_servo_gate,
    input  zone_cfg_t                                         i_zone,
    input  seq_t                                              i_seq,
    input  logic                                              i_hold,
    input  logic      [NUM_READERS-1:0]                       i_reader_failed,
    input  logic      [ NUM_TRACKS-1:0][LANES-1:0]            i_eq_decision,
    input  logic      [ NUM_TRACKS-1:0][LANES-1:0][ EQ_W-1:0] i_eq_error,
    input  logic                                              i_eq_valid,
    output logic      [NUM_READERS-1:0][LANES-1:0][ FE_W-1:0] o_sample,
    output logic      [NUM_READERS-1:0][LANES-1:0]            o_clip,
    output logic                                              o_valid
);

  // The loops are blind, so the equalizer feedback ports stay unconnected
  // inside. Only part of the zone and sequencer state is needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_eq_decision, i_eq_error, i_eq_valid, i_zone, i_seq};
  /* verilator lint_on UNUSEDSIGNAL */

  // Preamble words of the AGC
  // The first loop update of a sector, in the cycle seq.active rises, is on
  // the word holding preamble bits 76 to 79, and every later cycle moves on
  // by one word.
  localparam int FIRST_UPDATE_BIT = 76;
  localparam int ACTIVE_COUNT_W = 10;
  localparam int BIT_W = ACTIVE_COUNT_W + 3;

  logic [ACTIVE_COUNT_W-1:0] active_count_r;
  logic [BIT_W-1:0] word_end;
  logic preamble_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_seq.active) begin
      active_count_r <= '0;
    end else if (active_count_r != '1) begin
      active_count_r <= active_count_r + 1'b1;
    end
  end

  assign word_end      = BIT_W'(FIRST_UPDATE_BIT + 4) + {1'b0, active_count_r, 2'b00};
  assign preamble_word = word_end <= BIT_W'(i_zone.preamble_len);

  // Rise of the loop hold
  logic hold_prev_r;
  logic hold_rise;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_prev_r <= 1'b0;
    end else begin
      hold_prev_r <= i_hold;
    end
  end

  assign hold_rise = i_hold && !hold_prev_r;

  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader
    logic loop_enable;

    assign loop_enable = i_seq.active && !i_hold && !i_reader_failed[reader];

    sbr_frontend_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_clear         (i_clear),
        .i_adc           (i_adc_sample[reader]),
        .i_servo_gate    (i_servo_gate),
        .i_loop_enable   (loop_enable),
        .i_hold_rise     (hold_rise),
        .i_tracking      (i_seq.data),
        .i_preamble_word (preamble_word),
        .i_dc_shift      (i_zone.dc_shift),
        .i_agc_shift     (i_zone.agc_shift),
        .i_agc_target    (i_zone.agc_target),
        .i_agc_pre_target(i_zone.agc_pre_target),
        .i_delay_int     (i_zone.delay_int[reader]),
        .i_delay_frac    (i_zone.delay_frac[reader]),
        .o_sample        (o_sample[reader]),
        .o_clip          (o_clip[reader])
    );
  end

  // Valid follows the servo gate through the lane pipeline
  logic [FE_LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FE_LATENCY-2:0], !i_servo_gate};
    end
  end

  assign o_valid = valid_r[FE_LATENCY-1];

`ifndef SYNTHESIS
  // Assertions
  a_valid_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !o_valid);

  a_count_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_seq.active |=> active_count_r == '0);
`endif

endmodule
