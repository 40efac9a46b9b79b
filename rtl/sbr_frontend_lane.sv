// One reader lane of the front end.
// The ADC word is corrected by a tracked DC offset, scaled by a tracked gain and
// delayed by the zone's integer and fractional delay. The DC and AGC loops are
// blind: the offset follows the mean of the corrected samples and the gain
// drives the mean magnitude towards the zone target.
module sbr_frontend_lane
  import sbr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic [LANES-1:0][ADC_W-1:0] i_adc,
    input  logic                        i_servo_gate,
    input  logic                        i_loop_enable,
    input  logic                        i_hold_rise,
    input  logic                        i_tracking,
    input  logic                        i_preamble_word,
    input  logic [      3:0]            i_dc_shift,
    input  logic [      3:0]            i_agc_shift,
    input  logic [ FE_W-1:0]            i_agc_target,
    input  logic [ FE_W-1:0]            i_agc_pre_target,
    input  logic [      3:0]            i_delay_int,
    input  logic [      3:0]            i_delay_frac,
    output logic [LANES-1:0][ FE_W-1:0] o_sample,
    output logic [LANES-1:0]            o_clip
);

  localparam int U_W = 14;
  localparam int DC_ACC_W = 21;
  localparam int DC_SUM_W = 16;
  localparam int GAIN_ACC_W = 24;
  localparam int GAIN_W = 14;
  localparam int PROD_W = U_W + GAIN_W + 1;
  localparam int V_W = 12;
  localparam int AMP_W = 14;
  localparam int ERR_W = 15;
  localparam int HIST_WORDS = 6;
  localparam int TAPS = 4;
  localparam int COEF_TAP_W = 10;
  localparam int TAP_PROD_W = V_W + COEF_TAP_W;
  localparam int PAIR_W = TAP_PROD_W + 1;
  localparam int SUM_W = TAP_PROD_W + 2;
  localparam int DC_ROLLBACK = 11;
  localparam int GAIN_ROLLBACK = 8;
  localparam logic [GAIN_ACC_W-1:0] GAIN_RESET = GAIN_ACC_W'(1 << 20);
  localparam logic signed [ADC_W-1:0] ADC_MIN = -(2 ** (ADC_W - 1));
  localparam logic signed [ADC_W-1:0] ADC_MAX = 2 ** (ADC_W - 1) - 1;

  typedef logic signed [COEF_TAP_W-1:0] coef_row_t[TAPS];

  // Lagrange taps at a delay of 1 + f/16, 8 fraction bits, each row sums to 256
  function automatic coef_row_t coef_row(input logic [3:0] frac);
    case (frac)
      4'd0:    coef_row = '{10'sd0, 10'sd256, 10'sd0, 10'sd0};
      4'd1:    coef_row = '{-10'sd5, 10'sd247, 10'sd17, -10'sd3};
      4'd2:    coef_row = '{-10'sd9, 10'sd236, 10'sd34, -10'sd5};
      4'd3:    coef_row = '{-10'sd12, 10'sd224, 10'sd52, -10'sd8};
      4'd4:    coef_row = '{-10'sd14, 10'sd210, 10'sd70, -10'sd10};
      4'd5:    coef_row = '{-10'sd16, 10'sd195, 10'sd89, -10'sd12};
      4'd6:    coef_row = '{-10'sd16, 10'sd179, 10'sd107, -10'sd14};
      4'd7:    coef_row = '{-10'sd17, 10'sd162, 10'sd126, -10'sd15};
      4'd8:    coef_row = '{-10'sd16, 10'sd144, 10'sd144, -10'sd16};
      4'd9:    coef_row = '{-10'sd15, 10'sd126, 10'sd162, -10'sd17};
      4'd10:   coef_row = '{-10'sd14, 10'sd107, 10'sd179, -10'sd16};
      4'd11:   coef_row = '{-10'sd12, 10'sd89, 10'sd195, -10'sd16};
      4'd12:   coef_row = '{-10'sd10, 10'sd70, 10'sd210, -10'sd14};
      4'd13:   coef_row = '{-10'sd8, 10'sd52, 10'sd224, -10'sd12};
      4'd14:   coef_row = '{-10'sd5, 10'sd34, 10'sd236, -10'sd9};
      default: coef_row = '{-10'sd3, 10'sd17, 10'sd247, -10'sd5};
    endcase
  endfunction

  logic reset;
  assign reset = !i_rst_n || i_clear;

  // Input register
  logic [LANES-1:0][ADC_W-1:0] adc_r;
  logic [LANES-1:0] clip_r;
  logic [6:1] servo_r;
  logic [6:1] present_r;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      adc_r     <= '0;
      clip_r    <= '0;
      servo_r   <= '0;
      present_r <= '0;
    end else begin
      adc_r     <= i_adc;
      servo_r   <= {servo_r[5:1], i_servo_gate};
      present_r <= {present_r[5:1], 1'b1};
      for (int lane = 0; lane < LANES; lane++) begin
        clip_r[lane] <= ($signed(i_adc[lane]) == ADC_MIN) || ($signed(i_adc[lane]) == ADC_MAX);
      end
    end
  end

  // DC correction
  logic signed [DC_ACC_W-1:0] dc_acc_r;
  logic signed [DC_ACC_W-9:0] dc_offset;
  logic signed [U_W-1:0] corrected_r[LANES];
  logic signed [DC_SUM_W-1:0] dc_sum_r;

  assign dc_offset = $signed(dc_acc_r[DC_ACC_W-1:8]);

  always_ff @(posedge i_clk) begin
    if (reset) begin
      corrected_r <= '{default: '0};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        corrected_r[lane] <= U_W'($signed({adc_r[lane], 5'b0})) - U_W'(dc_offset);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      dc_sum_r <= '0;
    end else begin
      dc_sum_r <= DC_SUM_W'(corrected_r[0]) + DC_SUM_W'(corrected_r[1]) +
                  DC_SUM_W'(corrected_r[2]) + DC_SUM_W'(corrected_r[3]);
    end
  end

  // DC loop update
  // The hold for ADC word a comes in cycle a + 14, after the loop has updated on
  // it in a + 3, so at a rise of the hold the loop goes back to its value of 11
  // cycles earlier and drops the updates made on the held words.
  // The zone's shift arrives late, so the update is computed for every shift
  // and the port only picks one in front of the register. Registering the
  // shift instead would give the first update of a sector the previous zone's
  // shift. The pick is an AND-OR and not a mux, because behind a mux yosys
  // shared the AGC's two adders and put its select back in front of the carry
  // chain.
  localparam int DC_SHIFTS = 16;

  logic signed [DC_SUM_W+7:0] dc_step[DC_SHIFTS];
  logic signed [DC_ACC_W-1:0] dc_candidate[DC_SHIFTS];
  logic signed [DC_ACC_W-1:0] dc_selected;
  logic signed [DC_ACC_W-1:0] dc_history_r[1:DC_ROLLBACK];
  logic signed [DC_ACC_W-1:0] dc_rollback;

  assign dc_rollback = dc_history_r[DC_ROLLBACK];

  always_comb begin
    for (int shift = 0; shift < DC_SHIFTS; shift++) begin
      dc_step[shift] = $signed({dc_sum_r, 8'b0}) >>> shift;
      dc_candidate[shift] =
          saturate_dc((DC_ACC_W + 4)'(dc_acc_r) + (DC_ACC_W + 4)'(dc_step[shift]));
    end
  end

  always_comb begin
    dc_selected = '0;
    for (int shift = 0; shift < DC_SHIFTS; shift++) begin
      dc_selected |= dc_candidate[shift] & {DC_ACC_W{i_dc_shift == 4'(shift)}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      dc_acc_r <= '0;
    end else if (i_hold_rise) begin
      dc_acc_r <= dc_rollback;
    end else if (i_loop_enable && present_r[3] && !servo_r[3]) begin
      dc_acc_r <= dc_selected;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      dc_history_r <= '{default: '0};
    end else begin
      dc_history_r[1] <= dc_acc_r;
      for (int age = 2; age <= DC_ROLLBACK; age++) dc_history_r[age] <= dc_history_r[age-1];
    end
  end

  function automatic logic signed [DC_ACC_W-1:0] saturate_dc(
      input logic signed [DC_ACC_W+3:0] value);
    if (value > (DC_ACC_W + 4)'(2 ** (DC_ACC_W - 1) - 1)) begin
      saturate_dc = DC_ACC_W'(2 ** (DC_ACC_W - 1) - 1);
    end else if (value < -(DC_ACC_W + 4)'(2 ** (DC_ACC_W - 1))) begin
      saturate_dc = DC_ACC_W'(-(2 ** (DC_ACC_W - 1)));
    end else begin
      saturate_dc = DC_ACC_W'(value);
    end
  endfunction

  // Gain multiply
  logic [GAIN_ACC_W-1:0] gain_acc_r;
  logic [GAIN_W-1:0] gain;
  logic signed [PROD_W-1:0] product_r[LANES];
  logic signed [V_W-1:0] scaled[LANES];
  logic signed [V_W-1:0] scaled_r[LANES];

  assign gain = gain_acc_r[GAIN_ACC_W-1:GAIN_ACC_W-GAIN_W];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      product_r <= '{default: '0};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        product_r[lane] <= PROD_W'(corrected_r[lane]) * PROD_W'($signed({1'b0, gain}));
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      scaled[lane] = saturate_v((product_r[lane] + PROD_W'(2048)) >>> 12);
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      scaled_r <= '{default: '0};
    end else begin
      scaled_r <= scaled;
    end
  end

  function automatic logic signed [V_W-1:0] saturate_v(input logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(2 ** (V_W - 1) - 1)) begin
      saturate_v = V_W'(2 ** (V_W - 1) - 1);
    end else if (value < -PROD_W'(2 ** (V_W - 1))) begin
      saturate_v = V_W'(-(2 ** (V_W - 1)));
    end else begin
      saturate_v = V_W'(value);
    end
  endfunction

  // AGC amplitude and error
  logic [AMP_W-1:0] amplitude_r;
  logic signed [ERR_W-1:0] gain_error_r;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      amplitude_r  <= '0;
      gain_error_r <= '0;
    end else begin
      amplitude_r <= magnitude(
          scaled_r[0]
      ) + magnitude(
          scaled_r[1]
      ) + magnitude(
          scaled_r[2]
      ) + magnitude(
          scaled_r[3]
      );
      gain_error_r <= $signed(ERR_W'({i_agc_target, 2'b0}) - ERR_W'(amplitude_r));
    end
  end

  function automatic logic [AMP_W-1:0] magnitude(input logic signed [V_W-1:0] value);
    logic signed [AMP_W-1:0] wide;
    wide      = AMP_W'(value);
    magnitude = $unsigned((wide < 0) ? -wide : wide);
  endfunction

  // Preamble amplitude and error
  // Two neighbouring samples of a 2T tone lie 90 degrees apart, so
  // max(h, 7h/8 + l/2) of their magnitudes tracks the tone's amplitude at any
  // sampling phase, where the sum of magnitudes would swing by 41 %.
  logic [AMP_W-1:0] pre_amplitude_r;
  logic signed [ERR_W-1:0] pre_error_r;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      pre_amplitude_r <= '0;
      pre_error_r     <= '0;
    end else begin
      pre_amplitude_r <= pair_amplitude(
          scaled_r[0], scaled_r[1]
      ) + pair_amplitude(
          scaled_r[2], scaled_r[3]
      );
      pre_error_r <= $signed(ERR_W'({i_agc_pre_target, 1'b0}) - ERR_W'(pre_amplitude_r));
    end
  end

  function automatic logic [AMP_W-1:0] pair_amplitude(input logic signed [V_W-1:0] first,
                                                      input logic signed [V_W-1:0] second);
    logic [AMP_W-1:0] high;
    logic [AMP_W-1:0] low;
    logic [AMP_W-1:0] blend;
    high = magnitude(first);
    low  = magnitude(second);
    if (low > high) begin
      high = magnitude(second);
      low  = magnitude(first);
    end
    blend          = high - (high >> 3) + (low >> 1);
    pair_amplitude = (blend > high) ? blend : high;
  endfunction

  // AGC loop update
  // Before sync the gain moves only on preamble words and holds over the mark
  // and the first data, because neither target fits a mix of the two.
  // On data the shift is raised by DATA_SHIFT_STEP. The mean magnitude of a
  // few hundred data bits differs from reader to reader by several percent, and
  // at the zone shift each reader's gain followed it, which upset the 2-D FIR.
  // Both shifts are registered to keep the zone port off the gain path, so an
  // update uses the shift of the cycle before, like the targets.
  // The tracking select comes late from the sequencer, so both updates are
  // computed and it only picks one in front of the register, as for the DC
  // shift. Registering the select would move every start and end of tracking
  // by a cycle.
  localparam logic [4:0] DATA_SHIFT_STEP = 4;

  logic [4:0] data_shift_r;
  logic [4:0] pre_shift_r;
  logic signed [ERR_W+9:0] data_step;
  logic signed [ERR_W+9:0] pre_step;
  logic [GAIN_ACC_W-1:0] data_gain;
  logic [GAIN_ACC_W-1:0] pre_gain;
  logic [GAIN_ACC_W-1:0] selected_gain;
  logic gain_update;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      data_shift_r <= '0;
      pre_shift_r  <= '0;
    end else begin
      data_shift_r <= {1'b0, i_agc_shift} + DATA_SHIFT_STEP;
      pre_shift_r  <= {1'b0, (i_agc_shift > 4'd2) ? i_agc_shift - 4'd2 : 4'd0};
    end
  end

  assign data_step = $signed({gain_error_r, 10'b0}) >>> data_shift_r;
  assign pre_step = $signed({pre_error_r, 10'b0}) >>> pre_shift_r;
  assign data_gain = clamp_gain($signed({2'b0, gain_acc_r}) + (GAIN_ACC_W + 2)'(data_step));
  assign pre_gain = clamp_gain($signed({2'b0, gain_acc_r}) + (GAIN_ACC_W + 2)'(pre_step));
  assign gain_update = i_loop_enable && present_r[6] && !servo_r[6] &&
                       (i_tracking || i_preamble_word);

  assign selected_gain = (data_gain & {GAIN_ACC_W{i_tracking}}) |
                         (pre_gain & {GAIN_ACC_W{!i_tracking}});

  function automatic logic [GAIN_ACC_W-1:0] clamp_gain(input logic signed [GAIN_ACC_W+1:0] value);
    if (value < 0) begin
      clamp_gain = '0;
    end else if (value > (GAIN_ACC_W + 2)'(2 ** GAIN_ACC_W - 1)) begin
      clamp_gain = '1;
    end else begin
      clamp_gain = $unsigned(GAIN_ACC_W'(value));
    end
  endfunction

  // Rollback at a rise of the hold, as for the DC loop
  logic [GAIN_ACC_W-1:0] gain_history_r[1:GAIN_ROLLBACK];
  logic [GAIN_ACC_W-1:0] gain_rollback;

  assign gain_rollback = gain_history_r[GAIN_ROLLBACK];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      gain_history_r <= '{default: GAIN_RESET};
    end else begin
      gain_history_r[1] <= gain_acc_r;
      for (int age = 2; age <= GAIN_ROLLBACK; age++) begin
        gain_history_r[age] <= gain_history_r[age-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      gain_acc_r <= GAIN_RESET;
    end else if (i_hold_rise) begin
      gain_acc_r <= gain_rollback;
    end else if (gain_update) begin
      gain_acc_r <= selected_gain;
    end
  end

  // Interpolator history, oldest word first
  // The taps are selected from the word still being rounded, so the integer
  // delay mux sits in front of the tap register and not of the multipliers.
  logic signed [V_W-1:0] history_r[HIST_WORDS-2][LANES];
  logic signed [V_W-1:0] window[HIST_WORDS*LANES];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      history_r <= '{default: '{default: '0}};
    end else begin
      for (int word = 0; word < HIST_WORDS - 3; word++) begin
        history_r[word] <= history_r[word+1];
      end
      history_r[HIST_WORDS-3] <= scaled_r;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int word = 0; word < HIST_WORDS - 2; word++) begin
        window[word*LANES+lane] = history_r[word][lane];
      end
      window[(HIST_WORDS-2)*LANES+lane] = scaled_r[lane];
      window[(HIST_WORDS-1)*LANES+lane] = scaled[lane];
    end
  end

  // Tap selection
  logic signed [V_W-1:0] tap_sample_r[LANES][TAPS];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      tap_sample_r <= '{default: '{default: '0}};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          tap_sample_r[lane][tap] <= window[(HIST_WORDS-1)*LANES+lane-int'(i_delay_int)-tap];
        end
      end
    end
  end

  // Tap products
  // The coefficient row is registered with the taps, because the fraction
  // fans out to every multiplier of the lane.
  coef_row_t coef_r;
  logic signed [TAP_PROD_W-1:0] tap_product_r[LANES][TAPS];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      coef_r <= coef_row(4'd0);
    end else begin
      coef_r <= coef_row(i_delay_frac);
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      tap_product_r <= '{default: '{default: '0}};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          tap_product_r[lane][tap] <= TAP_PROD_W'(tap_sample_r[lane][tap]) * TAP_PROD_W'(coef_r[tap]);
        end
      end
    end
  end

  // Pair sums
  logic signed [PAIR_W-1:0] pair_r[LANES][2];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      pair_r <= '{default: '{default: '0}};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        pair_r[lane][0] <= PAIR_W'(tap_product_r[lane][0]) + PAIR_W'(tap_product_r[lane][1]);
        pair_r[lane][1] <= PAIR_W'(tap_product_r[lane][2]) + PAIR_W'(tap_product_r[lane][3]);
      end
    end
  end

  // Round and saturate
  logic signed [SUM_W-1:0] tap_sum[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tap_sum[lane] = (SUM_W'(pair_r[lane][0]) + SUM_W'(pair_r[lane][1]) + SUM_W'(128)) >>> 8;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      o_sample <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (tap_sum[lane] > SUM_W'(2 ** (FE_W - 1) - 1)) begin
          o_sample[lane] <= FE_W'(2 ** (FE_W - 1) - 1);
        end else if (tap_sum[lane] < -SUM_W'(2 ** (FE_W - 1))) begin
          o_sample[lane] <= FE_W'(-(2 ** (FE_W - 1)));
        end else begin
          o_sample[lane] <= $unsigned(FE_W'(tap_sum[lane]));
        end
      end
    end
  end

  // Clip flags follow the word down the pipeline
  logic [LANES-1:0] clip_delay_r[6];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      clip_delay_r <= '{default: '0};
    end else begin
      clip_delay_r[0] <= clip_r;
      for (int stage = 1; stage < 6; stage++) begin
        clip_delay_r[stage] <= clip_delay_r[stage-1];
      end
    end
  end

  assign o_clip = clip_delay_r[5];

`ifndef SYNTHESIS
  // Assertions
  a_dc_rollback :
  assert property (@(posedge i_clk) disable iff (reset) i_hold_rise |=> (dc_acc_r == $past(
      dc_rollback
  )));

  a_gain_rollback :
  assert property (@(posedge i_clk) disable iff (reset) i_hold_rise |=> (gain_acc_r == $past(
      gain_rollback
  )));
`endif

endmodule
