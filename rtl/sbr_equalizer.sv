// 2-D equalizer with three track lanes.
// The input stage masks failed readers, keeps two words of sample history and
// tags every word with its sequencer flags. It also loads seeds at sector start
// and on fallback, captures the sector's targets, and starts the K bit stream at
// sync so that K lines up with T0's slicer. The track lanes do the filtering,
// slicing, adaptation and statistics.
module sbr_equalizer
  import sbr_pkg::*;
  import sbr_equalizer_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // The zone and the sequencer state carry fields for every sample-path unit.
    input  zone_cfg_t                                        i_zone,
    input  seq_t                                             i_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] i_fe_sample,
    input  logic                                             i_fe_valid,
    input  logic                                             i_hold,
    input  logic      [NUM_READERS-1:0]                      i_reader_failed,
    input  logic                                             i_fallback,
    output logic                                             o_stream_start,
    output logic      [     SLOT_W-1:0]                      o_stream_slot,
    output logic      [     STEP_W-1:0]                      o_stream_step,
    input  logic      [      LANES-1:0]                      i_stream_bits,
    output logic      [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] o_eq_sample,
    output logic      [ NUM_TRACKS-1:0][LANES-1:0]           o_eq_decision,
    output logic      [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] o_eq_error,
    output logic                                             o_eq_valid,
    output logic      [ NUM_TRACKS-1:0][VAR_W-1:0]           o_var,
    output logic      [ NUM_TRACKS-1:0][MSE_W-1:0]           o_mse
);

  localparam int LMS_FIRST = 2;
  localparam int LMS_LAST = EQ_LATENCY;
  localparam logic [STEP_W-1:0] STREAM_OFFSET = STEP_W'(LANES * (NBR_STREAM_LATENCY - 4));

  // Sector start and seed loads
  logic       active_prev_r;
  logic       start;
  logic       load;
  logic [1:0] failed_index;
  logic [1:0] seed_set;

  assign start = i_seq.active && !active_prev_r;
  assign load  = start || i_fallback;

  always_comb begin
    failed_index = '0;
    for (int reader = NUM_READERS - 1; reader >= 0; reader--) begin
      if (i_reader_failed[reader]) failed_index = 2'($unsigned(reader));
    end
  end

  assign seed_set = i_fallback ? failed_index + 2'd1 : i_seq.seed_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_prev_r <= 1'b0;
    end else begin
      active_prev_r <= i_seq.active;
    end
  end

  // Tracks detected since the last sector start, for the variance seed
  logic [NUM_TRACKS-1:0] detected_r;
  logic [NUM_TRACKS-1:0] detected;
  logic [NUM_TRACKS-1:0] var_seed;

  assign detected = {i_seq.mode == MODE_THREE, i_seq.mode != MODE_ONE, 1'b1};
  assign var_seed = start ? detected & ~detected_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      detected_r <= NUM_TRACKS'(1);
    end else if (start) begin
      detected_r <= detected;
    end
  end

  // Targets of the sector
  logic [NUM_TRACKS-1:0][OWN_TAPS-1:0][TAP_W-1:0] target_own_r;
  logic [NUM_TRACKS-1:0][ITI_TAPS-1:0][TAP_W-1:0] target_iti_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      target_own_r <= '0;
      target_iti_r <= '0;
    end else if (start) begin
      target_own_r <= i_zone.target_own;
      target_iti_r <= i_zone.target_iti;
    end
  end

  // Input word, history and flags
  logic        [NUM_READERS-1:0][3*LANES-1:0][FE_W-1:0] window_r;
  logic        [NUM_READERS-1:0][  LANES-1:0][FE_W-1:0] masked;
  word_flags_t                                          flags_r;
  logic                                                 preamble_prev_r;

  always_comb begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        masked[reader][lane] = i_reader_failed[reader] ? '0 : i_fe_sample[reader][lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      window_r        <= '0;
      preamble_prev_r <= 1'b0;
    end else if (i_fe_valid) begin
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        for (int lane = 0; lane < 2 * LANES; lane++) begin
          window_r[reader][lane] <= window_r[reader][lane+LANES];
        end
        for (int lane = 0; lane < LANES; lane++) begin
          window_r[reader][2*LANES+lane] <= masked[reader][lane];
        end
      end
      preamble_prev_r <= i_seq.preamble;
    end
  end

  // K stream
  logic                          sync_word;
  logic                          after_sync_r;
  logic                          broken_r;
  logic                          stream_start_r;
  logic [            SLOT_W-1:0] stream_slot_r;
  logic [            STEP_W-1:0] stream_step_r;
  logic [NBR_STREAM_LATENCY+1:1] start_pipe_r;
  logic                          stream_live_r;
  logic [             LANES-1:0] stream_bits_r;
  logic [                   1:0] stream_prev_r;

  assign sync_word = i_fe_valid && i_seq.active && i_seq.sync_pulse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      after_sync_r   <= 1'b0;
      broken_r       <= 1'b0;
      stream_start_r <= 1'b0;
      stream_slot_r  <= '0;
      stream_step_r  <= '0;
      start_pipe_r   <= '0;
      stream_live_r  <= 1'b0;
      stream_bits_r  <= '0;
      stream_prev_r  <= '0;
    end else begin
      stream_start_r <= sync_word && i_seq.nbr_use;
      if (sync_word && i_seq.nbr_use) begin
        stream_slot_r <= i_seq.slot;
        stream_step_r <= i_seq.step + STREAM_OFFSET;
      end
      stream_bits_r <= i_stream_bits;
      stream_prev_r <= stream_bits_r[LANES-1-:2];
      if (start) begin
        after_sync_r  <= 1'b0;
        broken_r      <= 1'b0;
        start_pipe_r  <= '0;
        stream_live_r <= 1'b0;
      end else begin
        after_sync_r  <= after_sync_r || sync_word;
        broken_r      <= broken_r || (after_sync_r && !i_fe_valid);
        start_pipe_r  <= {start_pipe_r[NBR_STREAM_LATENCY:1], stream_start_r};
        stream_live_r <= stream_live_r || start_pipe_r[NBR_STREAM_LATENCY+1];
      end
    end
  end

  assign o_stream_start = stream_start_r;
  assign o_stream_slot  = stream_slot_r;
  assign o_stream_step  = stream_step_r;

  // Word flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      flags_r <= '0;
    end else begin
      flags_r.valid          <= i_fe_valid;
      flags_r.active         <= i_seq.active;
      flags_r.preamble       <= i_seq.preamble;
      flags_r.first_preamble <= i_fe_valid && i_seq.preamble && !preamble_prev_r;
      flags_r.data           <= i_seq.data;
      flags_r.hold           <= i_hold;
      flags_r.nbr_use        <= i_seq.nbr_use;
      flags_r.stream_ok      <= !broken_r;
      flags_r.lms_ok         <= 1'b1;
      flags_r.below_use      <= 1'b0;
      flags_r.substitute     <= 1'b0;
      flags_r.on[0]          <= 1'b1;
      flags_r.on[1]          <= i_seq.mode != MODE_ONE;
      flags_r.on[2]          <= i_seq.mode == MODE_THREE;
    end
  end

  // Lane 0 taps for LMS, delayed to each track's error
  logic [NUM_READERS-1:0][FIR_TAPS-1:0][FE_W-1:0] lms_pipe_r[LMS_FIRST:LMS_LAST];

  always_ff @(posedge i_clk) begin
    for (int stage = LMS_FIRST; stage <= LMS_LAST; stage++) begin
      if (!i_rst_n || i_clear) begin
        lms_pipe_r[stage] <= '0;
      end else if (stage == LMS_FIRST) begin
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          for (int tap = 0; tap < FIR_TAPS; tap++) begin
            lms_pipe_r[stage][reader][tap] <= window_r[reader][2*LANES-tap];
          end
        end
      end else begin
        lms_pipe_r[stage] <= lms_pipe_r[stage-1];
      end
    end
  end

  // Track lanes
  /* verilator lint_off UNUSEDSIGNAL */
  // T2 has no track above it, so its early decisions go nowhere.
  logic [NUM_TRACKS-1:0][    LANES-1:0] decision_early;
  logic [NUM_TRACKS-1:0][          1:0] history_early;
  logic [NUM_TRACKS-1:0]                substitute_early;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_TRACKS-1:0]                track_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only T0's accumulator seeds the other tracks.
  logic [NUM_TRACKS-1:0][VAR_ACC_W-1:0] var_acc;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar track = 0; track < NUM_TRACKS; track++) begin : g_track
    logic [NUM_READERS-1:0][MAX_FIR_TAPS-1:0][COEF_W-1:0] seed;
    logic [      LANES-1:0]                               below;
    logic [            1:0]                               below_history;
    logic                                                 below_substitute;

    assign seed = i_zone.seed[seed_set][track];

    if (track == 0) begin : g_neighbor
      assign below            = stream_bits_r;
      assign below_history    = stream_prev_r;
      assign below_substitute = 1'b0;
    end else begin : g_lower_track
      assign below            = decision_early[track-1];
      assign below_history    = history_early[track-1];
      assign below_substitute = substitute_early[track-1];
    end

    sbr_equalizer_track #(
        .TRACK(track)
    ) u_track (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_clear           (i_clear),
        .i_window          (window_r),
        .i_flags           (flags_r),
        .i_hold            (i_hold),
        .i_load            (load),
        .i_start           (start),
        .i_seed            (seed),
        .i_target_own      (target_own_r[track]),
        .i_target_iti      (target_iti_r[track]),
        .i_lms_shift       (i_zone.lms_shift),
        .i_var_shift       (i_zone.var_shift),
        .i_var_seed        (var_seed[track]),
        .i_var_seed_value  (var_acc[0]),
        .i_lms_sample      (lms_pipe_r[10+2*track]),
        .i_below           (below),
        .i_below_history   (below_history),
        .i_below_substitute(below_substitute),
        .i_stream_live     (stream_live_r),
        .o_decision_early  (decision_early[track]),
        .o_history_early   (history_early[track]),
        .o_substitute_early(substitute_early[track]),
        .o_sample          (o_eq_sample[track]),
        .o_decision        (o_eq_decision[track]),
        .o_error           (o_eq_error[track]),
        .o_valid           (track_valid[track]),
        .o_var             (o_var[track]),
        .o_var_acc         (var_acc[track]),
        .o_mse             (o_mse[track])
    );
  end

  assign o_eq_valid = track_valid[0];

`ifndef SYNTHESIS
  // Assertions
  a_stream_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_stream_start |=> !o_stream_start);

  a_fallback_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_fallback |-> (i_reader_failed != '0));

  a_tracks_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (track_valid == '0) || (track_valid == '1));

  a_t0_never_seeded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !var_seed[0]);

  a_live_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $rose(
      stream_live_r
  ) |-> after_sync_r);
`endif


endmodule
