// Timing recovery loop.
// A Mueller-Muller detector on T0's equalized samples or errors and the ideal
// values rebuilt from its decisions drives a proportional phase path and an
// integral frequency path, both sent to the AFE as codes. Each sector starts
// with a zero-phase start on the preamble and a settle period before tracking,
// and a first sector after reset or clear that is read without K also loads a
// frequency estimate taken on its preamble. A filtered phase error that stays
// too large raises loss of lock.
module sbr_timing
  import sbr_pkg::*;
  import sbr_equalizer_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // The zone and the sequencer state carry fields for every sample-path unit,
    // and only T0 of the equalizer outputs drives the loop.
    input  zone_cfg_t                                        i_zone,
    input  seq_t                                             i_seq,
    input  logic                                             i_hold,
    input  logic                                             i_servo_gate,
    input  logic      [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] i_fe_sample,
    input  logic                                             i_fe_valid,
    input  logic      [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] i_eq_sample,
    input  logic      [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] i_eq_error,
    input  logic      [ NUM_TRACKS-1:0][LANES-1:0]           i_eq_decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             i_eq_valid,
    output logic      [    PHASE_W-1:0]                      o_afe_phase,
    output logic      [     FREQ_W-1:0]                      o_afe_freq,
    output logic                                             o_lock_lost
);

  localparam int AFE_LATENCY = 2;
  localparam int LOOP_LATENCY = AFE_LATENCY + FE_LATENCY + EQ_LATENCY;
  localparam int SERVO_DELAY = FE_LATENCY + EQ_LATENCY;
  localparam int HOLD_DELAY = EQ_LATENCY - HOLD_LATENCY;
  localparam int IDEAL_W = 12;
  localparam int MM_PRODUCT_W = EQ_W + IDEAL_W;
  localparam int MM_SUM_W = 22;
  localparam int PE_W = 16;
  localparam int PE_SHIFT = 6;
  localparam int PHASE_FRAC = 6;
  localparam int PA_W = PHASE_W + PHASE_FRAC;
  localparam int FREQ_FRAC = 8;
  localparam int INTEGRAL_SHIFT = 4;
  localparam int INTEGRAL_W = PE_W + INTEGRAL_SHIFT + 1;
  localparam int FA_W = FREQ_W + FREQ_FRAC;
  localparam int STEP_LIMIT = 1023;
  localparam int SHIFT_W = 5;
  localparam logic [SHIFT_W-1:0] NO_K_KP_STEP = 1;
  localparam logic [SHIFT_W-1:0] NO_K_KI_STEP = 2;
  localparam int RESIDUAL_W = IDEAL_W + 1;
  localparam logic signed [RESIDUAL_W-1:0] NO_K_RESIDUAL_LIMIT = 48;
  localparam int SETTLE_W = 6;
  localparam int FINE_W = 14;
  localparam int ESTIMATE_SHIFT = 5;
  localparam int PATTERNS = 32;
  localparam logic [SETTLE_W-1:0] SETTLE_START = SETTLE_W'(LOOP_LATENCY - 1);
  localparam logic signed [IDEAL_W-1:0] ONE_LEVEL = IDEAL_W'(1 << TAP_FRAC);
  localparam logic signed [FA_W-1:0] FA_MAX = $signed({1'b0, {(FA_W - 1) {1'b1}}});
  localparam logic signed [FA_W-1:0] FA_MIN = $signed({1'b1, {(FA_W - 1) {1'b0}}});

  typedef enum logic [1:0] {
    LOOP_IDLE,
    LOOP_SETTLE,
    LOOP_TRACK
  } loop_state_e;

  // Flags lined up with the equalized word
  logic [ HOLD_DELAY-1:0] hold_delay_r;
  logic [ EQ_LATENCY-1:0] active_delay_r;
  logic [ EQ_LATENCY-1:0] no_k_delay_r;
  logic [ EQ_LATENCY-1:0] with_k_delay_r;
  logic [SERVO_DELAY-1:0] servo_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_delay_r   <= '0;
      active_delay_r <= '0;
      no_k_delay_r   <= '0;
      with_k_delay_r <= '0;
      servo_delay_r  <= '0;
    end else begin
      hold_delay_r   <= {hold_delay_r[HOLD_DELAY-2:0], i_hold};
      active_delay_r <= {active_delay_r[EQ_LATENCY-2:0], i_seq.active};
      no_k_delay_r   <= {no_k_delay_r[EQ_LATENCY-2:0], i_seq.data && !i_seq.nbr_use};
      with_k_delay_r <= {with_k_delay_r[EQ_LATENCY-2:0], i_seq.data && i_seq.nbr_use};
      servo_delay_r  <= {servo_delay_r[SERVO_DELAY-2:0], i_servo_gate};
    end
  end

  // Zero-phase start and loop state
  loop_state_e                state_r;
  logic                       preamble_prev_r;
  logic                       trigger;
  logic        [ PHASE_W-1:0] jump;
  logic        [SETTLE_W-1:0] settle_r;
  logic                       tracking;

  assign trigger  = i_seq.active && i_seq.preamble && !preamble_prev_r;
  assign tracking = state_r == LOOP_TRACK;

  logic [FINE_W-1:0] angle;
  logic [FINE_W-1:0] early_angle;

  sbr_timing_zps #(
      .FINE_W(FINE_W)
  ) u_zps (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_fe_sample  (i_fe_sample),
      .i_fe_valid   (i_fe_valid),
      .o_jump       (jump),
      .o_angle      (angle),
      .o_early_angle(early_angle)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r         <= LOOP_IDLE;
      preamble_prev_r <= 1'b0;
      settle_r        <= '0;
    end else begin
      preamble_prev_r <= i_seq.preamble;
      if (!i_seq.active) begin
        state_r <= LOOP_IDLE;
      end else if (trigger) begin
        state_r  <= LOOP_SETTLE;
        settle_r <= SETTLE_START;
      end else if (state_r == LOOP_SETTLE) begin
        if (settle_r == '0) begin
          state_r <= LOOP_TRACK;
        end else begin
          settle_r <= settle_r - 1'b1;
        end
      end
    end
  end

  // Preamble frequency estimate
  // The first sector after reset or clear has no frequency yet, and a sector read
  // without K cannot take up an offset at its lower gains. So the phase of the
  // preamble words of cycles y + 1 to y + 8 is compared with that of the words 32
  // earlier, and the difference goes into FA when the data of the first sector
  // starts without K. A sector with K acquires on its own, and the estimate is
  // too noisy on a noisy preamble to be worth its risk there.
  logic                     start_r;
  logic                     data_prev_r;
  logic                     acquired_r;
  logic                     ready_r;
  logic        [FINE_W-1:0] first_angle_r;
  logic signed [FINE_W-1:0] estimate_r;
  logic signed [FINE_W-1:0] held_r;
  logic                     data_start;
  logic                     preset;
  logic                     estimate_fits;

  // An estimate of a quarter bit or more over 32 words is not a preamble.
  assign estimate_fits = estimate_r[FINE_W-1] == estimate_r[FINE_W-2];
  assign data_start    = i_seq.data && !data_prev_r;
  assign preset        = data_start && !i_seq.nbr_use && tracking && ready_r && !acquired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      start_r       <= 1'b0;
      data_prev_r   <= 1'b0;
      acquired_r    <= 1'b0;
      ready_r       <= 1'b0;
      first_angle_r <= '0;
      estimate_r    <= '0;
      held_r        <= '0;
    end else begin
      start_r     <= i_seq.active && !trigger && state_r == LOOP_SETTLE && settle_r == '0;
      data_prev_r <= i_seq.data;
      if (trigger) begin
        first_angle_r <= early_angle;
      end
      estimate_r <= $signed(first_angle_r - angle);
      if (data_start) begin
        acquired_r <= 1'b1;
        ready_r    <= 1'b0;
      end else if (start_r && !acquired_r) begin
        ready_r <= estimate_fits;
        held_r  <= estimate_r;
      end
    end
  end

  // Ideal values of T0 from its decisions and own taps
  logic signed [IDEAL_W-1:0] ideal_table_r[PATTERNS];

  always_ff @(posedge i_clk) begin
    logic signed [IDEAL_W-1:0] value;
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      if (!i_rst_n || i_clear) begin
        ideal_table_r[pattern] <= '0;
      end else begin
        value = pattern[OWN_TAPS] ? ONE_LEVEL : -ONE_LEVEL;
        for (int tap = 0; tap < OWN_TAPS; tap++) begin
          if (pattern[OWN_TAPS-1-tap]) begin
            value += IDEAL_W'($signed(i_zone.target_own[0][tap]));
          end else begin
            value -= IDEAL_W'($signed(i_zone.target_own[0][tap]));
          end
        end
        ideal_table_r[pattern] <= value;
      end
    end
  end

  // Detector pipeline
  // Data words read with K take the error rather than the sample, because the
  // sample also carries K's ITI, which the ideal values leave out. It adds no
  // bias but most of the detector noise, and on noiseless 4 KB sectors the
  // phase wandered by a quarter bit. Every other word keeps the sample. Without
  // K the error holds the same ITI, and with the error on every word two
  // sectors read without K drifted further in the model's closed loop.
  logic                           with_k;
  logic        [LANES+OWN_TAPS:0] bits;
  logic        [      OWN_TAPS:0] history_r;
  logic signed [        EQ_W-1:0] sample_prev_r;
  logic signed [        EQ_W-1:0] error_prev_r;
  logic signed [        EQ_W-1:0] value_r       [LANES+1];
  logic signed [     IDEAL_W-1:0] ideal_r       [LANES+1];
  logic signed [MM_PRODUCT_W-1:0] late_r        [  LANES];
  logic signed [MM_PRODUCT_W-1:0] early_r       [  LANES];
  logic signed [    MM_SUM_W-1:0] pair_r        [  LANES];
  logic        [         LANES:0] trusted_r;
  logic signed [        PE_W-1:0] pe_r;
  logic signed [        PA_W-1:0] step_r;
  logic signed [  INTEGRAL_W-1:0] integral_r;
  logic        [             5:1] update_r;
  logic        [             3:1] no_k_r;
  logic        [     SHIFT_W-1:0] kp_shift_r;
  logic        [     SHIFT_W-1:0] ki_shift_r;
  logic signed [        PA_W-1:0] step_nxt;
  logic signed [  INTEGRAL_W-1:0] integral_nxt;
  logic                           update;
  logic        [         LANES:0] trusted;

  assign update = i_eq_valid && tracking && !hold_delay_r[HOLD_DELAY-1] &&
      !servo_delay_r[SERVO_DELAY-1] && active_delay_r[EQ_LATENCY-1];
  assign bits = {i_eq_decision[0], history_r};
  assign with_k = with_k_delay_r[EQ_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      history_r     <= '0;
      sample_prev_r <= '0;
      error_prev_r  <= '0;
      for (int lane = 0; lane <= LANES; lane++) begin
        value_r[lane] <= '0;
        ideal_r[lane] <= '0;
      end
    end else begin
      if (i_eq_valid) begin
        history_r     <= {i_eq_decision[0], history_r[OWN_TAPS]};
        sample_prev_r <= $signed(i_eq_sample[0][LANES-1]);
        error_prev_r  <= $signed(i_eq_error[0][LANES-1]);
      end
      value_r[0] <= with_k ? error_prev_r : sample_prev_r;
      ideal_r[0] <= ideal_table_r[bits[OWN_TAPS:0]];
      for (int lane = 0; lane < LANES; lane++) begin
        value_r[lane+1] <= with_k ? $signed(i_eq_error[0][lane]) : $signed(i_eq_sample[0][lane]);
        ideal_r[lane+1] <= ideal_table_r[bits[lane+1+:OWN_TAPS+1]];
      end
    end
  end

  // A lane whose sample lies more than three quarters of a level from its ideal
  // value is not trusted on a data word read without K, because there the gap
  // almost always comes from a wrong decision and wrong decisions bias pe.
  always_comb begin
    logic signed [RESIDUAL_W-1:0] residual;
    for (int lane = 0; lane <= LANES; lane++) begin
      residual = (RESIDUAL_W'(value_r[lane]) <<< 1) - RESIDUAL_W'(ideal_r[lane]);
      trusted[lane] = !no_k_r[1] ||
          (residual <= NO_K_RESIDUAL_LIMIT && residual >= -NO_K_RESIDUAL_LIMIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int lane = 0; lane < LANES; lane++) begin
        late_r[lane]  <= '0;
        early_r[lane] <= '0;
        pair_r[lane]  <= '0;
      end
      trusted_r  <= '1;
      pe_r       <= '0;
      step_r     <= '0;
      integral_r <= '0;
      update_r   <= '0;
      no_k_r     <= '0;
      kp_shift_r <= '0;
      ki_shift_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        late_r[lane] <= MM_PRODUCT_W'(value_r[lane+1]) * MM_PRODUCT_W'(ideal_r[lane]);
        early_r[lane] <= MM_PRODUCT_W'(value_r[lane]) * MM_PRODUCT_W'(ideal_r[lane+1]);
        pair_r[lane]  <= (trusted_r[lane] && trusted_r[lane+1]) ?
            MM_SUM_W'(late_r[lane]) - MM_SUM_W'(early_r[lane]) : '0;
      end
      trusted_r <= trusted;
      pe_r       <= PE_W'((pair_r[0] + pair_r[1] + pair_r[2] + pair_r[3] +
                           MM_SUM_W'(1 << (PE_SHIFT - 1))) >>> PE_SHIFT);
      step_r <= step_nxt;
      integral_r <= integral_nxt;
      update_r <= {update_r[4:1], update};
      no_k_r <= {no_k_r[2:1], no_k_delay_r[EQ_LATENCY-1]};
      kp_shift_r <= SHIFT_W'(i_zone.timing_kp_shift) + (no_k_r[3] ? NO_K_KP_STEP : '0);
      ki_shift_r <= SHIFT_W'(i_zone.timing_ki_shift) + (no_k_r[3] ? NO_K_KI_STEP : '0);
    end
  end

  // Gains
  // Words of a sector read without K use half the loop bandwidth, because T0's
  // decisions then carry K's ITI. The shifts are registered next to pe so that
  // their add stays off the shifter's path, which is safe because the zone does
  // not change while the loop tracks.
  logic [SHIFT_W-1:0] kp_shift;
  logic [SHIFT_W-1:0] ki_shift;

  assign kp_shift = kp_shift_r;
  assign ki_shift = ki_shift_r;

  always_comb begin
    logic signed [PE_W+1:0] pe_wide;
    logic signed [PE_W+1:0] scaled;
    logic signed [INTEGRAL_W-1:0] pe_fine;
    pe_wide = (PE_W + 2)'(pe_r);
    if (kp_shift == '0) begin
      scaled = pe_wide;
    end else begin
      scaled = (pe_wide + ((PE_W + 2)'(1) <<< (kp_shift - SHIFT_W'(1)))) >>> kp_shift;
    end
    if (scaled > (PE_W + 2)'(STEP_LIMIT)) begin
      step_nxt = PA_W'(STEP_LIMIT);
    end else if (scaled < -(PE_W + 2)'(STEP_LIMIT)) begin
      step_nxt = -PA_W'(STEP_LIMIT);
    end else begin
      step_nxt = PA_W'(scaled);
    end
    pe_fine = INTEGRAL_W'(pe_r) <<< INTEGRAL_SHIFT;
    if (ki_shift == '0) begin
      integral_nxt = pe_fine;
    end else begin
      integral_nxt = (pe_fine + (INTEGRAL_W'(1) <<< (ki_shift - SHIFT_W'(1)))) >>> ki_shift;
    end
  end

  // Accumulators
  logic        [      PA_W-1:0] phase_acc_r;
  logic        [      PA_W-1:0] jump_step;
  logic        [      PA_W-1:0] track_step;
  logic                         track_update;
  logic                         freq_update;
  logic signed [      FA_W-1:0] freq_acc_r;
  logic signed [INTEGRAL_W-1:0] freq_step;
  logic signed [  INTEGRAL_W:0] freq_sum;

  // A trigger while tracking keeps the update that is due in the same cycle. An
  // estimate loaded in a cycle with a tracking update takes the place of the
  // update's integral step, so FA needs no three-input add.
  assign track_update = update_r[5] && tracking;
  assign jump_step    = trigger ? {jump, {PHASE_FRAC{1'b0}}} : '0;
  assign track_step   = track_update ? $unsigned(step_r) : '0;
  assign freq_update  = track_update || preset;
  assign freq_step    = preset ? (INTEGRAL_W'(held_r) <<< ESTIMATE_SHIFT) : integral_r;
  assign freq_sum     = (INTEGRAL_W + 1)'(freq_acc_r) + (INTEGRAL_W + 1)'(freq_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_acc_r <= '0;
      freq_acc_r  <= '0;
    end else begin
      phase_acc_r <= phase_acc_r + jump_step + track_step;
      if (freq_update) begin
        if (freq_sum > (INTEGRAL_W + 1)'(FA_MAX)) begin
          freq_acc_r <= FA_MAX;
        end else if (freq_sum < (INTEGRAL_W + 1)'(FA_MIN)) begin
          freq_acc_r <= FA_MIN;
        end else begin
          freq_acc_r <= FA_W'(freq_sum);
        end
      end
    end
  end

  assign o_afe_phase = phase_acc_r[PA_W-1-:PHASE_W];
  assign o_afe_freq  = $unsigned(freq_acc_r[FA_W-1-:FREQ_W]);

  // Loss of lock
  logic signed [PE_W-1:0] filtered_r;
  logic        [     7:0] count_r;
  logic                   counted_r;
  logic                   lost_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // After the shift by four the top bit only repeats the sign.
  logic signed [  PE_W:0] filter_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PE_W-1:0] filter_next;
  logic        [PE_W-1:0] magnitude;

  assign filter_step = ((PE_W + 1)'(pe_r) - (PE_W + 1)'(filtered_r)) >>> 4;
  assign filter_next = filtered_r + $signed(filter_step[PE_W-1:0]);
  assign magnitude   = filtered_r < 0 ? $unsigned(-filtered_r) : $unsigned(filtered_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      filtered_r <= '0;
      count_r    <= '0;
      counted_r  <= 1'b0;
      lost_r     <= 1'b0;
    end else if (!tracking) begin
      filtered_r <= '0;
      count_r    <= '0;
      counted_r  <= 1'b0;
      lost_r     <= 1'b0;
    end else begin
      counted_r <= 1'b0;
      if (update_r[4]) begin
        filtered_r <= filter_next;
        counted_r  <= 1'b1;
      end
      if (counted_r) begin
        if (magnitude > PE_W'(i_zone.lol_threshold)) begin
          count_r <= (count_r == 8'hff) ? count_r : count_r + 8'd1;
        end else begin
          count_r <= '0;
        end
      end
      if (i_zone.lol_count != '0 && count_r >= i_zone.lol_count) begin
        lost_r <= 1'b1;
      end
    end
  end

  assign o_lock_lost = lost_r && tracking;

`ifndef SYNTHESIS
  // Assertions
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (step_r <= PA_W'(STEP_LIMIT)) && (step_r >= -PA_W'(STEP_LIMIT)));

  a_no_update_unless_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (!tracking && !trigger) |=> $stable(
      phase_acc_r
  ));

  a_freq_only_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !tracking |=> $stable(
      freq_acc_r
  ));

  a_trust_only_without_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !no_k_r[2] |-> &trusted_r);

  a_preset_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) acquired_r |-> !preset);

  a_lost_in_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_lock_lost |-> tracking);

  a_settle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) settle_r <= SETTLE_START);

`endif


endmodule
