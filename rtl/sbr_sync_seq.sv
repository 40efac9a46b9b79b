// Sector sequencer of the sync unit.
// A read-gate rise pops the prepared command. The sequencer then waits for a
// preamble detection on the tracks of the mode, searches the sync mark within
// the zone's window (re-acquiring the preamble up to the retry limit) and
// counts the data steps to the sector's end. It runs three cycles behind the
// equalizer output and builds the start and end records for the buffer writer.
module sbr_sync_seq
  import sbr_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_clear,
    input  logic                                       i_drain,
    output logic                                       o_drained,
    input  ctrl_t                                      i_ctrl,
    input  logic                                       i_read_gate,
    input  logic                                       i_servo_gate,
    input  logic                                       i_cmd_valid,
    input  cmd_t                                       i_cmd,
    input  zone_cfg_t                                  i_cmd_zone,
    input  logic          [     SLOT_W-1:0]            i_cmd_slot,
    output logic                                       o_cmd_pop,
    output zone_cfg_t                                  o_zone,
    output seq_t                                       o_seq,
    input  logic                                       i_eq_valid,
    input  logic          [ NUM_TRACKS-1:0][VAR_W-1:0] i_eq_var,
    input  logic          [ NUM_TRACKS-1:0][MSE_W-1:0] i_eq_mse,
    input  logic          [NUM_READERS-1:0]            i_reader_failed,
    input  logic                                       i_lock_lost,
    input  logic          [  NUM_SLOTS-1:0]            i_nbr_complete,
    input  logic          [ NUM_TRACKS-1:0]            i_detect,
    input  logic          [ NUM_TRACKS-1:0][LANES-1:0] i_match,
    input  logic          [      LANES-1:0]            i_candidate,
    output logic                                       o_restart,
    output logic          [            5:0]            o_sync_len,
    output logic                                       o_finish,
    output logic                                       o_finish_data,
    output sector_end_t                                o_end_record,
    output sector_start_t                              o_early_record,
    output logic                                       o_end_next,
    output logic                                       o_end_due,
    output logic                                       o_start,
    output sector_start_t                              o_start_record,
    output logic          [            1:0]            o_mark_lane,
    output logic          [     STEP_W-1:0]            o_write_count,
    output logic          [ NUM_TRACKS-1:0]            o_sync_miss,
    output logic          [           11:0]            o_sync_offset,
    output logic          [            3:0]            o_sync_retries,
    output logic                                       o_ev_cmd_empty
);

  // The servo gate is compared with the equalized words of the samples it came
  // with, which leave the equalizer FE_LATENCY + EQ_LATENCY cycles later. The
  // read gate marks bits on the medium and waits one word more, because the
  // FIR's main tap sits up to four samples behind its newest one.
  localparam int DETECT_LATENCY = 3;
  localparam int GATE_DELAY = FE_LATENCY + EQ_LATENCY + DETECT_LATENCY;
  localparam int READ_GATE_DELAY = GATE_DELAY + 1;
  // The buffer writer's newest word is 15 cycles older than the equalizer output
  localparam int WRITE_STAGE = 15;
  localparam int TOKEN_STAGES = WRITE_STAGE - DETECT_LATENCY;
  localparam int START_STAGES = 4;
  localparam int COUNT_W = 12;
  localparam logic [STEP_W-1:0] LANE_STEPS = STEP_W'(unsigned'(LANES));
  localparam logic [STEP_W-1:0] LAST_MARK_STEP = STEP_W'(unsigned'(STEP_BIAS - 1));
  localparam logic [STEP_W-1:0] STEP_LOOKAHEAD =
      STEP_W'(unsigned'(LANES * (EQ_LATENCY + DETECT_LATENCY + 1) + STEP_BIAS - 1));

  // The soft search reports a mark word two words late. Its filter chain spans
  // eleven words and takes the zone loaded at the pop, so the first word it may
  // find the mark in is x + 15.
  localparam int SOFT_LAG = 2;
  localparam logic [STEP_W-1:0] SOFT_LAG_STEPS = STEP_W'(unsigned'(LANES * SOFT_LAG));
  localparam int SOFT_FIRST_WORD = 15;
  localparam int SINCE_POP_W = 4;
  localparam int RETRY_W = 4;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_PREAMBLE,
    SEQ_SEARCH,
    SEQ_DATA
  } seq_state_e;

  // Only the enable and the epoch of the block control are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_t unused_ctrl;
  assign unused_ctrl = i_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  logic reset;
  logic seq_reset;
  assign reset     = !i_rst_n || i_clear;
  assign seq_reset = reset || i_drain;

  // Gates and word-aligned inputs
  logic [READ_GATE_DELAY-1:0] read_gate_r;
  logic [GATE_DELAY-1:0] servo_gate_r;
  logic [DETECT_LATENCY-1:0] lock_lost_r;
  logic [DETECT_LATENCY-1:0] valid_r;
  logic [NUM_TRACKS-1:0][VAR_W-1:0] var_r[DETECT_LATENCY];
  logic [NUM_TRACKS-1:0][MSE_W-1:0] mse_r[DETECT_LATENCY];
  logic word_gate;
  logic word_servo;
  logic word_lock_lost;
  logic word_valid;
  logic [NUM_TRACKS-1:0][VAR_W-1:0] word_var;
  logic [NUM_TRACKS-1:0][MSE_W-1:0] word_mse;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      read_gate_r  <= '0;
      servo_gate_r <= '0;
      lock_lost_r  <= '0;
      valid_r      <= '0;
      var_r        <= '{default: '0};
      mse_r        <= '{default: '0};
    end else begin
      read_gate_r  <= {read_gate_r[READ_GATE_DELAY-2:0], i_read_gate};
      servo_gate_r <= {servo_gate_r[GATE_DELAY-2:0], i_servo_gate};
      lock_lost_r  <= {lock_lost_r[DETECT_LATENCY-2:0], i_lock_lost};
      valid_r      <= {valid_r[DETECT_LATENCY-2:0], i_eq_valid};
      var_r[0]     <= i_eq_var;
      mse_r[0]     <= i_eq_mse;
      for (int stage = 1; stage < DETECT_LATENCY; stage++) begin
        var_r[stage] <= var_r[stage-1];
        mse_r[stage] <= mse_r[stage-1];
      end
    end
  end

  assign word_gate      = read_gate_r[READ_GATE_DELAY-1];
  assign word_servo     = servo_gate_r[GATE_DELAY-1];
  assign word_lock_lost = lock_lost_r[DETECT_LATENCY-1];
  assign word_valid     = valid_r[DETECT_LATENCY-1];
  assign word_var       = var_r[DETECT_LATENCY-1];
  assign word_mse       = mse_r[DETECT_LATENCY-1];

  // Sequencer registers
  seq_state_e state_r;
  logic previous_gate_r;
  cmd_t cmd_r;
  logic [SLOT_W-1:0] slot_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [NUM_TRACKS-1:0] detected_r;
  logic [COUNT_W-1:0] window_count_r;
  logic [STEP_W-1:0] word_step_r;
  logic captured_r;
  logic [NUM_TRACKS-1:0][VAR_W-1:0] var_end_r;
  logic [NUM_TRACKS-1:0][MSE_W-1:0] mse_end_r;
  logic [NUM_TRACKS-1:0] sync_miss_r;
  logic [11:0] sync_offset_r;
  logic [RETRY_W-1:0] retries_r;
  logic rearm_r;
  logic [SINCE_POP_W-1:0] since_pop_r;

  // Detector controls
  logic restart;
  logic [NUM_TRACKS-1:0] detect;
  logic [NUM_TRACKS-1:0][LANES-1:0] match;
  logic [5:0] sync_len;
  logic soft_search;
  logic [LANES-1:0] candidate;

  assign detect = i_detect;
  assign match = i_match;
  assign candidate = i_candidate;
  assign soft_search = (o_zone.sync_threshold != '0);
  assign sync_len = (o_zone.sync_len > 6'(unsigned'(SYNC_MAX))) ? 6'(unsigned'(SYNC_MAX)) :
                                                                  o_zone.sync_len;

  assign o_restart = restart;
  assign o_sync_len = sync_len;

  // Tracks in the trellis
  logic [NUM_TRACKS-1:0] track_mask;

  always_comb begin
    case (cmd_r.mode)
      MODE_ONE:   track_mask = 3'b001;
      MODE_TWO:   track_mask = 3'b011;
      MODE_THREE: track_mask = 3'b111;
      default:    track_mask = 3'b111;
    endcase
  end

  // Rise and pop
  logic rise;
  logic idle;

  assign rise      = word_gate && !previous_gate_r;
  assign idle      = (state_r == SEQ_IDLE);
  assign o_cmd_pop = idle && rise && i_ctrl.enable && !i_drain && i_cmd_valid;

  // The detectors start over after a rise and after a re-acquisition. A
  // re-acquisition holds them for two words, because the word after it still
  // carries a detection from before.
  logic retry;

  assign restart = (idle && !o_cmd_pop) || retry || rearm_r;

  // Hard matches two words back, for the soft search's miss flags
  logic [NUM_TRACKS-1:0][LANES-1:0] match_late_r[SOFT_LAG];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      match_late_r <= '{default: '0};
    end else begin
      match_late_r[0] <= match;
      for (int stage = 1; stage < SOFT_LAG; stage++) begin
        match_late_r[stage] <= match_late_r[stage-1];
      end
    end
  end

  // Mark search over the tracks of one word
  logic [NUM_TRACKS-1:0] searched;
  logic [NUM_TRACKS-1:0][LANES-1:0] hit;
  logic found_any;
  logic [1:0] mark_lane;
  logic [NUM_TRACKS-1:0] miss;
  logic [COUNT_W-1:0] window_words_r;

  logic soft_window;

  assign soft_window = (window_count_r > COUNT_W'(SOFT_LAG)) &&
      (since_pop_r == SINCE_POP_W'(SOFT_FIRST_WORD));

  always_comb begin
    logic taken;
    searched  = detected_r & track_mask;
    found_any = 1'b0;
    mark_lane = '0;
    taken     = 1'b0;
    for (int track = 0; track < NUM_TRACKS; track++) begin
      hit[track] = searched[track] ? match[track] : '0;
    end
    if (soft_search) begin
      found_any = soft_window && (candidate != '0);
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        if (candidate[lane]) begin
          mark_lane = 2'(unsigned'(lane));
        end
      end
    end else begin
      for (int track = 0; track < NUM_TRACKS; track++) begin
        if (!taken && (hit[track] != '0)) begin
          taken     = 1'b1;
          found_any = 1'b1;
          for (int lane = LANES - 1; lane >= 0; lane--) begin
            if (hit[track][lane]) begin
              mark_lane = 2'(unsigned'(lane));
            end
          end
        end
      end
    end
    for (int track = 0; track < NUM_TRACKS; track++) begin
      miss[track] = track_mask[track] &&
          !(soft_search ? match_late_r[SOFT_LAG-1][track][mark_lane] : hit[track][mark_lane]);
    end
  end

  // Word checks
  logic data_done;
  logic gate_low;
  logic abort;
  logic window_over;
  logic window_fail;
  logic found;
  logic preamble_found;
  logic finish;
  logic capture_end;
  logic [STEP_W-1:0] last_data_step_r;
  logic [STEP_W-1:0] tail_step_r;

  assign data_done = (state_r == SEQ_DATA) && (word_step_r >= tail_step_r);
  assign gate_low = !word_gate;
  assign abort = !idle && !data_done && (gate_low || word_servo || word_lock_lost);
  assign window_over = (state_r == SEQ_SEARCH) && (window_count_r > window_words_r);
  assign window_fail = window_over && (retries_r >= o_zone.sync_retry_limit);
  assign retry = window_over && !window_fail && !abort;
  assign found = (state_r == SEQ_SEARCH) && !abort && !window_over && found_any;
  assign preamble_found = (state_r == SEQ_PREAMBLE) && !rearm_r && !abort &&
      ((detect & track_mask) != '0);
  assign finish = !idle && (data_done || abort || window_fail);
  assign capture_end    = (state_r == SEQ_DATA) && (word_step_r <= last_data_step_r) &&
                          (last_data_step_r - word_step_r < LANE_STEPS);

  // Words from the detection to the mark word
  logic [COUNT_W-1:0] mark_words;

  assign mark_words = soft_search ? window_count_r - COUNT_W'(SOFT_LAG) : window_count_r;

  // End token
  sector_end_t end_record;

  always_comb begin
    end_record                 = '0;
    end_record.slot            = slot_r;
    end_record.sync_fail       = window_fail || (gate_low && !data_done && (state_r != SEQ_DATA));
    end_record.abort_lock      = abort && word_lock_lost;
    end_record.abort_servo     = abort && word_servo;
    end_record.abort_read_gate = abort && gate_low && (state_r == SEQ_DATA);
    end_record.var_end         = captured_r ? var_end_r : word_var;
    end_record.mse             = captured_r ? mse_end_r : word_mse;
    end_record.sync_miss       = sync_miss_r;
    end_record.sync_offset     = sync_offset_r;
    end_record.sync_retries    = retries_r;
  end

  // Sequencer state
  always_ff @(posedge i_clk) begin
    if (seq_reset) begin
      state_r         <= SEQ_IDLE;
      previous_gate_r <= 1'b0;
      detected_r      <= '0;
      window_count_r  <= '0;
      word_step_r     <= '0;
      captured_r      <= 1'b0;
      var_end_r       <= '0;
      mse_end_r       <= '0;
      sync_miss_r     <= '0;
      sync_offset_r   <= '0;
      retries_r       <= '0;
      rearm_r         <= 1'b0;
      since_pop_r     <= '0;
    end else begin
      previous_gate_r <= word_gate;
      rearm_r         <= retry;
      if (o_cmd_pop) begin
        since_pop_r <= SINCE_POP_W'(1);
      end else if (since_pop_r != SINCE_POP_W'(SOFT_FIRST_WORD)) begin
        since_pop_r <= since_pop_r + 1'b1;
      end
      if (o_cmd_pop) begin
        state_r        <= SEQ_PREAMBLE;
        detected_r     <= '0;
        window_count_r <= '0;
        captured_r     <= 1'b0;
        sync_miss_r    <= '0;
        sync_offset_r  <= '0;
        retries_r      <= '0;
      end else if (finish) begin
        state_r <= SEQ_IDLE;
      end else if (preamble_found) begin
        state_r        <= SEQ_SEARCH;
        detected_r     <= detect & track_mask;
        window_count_r <= COUNT_W'(1);
      end else if (found) begin
        state_r <= SEQ_DATA;
        word_step_r <= LAST_MARK_STEP + LANE_STEPS - STEP_W'(mark_lane) +
            (soft_search ? SOFT_LAG_STEPS : '0);
        sync_miss_r <= miss;
        sync_offset_r <= (mark_words > COUNT_W'(unsigned'(1023))) ? '1 :
                         {mark_words[9:0], mark_lane};
      end else if (retry) begin
        state_r    <= SEQ_PREAMBLE;
        detected_r <= '0;
        retries_r  <= retries_r + 1'b1;
      end else if (state_r == SEQ_SEARCH) begin
        detected_r     <= detected_r | (detect & track_mask);
        window_count_r <= window_count_r + 1'b1;
      end else if (state_r == SEQ_DATA) begin
        word_step_r <= word_step_r + LANE_STEPS;
        if (capture_end) begin
          captured_r <= 1'b1;
          var_end_r  <= word_var;
          mse_end_r  <= word_mse;
        end
      end
    end
  end

  // Command capture, with the step bounds worked out once
  always_ff @(posedge i_clk) begin
    if (reset) begin
      cmd_r            <= '0;
      slot_r           <= '0;
      epoch_r          <= '0;
      o_zone           <= '0;
      last_data_step_r <= '0;
      tail_step_r      <= '0;
      window_words_r   <= '0;
    end else if (o_cmd_pop) begin
      cmd_r <= i_cmd;
      slot_r <= i_cmd_slot;
      epoch_r <= i_ctrl.epoch;
      o_zone <= i_cmd_zone;
      last_data_step_r <= i_cmd.data_len + STEP_W'(unsigned'(STEP_BIAS - 1));
      tail_step_r <= i_cmd.data_len + STEP_W'(unsigned'(STEP_BIAS + EDGE_STEPS));
      window_words_r   <= COUNT_W'(({1'b0, i_cmd_zone.preamble_len} +
                                    {1'b0, i_cmd_zone.sync_window}) >> 2);
    end
  end


  // Sequencer outputs
  logic active_r;
  logic end_pulse_r;
  logic preamble_r;
  logic sync_pulse_r;
  logic synced_r;
  logic nbr_use_r;
  logic [1:0] seed_set_r;
  logic [STEP_W-1:0] step_r;
  logic data_r;
  logic ev_cmd_empty_r;
  logic drained_r;

  logic [STEP_W-1:0] pulse_step;

  assign pulse_step = STEP_LOOKAHEAD - STEP_W'(mark_lane) + (soft_search ? SOFT_LAG_STEPS : '0);

  always_ff @(posedge i_clk) begin
    if (seq_reset) begin
      active_r       <= 1'b0;
      end_pulse_r    <= 1'b0;
      preamble_r     <= 1'b0;
      sync_pulse_r   <= 1'b0;
      synced_r       <= 1'b0;
      nbr_use_r      <= 1'b0;
      step_r         <= '0;
      data_r         <= 1'b0;
      ev_cmd_empty_r <= 1'b0;
    end else begin
      end_pulse_r    <= finish;
      sync_pulse_r   <= found;
      ev_cmd_empty_r <= idle && rise && i_ctrl.enable && !i_cmd_valid;
      if (o_cmd_pop) begin
        active_r   <= 1'b1;
        preamble_r <= 1'b0;
        synced_r   <= 1'b0;
        nbr_use_r  <= 1'b0;
        step_r     <= '0;
        data_r     <= 1'b0;
      end else if (end_pulse_r) begin
        active_r   <= 1'b0;
        preamble_r <= 1'b0;
        synced_r   <= 1'b0;
        nbr_use_r  <= 1'b0;
        step_r     <= '0;
        data_r     <= 1'b0;
      end else begin
        if (preamble_found) begin
          preamble_r <= 1'b1;
        end
        if (found) begin
          preamble_r <= 1'b0;
          synced_r   <= 1'b1;
          nbr_use_r  <= cmd_r.nbr_enable && i_nbr_complete[slot_r];
          step_r     <= pulse_step;
          data_r     <= pulse_step <= last_data_step_r;
        end else if (synced_r) begin
          step_r <= step_r + LANE_STEPS;
          data_r <= STEP_W'(step_r + LANE_STEPS) <= last_data_step_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_set_r <= '0;
      drained_r  <= 1'b0;
    end else begin
      drained_r <= i_drain;
      if (i_reader_failed[0]) begin
        seed_set_r <= 2'd1;
      end else if (i_reader_failed[1]) begin
        seed_set_r <= 2'd2;
      end else if (i_reader_failed[2]) begin
        seed_set_r <= 2'd3;
      end else begin
        seed_set_r <= 2'd0;
      end
    end
  end

  // The end pulse cycle is kept out of the sector, so active always falls for at
  // least one cycle between two sectors, even back to back.
  logic in_sector;

  assign in_sector = active_r && !end_pulse_r;

  always_comb begin
    o_seq            = '0;
    o_seq.active     = in_sector;
    o_seq.mode       = cmd_r.mode;
    o_seq.slot       = slot_r;
    o_seq.preamble   = in_sector && preamble_r;
    // The data flag comes straight from a flop, because the front end's gain
    // loop selects its error with it in the same cycle
    o_seq.data       = in_sector && data_r;
    o_seq.sync_pulse = sync_pulse_r;
    o_seq.end_pulse  = end_pulse_r;
    o_seq.nbr_use    = in_sector && nbr_use_r;
    o_seq.seed_set   = seed_set_r;
    o_seq.step       = in_sector ? step_r : '0;
  end

  assign o_ev_cmd_empty = ev_cmd_empty_r;
  assign o_drained      = drained_r;

  // Variance at sync with the zone's floor
  // The preamble shows the noise but little of the FIR's misfit on data (on the
  // top track of three, the ITI of the track above), so firmware sets a floor.
  logic [NUM_TRACKS-1:0][VAR_W-1:0] var_floor;
  logic [NUM_TRACKS-1:0][VAR_W-1:0] sync_var;

  always_comb begin
    for (int t = 0; t < NUM_TRACKS; t++) begin
      var_floor[t] = VAR_W'(o_zone.var_floor[t]) << VAR_FLOOR_SHIFT;
      sync_var[t]  = (word_var[t] < var_floor[t]) ? var_floor[t] : word_var[t];
    end
  end

  // Start record, built when the mark is found
  sector_start_t start_record_r;
  logic [1:0] start_lane_r;
  logic [START_STAGES-1:0] start_pipe_r;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      start_record_r <= '0;
      start_lane_r   <= '0;
    end else if (found) begin
      start_record_r.slot <= slot_r;
      start_record_r.cmd <= cmd_r;
      start_record_r.epoch <= epoch_r;
      start_record_r.target_own <= o_zone.target_own;
      start_record_r.target_iti <= o_zone.target_iti;
      start_record_r.var_sync <= sync_var;
      start_record_r.nbr_in_time <= cmd_r.nbr_enable && i_nbr_complete[slot_r];
      start_record_r.edge_bits <= edge_bits(
          o_zone.sync_pattern, sync_len, o_zone.preamble_len[1:0], cmd_r.data_len[1:0]
      );
      start_lane_r <= mark_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_reset) begin
      start_pipe_r <= '0;
    end else begin
      start_pipe_r <= {start_pipe_r[START_STAGES-2:0], found};
    end
  end

  // Known bits of the format: the mark before the data, the 2T pattern elsewhere
  function automatic edge_bits_t edge_bits(
      input logic [SYNC_MAX-1:0] pattern, input logic [5:0] mark_len,
      input logic [1:0] preamble_phase, input logic [1:0] length_phase);
    logic [1:0] phase;
    edge_bits = '0;
    for (int index = 0; index < NBR_EDGE_PRE; index++) begin
      int step;
      step = STEP_BIAS - NBR_EDGE_PRE + index;
      if (step >= STEP_BIAS - int'(mark_len)) begin
        edge_bits.pre[index] = pattern[STEP_BIAS-1-step];
      end else begin
        phase                = 2'(unsigned'(step)) + mark_len[1:0] + preamble_phase;
        edge_bits.pre[index] = (phase < 2'd2);
      end
    end
    for (int index = 0; index < EDGE_STEPS; index++) begin
      phase                 = length_phase + 2'(unsigned'(index)) + mark_len[1:0] + preamble_phase;
      edge_bits.post[index] = (phase < 2'd2);
    end
  endfunction

  // End token timing, to the writer's end word
  logic [TOKEN_STAGES-1:0] token_pipe_r;

  always_ff @(posedge i_clk) begin
    if (seq_reset) begin
      token_pipe_r <= '0;
    end else begin
      token_pipe_r <= {token_pipe_r[TOKEN_STAGES-2:0], finish};
    end
  end

  assign o_finish      = finish;
  assign o_finish_data = (state_r == SEQ_DATA);
  assign o_end_record  = end_record;
  assign o_end_due     = token_pipe_r[TOKEN_STAGES-1];
  assign o_end_next    = token_pipe_r[TOKEN_STAGES-2];

  // Start records of sectors that never found the mark
  always_comb begin
    o_early_record            = '0;
    o_early_record.slot       = slot_r;
    o_early_record.cmd        = cmd_r;
    o_early_record.epoch      = epoch_r;
    o_early_record.target_own = o_zone.target_own;
    o_early_record.target_iti = o_zone.target_iti;
  end

  // Writer start
  // With the soft search the mark word is two words older than the found word,
  // and the writer arms two cycles earlier to keep its timing to the mark.
  assign o_start = soft_search ? start_pipe_r[START_STAGES-1-SOFT_LAG] :
                                 start_pipe_r[START_STAGES-1];

  // Records and counts for the writer
  assign o_start_record = start_record_r;
  assign o_mark_lane = start_lane_r;
  assign o_write_count = (cmd_r.data_len >> 2) + STEP_W'(unsigned'(2 * EDGE_STEPS / LANES));
  assign o_sync_miss = sync_miss_r;
  assign o_sync_offset = sync_offset_r;
  assign o_sync_retries = retries_r;

  // Open sectors: popped and not yet ended by the sequencer
  logic open_sector_r;

  always_ff @(posedge i_clk) begin
    if (seq_reset) begin
      open_sector_r <= 1'b0;
    end else if (o_cmd_pop) begin
      open_sector_r <= 1'b1;
    end else if (finish) begin
      open_sector_r <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_data_flag :
  assert property (@(posedge i_clk) disable iff (seq_reset)
    data_r == (synced_r && (step_r <= last_data_step_r)));

  a_pop_when_idle :
  assert property (@(posedge i_clk) disable iff (seq_reset) o_cmd_pop |-> !open_sector_r);

  a_one_pop_per_sector :
  assert property (@(posedge i_clk) disable iff (seq_reset) o_cmd_pop |=> !o_cmd_pop);

  a_found_once :
  assert property (@(posedge i_clk) disable iff (seq_reset) found |-> !synced_r);

  a_valid_in_sector :
  assert property (@(posedge i_clk) disable iff (seq_reset)
                   (state_r == SEQ_DATA) && !word_servo && word_gate |-> word_valid);

  a_retries_bound :
  assert property (@(posedge i_clk) disable iff (seq_reset)
                   !idle |-> retries_r <= o_zone.sync_retry_limit);

  a_retry_not_found :
  assert property (@(posedge i_clk) disable iff (seq_reset) retry |-> !found && !finish);

  a_soft_after_pop :
  assert property (@(posedge i_clk) disable iff (seq_reset)
                   found && soft_search |-> since_pop_r == SINCE_POP_W'(SOFT_FIRST_WORD));
`endif

endmodule
