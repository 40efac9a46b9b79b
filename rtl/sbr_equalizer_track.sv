// One track lane of the 2-D equalizer.
// A three-reader FIR feeds a slicer with decision feedback over the track's own
// taps and the ITI of the track below, then the error against the target drives
// LMS on the coefficients and the variance and MSE estimates. TRACK shifts the
// slicer two cycles per track so that it can use the registered decisions of the
// track below, and the outputs are realigned to a common latency.
module sbr_equalizer_track
  import sbr_pkg::*;
  import sbr_equalizer_pkg::*;
#(
    parameter int TRACK = 0
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_clear,
    input  logic        [NUM_READERS-1:0][     3*LANES-1:0][  FE_W-1:0] i_window,
    input  word_flags_t                                                 i_flags,
    input  logic                                                        i_hold,
    input  logic                                                        i_load,
    input  logic                                                        i_start,
    input  logic        [NUM_READERS-1:0][MAX_FIR_TAPS-1:0][COEF_W-1:0] i_seed,
    input  logic        [   OWN_TAPS-1:0][       TAP_W-1:0]             i_target_own,
    input  logic        [   ITI_TAPS-1:0][       TAP_W-1:0]             i_target_iti,
    input  logic        [            3:0]                               i_lms_shift,
    input  logic        [            3:0]                               i_var_shift,
    input  logic                                                        i_var_seed,
    input  logic        [  VAR_ACC_W-1:0]                               i_var_seed_value,
    input  logic        [NUM_READERS-1:0][    FIR_TAPS-1:0][  FE_W-1:0] i_lms_sample,
    /* verilator lint_off UNUSEDSIGNAL */
    // T0 takes K and ignores the substitution input, T1 and T2 the reverse.
    input  logic                                                        i_stream_live,
    input  logic                                                        i_below_substitute,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [      LANES-1:0]                               i_below,
    input  logic        [            1:0]                               i_below_history,
    output logic        [      LANES-1:0]                               o_decision_early,
    output logic        [            1:0]                               o_history_early,
    output logic                                                        o_substitute_early,
    output logic        [      LANES-1:0][        EQ_W-1:0]             o_sample,
    output logic        [      LANES-1:0]                               o_decision,
    output logic        [      LANES-1:0][        EQ_W-1:0]             o_error,
    output logic                                                        o_valid,
    output logic        [      VAR_W-1:0]                               o_var,
    output logic        [  VAR_ACC_W-1:0]                               o_var_acc,
    output logic        [      MSE_W-1:0]                               o_mse
);

  localparam int SKEW = 2 * TRACK;
  localparam int TABLE_STAGE = 6 + SKEW;
  localparam int DECIDE_STAGE = 7 + SKEW;
  localparam int ERROR_STAGE = 8 + SKEW;
  localparam int GRAD_STAGE = 10 + SKEW;
  localparam int UPDATE_STAGE = 12 + SKEW;
  localparam int LAST_STAGE = 18;
  localparam int TERMS = NUM_READERS * FIR_TAPS;
  localparam int GROUPS_A = (TERMS + 2) / 3;
  localparam int GROUPS_B = (GROUPS_A + 2) / 3;
  localparam int OWN_COMBOS = 1 << OWN_TAPS;
  localparam int ITI_COMBOS = 1 << ITI_TAPS;
  localparam int TARGET_DELAY = TABLE_STAGE - 2;
  localparam int DECISION_DELAY = EQ_LATENCY - ERROR_STAGE;
  localparam int ERROR_DELAY = EQ_LATENCY - GRAD_STAGE;
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = $signed({1'b1, {(ACC_W - 1) {1'b0}}});
  localparam logic signed [EQ_W-1:0] EQ_MAX = {1'b0, {(EQ_W - 1) {1'b1}}};
  localparam logic signed [EQ_W-1:0] EQ_MIN = $signed({1'b1, {(EQ_W - 1) {1'b0}}});
  localparam logic signed [LEVEL_W-1:0] ONE_LEVEL = LEVEL_W'(1 << TAP_FRAC);
  localparam logic signed [LEVEL_W-1:0] ZERO_LEVEL = '0;
  localparam logic signed [DELTA_W:0] ZERO_DELTA = '0;
  localparam logic signed [DELTA_W:0] ONE_DELTA = 1;
  localparam logic [SQUARE_W-1:0] SQUARE_MAX = SQUARE_W'((1 << VAR_W) - 1);

  // Word flags down the pipeline
  // A seed load clears lms_ok of every word already in flight, so that no update
  // computed from the old coefficients lands on the fresh seeds. The hold flag
  // is replaced by the defect monitor's verdict on the word, which comes
  // HOLD_LATENCY cycles after the word.
  word_flags_t flags_r    [2:LAST_STAGE];
  word_flags_t flags_nxt  [2:LAST_STAGE];
  logic        below_use;
  logic        substitute;

  always_comb begin
    flags_nxt[2] = i_flags;
    for (int stage = 3; stage <= LAST_STAGE; stage++) begin
      flags_nxt[stage] = flags_r[stage-1];
    end
    flags_nxt[TABLE_STAGE+1].below_use   = below_use;
    flags_nxt[DECIDE_STAGE+1].substitute = substitute;
    flags_nxt[HOLD_LATENCY+1].hold       = i_hold;
    for (int stage = 2; stage <= LAST_STAGE; stage++) begin
      flags_nxt[stage].lms_ok = flags_nxt[stage].lms_ok & ~i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stage = 2; stage <= LAST_STAGE; stage++) begin
      if (!i_rst_n || i_clear) begin
        flags_r[stage] <= '0;
      end else begin
        flags_r[stage] <= flags_nxt[stage];
      end
    end
  end

  // Targets, delayed so that a word meets the targets of its own sector
  logic [OWN_TAPS-1:0][TAP_W-1:0] own_delay_r[1:TARGET_DELAY];
  logic [ITI_TAPS-1:0][TAP_W-1:0] iti_delay_r[1:TARGET_DELAY];
  logic signed [LEVEL_W-1:0] own_table_nxt[OWN_COMBOS];
  logic signed [LEVEL_W-1:0] iti_table_nxt[ITI_COMBOS];
  logic signed [LEVEL_W-1:0] own_table_r[OWN_COMBOS];
  logic signed [LEVEL_W-1:0] iti_table_r[ITI_COMBOS];
  logic signed [LEVEL_W-1:0] own_table_late_r[2][OWN_COMBOS];
  logic signed [LEVEL_W-1:0] iti_table_late_r[2][ITI_COMBOS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int stage = 1; stage <= TARGET_DELAY; stage++) begin
        own_delay_r[stage] <= '0;
        iti_delay_r[stage] <= '0;
      end
    end else begin
      own_delay_r[1] <= i_target_own;
      iti_delay_r[1] <= i_target_iti;
      for (int stage = 2; stage <= TARGET_DELAY; stage++) begin
        own_delay_r[stage] <= own_delay_r[stage-1];
        iti_delay_r[stage] <= iti_delay_r[stage-1];
      end
    end
  end

  always_comb begin
    for (int combo = 0; combo < OWN_COMBOS; combo++) begin
      own_table_nxt[combo] = '0;
      for (int tap = 0; tap < OWN_TAPS; tap++) begin
        if (combo[OWN_TAPS-1-tap]) begin
          own_table_nxt[combo] += LEVEL_W'($signed(own_delay_r[TARGET_DELAY][tap]));
        end else begin
          own_table_nxt[combo] -= LEVEL_W'($signed(own_delay_r[TARGET_DELAY][tap]));
        end
      end
    end
    for (int combo = 0; combo < ITI_COMBOS; combo++) begin
      iti_table_nxt[combo] = '0;
      for (int tap = 0; tap < ITI_TAPS; tap++) begin
        if (combo[ITI_TAPS-1-tap]) begin
          iti_table_nxt[combo] += LEVEL_W'($signed(iti_delay_r[TARGET_DELAY][tap]));
        end else begin
          iti_table_nxt[combo] -= LEVEL_W'($signed(iti_delay_r[TARGET_DELAY][tap]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int combo = 0; combo < OWN_COMBOS; combo++) begin
        own_table_r[combo]         <= '0;
        own_table_late_r[0][combo] <= '0;
        own_table_late_r[1][combo] <= '0;
      end
      for (int combo = 0; combo < ITI_COMBOS; combo++) begin
        iti_table_r[combo]         <= '0;
        iti_table_late_r[0][combo] <= '0;
        iti_table_late_r[1][combo] <= '0;
      end
    end else begin
      own_table_r         <= own_table_nxt;
      iti_table_r         <= iti_table_nxt;
      own_table_late_r[0] <= own_table_r;
      own_table_late_r[1] <= own_table_late_r[0];
      iti_table_late_r[0] <= iti_table_r;
      iti_table_late_r[1] <= iti_table_late_r[0];
    end
  end

  // Coefficient accumulators and LMS
  logic signed [ACC_W-1:0] acc_r[NUM_READERS][FIR_TAPS];
  logic signed [ACC_W-1:0] acc_nxt[NUM_READERS][FIR_TAPS];
  logic signed [GRAD_W-1:0] grad_r[NUM_READERS][FIR_TAPS];
  logic signed [DELTA_W-1:0] delta_r[NUM_READERS][FIR_TAPS];
  logic signed [DELTA_W-1:0] delta_nxt[NUM_READERS][FIR_TAPS];
  logic signed [EQ_W-1:0] error_r[LANES];
  logic update;

  assign update = flags_r[UPDATE_STAGE].valid && flags_r[UPDATE_STAGE].active &&
      !flags_r[UPDATE_STAGE].preamble && !flags_r[UPDATE_STAGE].hold &&
      flags_r[UPDATE_STAGE].on[TRACK] && flags_r[UPDATE_STAGE].below_use &&
      flags_r[UPDATE_STAGE].lms_ok;

  always_comb begin
    logic signed [DELTA_W:0] sum;
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        sum = (DELTA_W + 1)'(acc_r[reader][tap]) - (DELTA_W + 1)'(delta_r[reader][tap]);
        if (i_load) begin
          acc_nxt[reader][tap] = $signed({i_seed[reader][tap], {ACC_EXTRA{1'b0}}});
        end else if (!update) begin
          acc_nxt[reader][tap] = acc_r[reader][tap];
        end else if (sum > (DELTA_W + 1)'(ACC_MAX)) begin
          acc_nxt[reader][tap] = ACC_MAX;
        end else if (sum < (DELTA_W + 1)'(ACC_MIN)) begin
          acc_nxt[reader][tap] = ACC_MIN;
        end else begin
          acc_nxt[reader][tap] = ACC_W'(sum);
        end
      end
    end
  end

  always_comb begin
    logic signed [DELTA_W:0] scaled;
    logic signed [DELTA_W:0] half;
    half = (i_lms_shift == 4'd0) ? ZERO_DELTA : ONE_DELTA <<< (i_lms_shift - 4'd1);
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        scaled                 = ((DELTA_W + 1)'(grad_r[reader][tap]) <<< COEF_FRAC) + half;
        delta_nxt[reader][tap] = DELTA_W'(scaled >>> i_lms_shift);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        if (!i_rst_n || i_clear) begin
          acc_r[reader][tap]   <= '0;
          grad_r[reader][tap]  <= '0;
          delta_r[reader][tap] <= '0;
        end else begin
          acc_r[reader][tap]   <= acc_nxt[reader][tap];
          grad_r[reader][tap]  <= GRAD_W'(error_r[0]) * GRAD_W'($signed(i_lms_sample[reader][tap]));
          delta_r[reader][tap] <= delta_nxt[reader][tap];
        end
      end
    end
  end

  // FIR products
  logic signed [PRODUCT_W-1:0] product_r[LANES][TERMS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          if (!i_rst_n || i_clear) begin
            product_r[lane][reader*FIR_TAPS+tap] <= '0;
          end else begin
            product_r[lane][reader*FIR_TAPS+tap] <=
                (acc_r[reader][tap] >>> ACC_EXTRA) *
                PRODUCT_W'($signed(i_window[reader][2*LANES+lane-tap]));
          end
        end
      end
    end
  end

  // FIR sum tree, three inputs an adder
  logic signed [FIR_SUM_W-1:0] sum_a_r  [LANES] [GROUPS_A];
  logic signed [FIR_SUM_W-1:0] sum_b_r  [LANES] [GROUPS_B];
  logic signed [FIR_SUM_W-1:0] sum_c_r  [LANES];
  logic signed [FIR_SUM_W-1:0] sum_a_nxt[LANES] [GROUPS_A];
  logic signed [FIR_SUM_W-1:0] sum_b_nxt[LANES] [GROUPS_B];
  logic signed [FIR_SUM_W-1:0] sum_c_nxt[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int group = 0; group < GROUPS_A; group++) begin
        sum_a_nxt[lane][group] = '0;
        for (int term = 3 * group; term < 3 * group + 3; term++) begin
          if (term < TERMS) begin
            sum_a_nxt[lane][group] += FIR_SUM_W'(product_r[lane][term]);
          end
        end
      end
      for (int group = 0; group < GROUPS_B; group++) begin
        sum_b_nxt[lane][group] = '0;
        for (int term = 3 * group; term < 3 * group + 3; term++) begin
          if (term < GROUPS_A) begin
            sum_b_nxt[lane][group] += sum_a_r[lane][term];
          end
        end
      end
      sum_c_nxt[lane] = '0;
      for (int term = 0; term < GROUPS_B; term++) begin
        sum_c_nxt[lane] += sum_b_r[lane][term];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int group = 0; group < GROUPS_A; group++) sum_a_r[lane][group] <= '0;
        for (int group = 0; group < GROUPS_B; group++) sum_b_r[lane][group] <= '0;
        sum_c_r[lane] <= '0;
      end
    end else begin
      sum_a_r <= sum_a_nxt;
      sum_b_r <= sum_b_nxt;
      sum_c_r <= sum_c_nxt;
    end
  end

  // Round and saturate to z
  logic signed [EQ_W-1:0] sample_nxt[LANES];

  always_comb begin
    logic signed [FIR_SUM_W-1:0] rounded;
    for (int lane = 0; lane < LANES; lane++) begin
      rounded = (sum_c_r[lane] + FIR_SUM_W'(1 << (FIR_SHIFT - 1))) >>> FIR_SHIFT;
      if (rounded > FIR_SUM_W'(EQ_MAX)) begin
        sample_nxt[lane] = EQ_MAX;
      end else if (rounded < FIR_SUM_W'(EQ_MIN)) begin
        sample_nxt[lane] = EQ_MIN;
      end else begin
        sample_nxt[lane] = EQ_W'(rounded);
      end
    end
  end

  // z realigned to the slicer and to the output
  logic signed [EQ_W-1:0] sample_pipe_r[6:EQ_LATENCY][LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int stage = 6; stage <= EQ_LATENCY; stage++) begin
        for (int lane = 0; lane < LANES; lane++) sample_pipe_r[stage][lane] <= '0;
      end
    end else begin
      sample_pipe_r[6] <= sample_nxt;
      for (int stage = 7; stage <= EQ_LATENCY; stage++) begin
        sample_pipe_r[stage] <= sample_pipe_r[stage-1];
      end
    end
  end

  // Slicer compare table
  logic [5:0] below_bits;
  logic [LANES-1:0][OWN_COMBOS-1:0] compare_nxt;
  logic [LANES-1:0][OWN_COMBOS-1:0] compare_r;
  logic [5:0] below_bits_r;

  assign below_bits = {i_below, i_below_history};

  if (TRACK == 0) begin : g_k_use
    assign below_use = i_stream_live && flags_r[TABLE_STAGE].valid &&
        flags_r[TABLE_STAGE].data && flags_r[TABLE_STAGE].nbr_use &&
        flags_r[TABLE_STAGE].stream_ok;
  end else begin : g_below_use
    assign below_use = 1'b1;
  end

  always_comb begin
    logic signed [LEVEL_W-1:0] residual;
    logic signed [LEVEL_W-1:0] iti;
    for (int lane = 0; lane < LANES; lane++) begin
      iti      = below_use ? iti_table_r[below_bits[lane+:ITI_TAPS]] : ZERO_LEVEL;
      residual = (LEVEL_W'(sample_pipe_r[TABLE_STAGE][lane]) <<< 1) - iti;
      for (int combo = 0; combo < OWN_COMBOS; combo++) begin
        compare_nxt[lane][combo] = (residual - own_table_r[combo]) >= 0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      compare_r    <= '0;
      below_bits_r <= '0;
    end else begin
      compare_r    <= compare_nxt;
      below_bits_r <= below_bits;
    end
  end

  // Decisions, four chained selects
  logic [LANES-1:0] sliced;
  logic [LANES-1:0] pattern;
  logic [LANES-1:0] decision;
  logic [OWN_TAPS-1:0] history_r;
  logic [LANES-1:0] decision_r;
  logic [LANES-1:0] sliced_r;
  logic substitute_r;
  logic [OWN_TAPS-1:0] used_history_r;
  logic [5:0] error_below_r;
  logic error_iti_r;

  logic sliced_0;
  logic sliced_1;
  logic sliced_2;
  logic sliced_3;

  assign sliced_0 = compare_r[0][history_r];
  assign sliced_1 = compare_r[1][{sliced_0, history_r[3:1]}];
  assign sliced_2 = compare_r[2][{sliced_1, sliced_0, history_r[3:2]}];
  assign sliced_3 = compare_r[3][{sliced_2, sliced_1, sliced_0, history_r[3]}];
  assign sliced   = {sliced_3, sliced_2, sliced_1, sliced_0};

  // Known 2T pattern in place of the sliced bits

  if (TRACK == 0) begin : g_own_pattern
    logic [LANES-1:0] pattern_r;
    logic             run_r;
    logic             match;

    // Only an exact match counts. A word that is corrected into the pattern
    // feeds the pattern to the next word's feedback, and at the start of the
    // mark that turned a clean mark into two errors.
    assign pattern = flags_r[DECIDE_STAGE].first_preamble ?
        {~sliced[1], ~sliced[0], sliced[1], sliced[0]} : pattern_r;
    assign match = sliced == pattern;
    assign substitute = flags_r[DECIDE_STAGE].valid && flags_r[DECIDE_STAGE].preamble &&
        (flags_r[DECIDE_STAGE].first_preamble || run_r) && match;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        pattern_r <= '0;
        run_r     <= 1'b0;
      end else if (flags_r[DECIDE_STAGE].valid) begin
        if (flags_r[DECIDE_STAGE].first_preamble) begin
          pattern_r <= pattern;
        end
        run_r <= substitute;
      end
    end
  end else begin : g_below_pattern
    logic below_substitute_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        below_substitute_r <= 1'b0;
      end else begin
        below_substitute_r <= i_below_substitute;
      end
    end

    assign pattern    = below_bits_r[5:2];
    assign substitute = below_substitute_r;
  end

  assign decision = substitute ? pattern : sliced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      history_r      <= '0;
      decision_r     <= '0;
      sliced_r       <= '0;
      substitute_r   <= 1'b0;
      used_history_r <= '0;
      error_below_r  <= '0;
      error_iti_r    <= 1'b0;
    end else begin
      if (flags_r[DECIDE_STAGE].valid) begin
        history_r <= decision;
      end
      decision_r     <= decision;
      sliced_r       <= sliced;
      substitute_r   <= substitute;
      used_history_r <= history_r;
      if (TRACK == 0 && substitute) begin
        error_below_r <= {pattern, pattern[3:2]};
        error_iti_r   <= 1'b1;
      end else begin
        error_below_r <= below_bits_r;
        error_iti_r   <= flags_r[DECIDE_STAGE].below_use;
      end
    end
  end

  assign o_decision_early   = decision_r;
  assign o_substitute_early = substitute_r;
  assign o_history_early    = used_history_r[OWN_TAPS-1-:2];

  // Error against the target
  logic signed [LEVEL_W-1:0] error_wide_r[LANES];
  logic signed [EQ_W-1:0] error_nxt[LANES];

  always_ff @(posedge i_clk) begin
    logic [2*LANES-1:0] bits;
    logic signed [LEVEL_W-1:0] ideal;
    if (!i_rst_n || i_clear) begin
      for (int lane = 0; lane < LANES; lane++) error_wide_r[lane] <= '0;
    end else begin
      bits = {decision_r, used_history_r};
      for (int lane = 0; lane < LANES; lane++) begin
        ideal = (decision_r[lane] ? ONE_LEVEL : -ONE_LEVEL) +
            own_table_late_r[1][bits[lane+:OWN_TAPS]] +
            (error_iti_r ? iti_table_late_r[1][error_below_r[lane+:ITI_TAPS]] : ZERO_LEVEL);
        error_wide_r[lane] <= (LEVEL_W'(sample_pipe_r[ERROR_STAGE][lane]) <<< 1) - ideal;
      end
    end
  end

  always_comb begin
    logic signed [LEVEL_W-1:0] halved;
    for (int lane = 0; lane < LANES; lane++) begin
      halved = (error_wide_r[lane] + LEVEL_W'(1)) >>> 1;
      if (halved > LEVEL_W'(EQ_MAX)) begin
        error_nxt[lane] = EQ_MAX;
      end else if (halved < LEVEL_W'(EQ_MIN)) begin
        error_nxt[lane] = EQ_MIN;
      end else begin
        error_nxt[lane] = EQ_W'(halved);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int lane = 0; lane < LANES; lane++) error_r[lane] <= '0;
    end else begin
      error_r <= error_nxt;
    end
  end

  // Variance and MSE
  logic [SQUARE_W-1:0] square_r[LANES];
  logic [VAR_W-1:0] mean_square_r;
  logic [VAR_ACC_W-1:0] var_acc_r;
  logic [VAR_ACC_W-1:0] mse_acc_r;
  logic var_update;
  logic mse_update;

  assign var_update = flags_r[UPDATE_STAGE].valid && flags_r[UPDATE_STAGE].active &&
      !flags_r[UPDATE_STAGE].hold && flags_r[UPDATE_STAGE].on[TRACK] &&
      (flags_r[UPDATE_STAGE].below_use || flags_r[UPDATE_STAGE].substitute);
  assign mse_update = var_update && flags_r[UPDATE_STAGE].data;

  always_ff @(posedge i_clk) begin
    logic [SQUARE_W-1:0] square;
    logic [VAR_W+1:0] square_sum;
    if (!i_rst_n || i_clear) begin
      for (int lane = 0; lane < LANES; lane++) square_r[lane] <= '0;
      mean_square_r <= '0;
      var_acc_r     <= '0;
      mse_acc_r     <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        square = $unsigned(SQUARE_W'(error_r[lane]) * SQUARE_W'(error_r[lane]));
        square_r[lane] <= (square > SQUARE_MAX) ? SQUARE_MAX : square;
      end
      square_sum = '0;
      for (int lane = 0; lane < LANES; lane++) square_sum += square_r[lane];
      mean_square_r <= VAR_W'(square_sum >> 2);
      if (i_var_seed) begin
        var_acc_r <= i_var_seed_value;
      end else if (var_update) begin
        var_acc_r <= var_acc_r - (var_acc_r >> i_var_shift) +
            (VAR_ACC_W'(mean_square_r) << (VAR_FRAC - int'(i_var_shift)));
      end
      if (i_start) begin
        mse_acc_r <= '0;
      end else if (mse_update) begin
        mse_acc_r <= mse_acc_r - (mse_acc_r >> MSE_SHIFT) +
            (VAR_ACC_W'(mean_square_r) << (VAR_FRAC - MSE_SHIFT));
      end
    end
  end

  assign o_var_acc = var_acc_r;
  assign o_var = (var_acc_r >> VAR_OUT_SHIFT) > VAR_ACC_W'(SQUARE_MAX) ?
      VAR_W'(SQUARE_MAX) : VAR_W'(var_acc_r >> VAR_OUT_SHIFT);
  assign o_mse = (mse_acc_r >> VAR_OUT_SHIFT) > VAR_ACC_W'(SQUARE_MAX) ?
      MSE_W'(SQUARE_MAX) : MSE_W'(mse_acc_r >> VAR_OUT_SHIFT);

  // Output alignment
  logic [LANES-1:0] decision_out;
  logic signed [EQ_W-1:0] error_out[LANES];
  logic keep;

  if (DECISION_DELAY > 0) begin : g_decision_delay
    logic [LANES-1:0] decision_pipe_r[1:DECISION_DELAY];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        for (int stage = 1; stage <= DECISION_DELAY; stage++) decision_pipe_r[stage] <= '0;
      end else begin
        decision_pipe_r[1] <= sliced_r;
        for (int stage = 2; stage <= DECISION_DELAY; stage++) begin
          decision_pipe_r[stage] <= decision_pipe_r[stage-1];
        end
      end
    end

    assign decision_out = decision_pipe_r[DECISION_DELAY];
  end else begin : g_decision_direct
    assign decision_out = sliced_r;
  end

  if (ERROR_DELAY > 0) begin : g_error_delay
    logic signed [EQ_W-1:0] error_pipe_r[1:ERROR_DELAY][LANES];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        for (int stage = 1; stage <= ERROR_DELAY; stage++) begin
          for (int lane = 0; lane < LANES; lane++) error_pipe_r[stage][lane] <= '0;
        end
      end else begin
        error_pipe_r[1] <= error_r;
        for (int stage = 2; stage <= ERROR_DELAY; stage++) begin
          error_pipe_r[stage] <= error_pipe_r[stage-1];
        end
      end
    end

    assign error_out = error_pipe_r[ERROR_DELAY];
  end else begin : g_error_direct
    assign error_out = error_r;
  end

  assign keep    = flags_r[EQ_LATENCY].valid && flags_r[EQ_LATENCY].on[TRACK];
  assign o_valid = flags_r[EQ_LATENCY].valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_sample[lane]   = keep ? $unsigned(sample_pipe_r[EQ_LATENCY][lane]) : '0;
      o_decision[lane] = keep ? decision_out[lane] : 1'b0;
      o_error[lane]    = keep ? $unsigned(error_out[lane]) : '0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  if (TRACK == 0) begin : g_pattern_check
    a_pattern_rotation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        substitute |-> (pattern[3:2] == ~pattern[1:0]));

    a_substitute_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        substitute |-> (decision == sliced));
  end

  a_var_seed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_var_seed |=> (var_acc_r == $past(
      i_var_seed_value
  )));

  a_substitute_in_preamble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      substitute |-> (flags_r[DECIDE_STAGE].preamble && flags_r[DECIDE_STAGE].valid));

  a_sliced_outside_preamble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !flags_r[DECIDE_STAGE].preamble |-> (decision == sliced));

  logic signed [  ACC_W-1:0] first_coef;
  logic signed [  ACC_W-1:0] first_coef_nxt;
  logic signed [DELTA_W-1:0] first_delta;

  assign first_coef     = acc_r[0][0];
  assign first_coef_nxt = acc_nxt[0][0];
  assign first_delta    = delta_r[0][0];

  a_coef_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (!i_load && !update) |-> (first_coef_nxt == first_coef));

  a_coef_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (update && !i_load && first_delta > 0) |-> (first_coef_nxt <= first_coef));

  a_quiet_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !keep |-> (o_decision == '0 && o_sample == '0 && o_error == '0));
`endif


endmodule
