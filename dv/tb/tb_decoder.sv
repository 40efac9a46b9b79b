// Decoder stand-in: LLR sink with a programmable TREADY pattern and an
// a-priori source that plays queued beats after a delay or after the pass
// they answer
module tb_decoder
  import sbr_pkg::*;
  import tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_llr_tvalid,
    output logic                  o_llr_tready,
    input  logic                  i_llr_tlast,
    input  logic [LLR_USER_W-1:0] i_llr_tuser,
    output logic                  o_apr_tvalid,
    input  logic                  i_apr_tready,
    output logic [  STREAM_W-1:0] o_apr_tdata,
    output logic                  o_apr_tlast,
    output logic [APR_USER_W-1:0] o_apr_tuser
);

  typedef struct {
    logic [STREAM_W-1:0]   data;
    logic [APR_USER_W-1:0] user;
    logic                  last;
    int                    index;
    longint                release_cycle;
  } apr_beat_t;

  typedef struct {
    longint from_cycle;
    longint until_cycle;
  } ready_gap_t;

  typedef struct {
    int     tag;
    longint beats;
    int     cycles;
  } beat_hold_t;

  typedef struct {
    int index;
    int tag;
    int epoch;
    int tracks;
    int iteration;
    int delay;
    int mode;
    int magnitude;
  } apr_answer_t;

  // TREADY pattern: random keeps ready_percent high, periodic is ready_on
  // cycles high then ready_off low
  ready_mode_e ready_mode = READY_ALWAYS;
  int ready_percent = 100;
  int ready_on = 1;
  int ready_off = 0;

  // Holds tied to a tag's beat count: TREADY goes low for the given cycles from
  // the cycle after that beat is taken, on top of whatever the pattern gives
  beat_hold_t beat_holds[$];
  ready_gap_t beat_gaps[$];

  // A-priori pacing. With apr_deadline N > 0, beat k of an answer goes at
  // the latest N k cycles after the answer's first beat, whatever apr_gap draws.
  int apr_gap_percent = 0;
  int apr_period = 1;
  int apr_deadline = 0;
  longint apr_next_cycle = 0;
  longint apr_answer_start = 0;

  // Answers that wait for the end of a sector's first pass (iteration 0) or
  // of one of its iteration passes
  apr_answer_t apr_answers[$];

  // Passes seen to their end, by tag, epoch and iteration: the tracks whose
  // final packet has closed and the cycle of the latest of those beats
  int pass_tracks[int];
  longint pass_end[int];

  // The same ends track by track for the script's wait_pass, which needs them
  // whether or not an answer has taken the pass: the cycle of the edge that
  // took each track's closing beat, by pass key and track
  longint final_close[int];

  // Written bits of the a-priori answers, set by the script
  tb_media media;

  apr_beat_t apr_queue[$];
  longint cycle = 0;
  longint llr_beats = 0;
  longint llr_packets = 0;
  longint tag_beats[int];
  longint apr_beats = 0;
  int unsigned seed = 32'h2468_ace1;

  function automatic int unsigned draw(int unsigned range);
    seed = seed * 32'd1664525 + 32'd1013904223;
    return (range == 0) ? 0 : (seed >> 8) % range;
  endfunction

  function automatic int pass_key(int tag, int epoch, int iteration);
    return (tag * 4 + epoch) * 4 + iteration;
  endfunction

  function automatic void set_ready(ready_mode_e mode, int first, int second);
    ready_mode = mode;
    case (mode)
      READY_RANDOM: ready_percent = first;
      READY_PERIODIC: begin
        ready_on  = first;
        ready_off = second;
      end
      READY_ALWAYS: ;
      default:      $fatal(1, "llr_ready: unknown TREADY pattern %0d", int'(mode));
    endcase
  endfunction

  function automatic void queue_apr(logic [STREAM_W-1:0] data, logic [APR_USER_W-1:0] user,
                                    bit last, int index, longint release_cycle);
    apr_beat_t beat;
    beat.data          = data;
    beat.user          = user;
    beat.last          = last;
    beat.index         = index;
    beat.release_cycle = release_cycle;
    apr_queue.push_back(beat);
  endfunction

  // A-priori beats of a recorded sector: 16 steps of every track in the mask
  // next to each other, TLAST on the sector's last beat. Mode 0 sends the
  // written bits with magnitude, 1 the wrong sign, 2 zero, 3 a random value.
  function automatic void queue_apriori(int index, int tag, int epoch, int tracks,
                                        longint release_cycle, int mode, int magnitude,
                                        int retry = 0);
    tb_sector sector = media.sectors[index];
    int last_track = 0;
    int beat = 0;
    for (int track = 0; track < NUM_TRACKS; track++) if (tracks[track]) last_track = track;
    for (int step = 0; step < sector.data_len; step += BEAT_LLRS) begin
      for (int track = 0; track < NUM_TRACKS; track++) begin
        logic [STREAM_W-1:0] data;
        apr_user_t user = '0;
        if (!tracks[track]) continue;
        for (int i = 0; i < BEAT_LLRS; i++) begin
          int value = 0;
          bit written = media.data_bit(sector, track + 1, step + i);
          case (mode)
            0:       value = written ? -magnitude : magnitude;
            1:       value = written ? magnitude : -magnitude;
            3:       value = int'(media.data_rng.below(2 * magnitude + 1)) - magnitude;
            default: value = 0;
          endcase
          data[LLR_W*i+:LLR_W] = LLR_W'(value);
        end
        user.tag   = TAG_W'(tag);
        user.epoch = EPOCH_W'(epoch);
        user.track = 2'(track);
        user.step  = STEP_W'(step);
        user.retry = 2'(retry);
        queue_apr(data, user, step + BEAT_LLRS >= sector.data_len && track == last_track, beat,
                  release_cycle);
        beat++;
      end
    end
  endfunction

  function automatic void answer_after(int index, int tag, int epoch, int tracks, int iteration,
                                       int delay, int mode, int magnitude);
    apr_answers.push_back('{index, tag, epoch, tracks, iteration, delay, mode, magnitude});
  endfunction

  // Pass ends are taken from the ports here, in the source's own block, so
  // that an answer due in the cycle after the last beat is queued before the
  // source decides what to offer in that cycle
  function automatic void note_pass_end();
    llr_user_t user;
    int key;
    user = llr_user_t'(i_llr_tuser);
    key  = pass_key(int'(user.tag), int'(user.epoch), int'(user.iteration));
    if (!(i_llr_tvalid && o_llr_tready && i_llr_tlast && user.final_packet) || user.abort) return;
    if (user.pass != PASS_FIRST && user.pass != PASS_ITER) return;
    final_close[key*NUM_TRACKS+int'(user.track)] = cycle;
    pass_tracks[key] = (pass_tracks.exists(key) ? pass_tracks[key] : 0) | (1 << user.track);
    pass_end[key] = cycle;
  endfunction

  // Cycle of the edge that took the last closing beat of a pass on the
  // tracks in the mask, or -1 while one of them has not closed
  function automatic longint pass_closed(int tag, int epoch, int tracks, int iteration);
    int key = pass_key(tag, epoch, iteration) * NUM_TRACKS;
    longint last = -1;
    for (int track = 0; track < NUM_TRACKS; track++) begin
      if (!tracks[track]) continue;
      if (!final_close.exists(key + track)) return -1;
      if (final_close[key+track] > last) last = final_close[key+track];
    end
    return last;
  endfunction

  // Forgets those ends once the script has waited for them, so that a later
  // sector with the same tag and epoch is waited for afresh
  function automatic void forget_pass(int tag, int epoch, int tracks, int iteration);
    int key = pass_key(tag, epoch, iteration) * NUM_TRACKS;
    for (int track = 0; track < NUM_TRACKS; track++) begin
      if (tracks[track]) final_close.delete(key + track);
    end
  endfunction

  // An answer is queued once every track in its mask has closed its final
  // packet of the pass it follows, and its first beat is offered delay cycles
  // after the last of those beats was taken
  function automatic void queue_answers();
    for (int i = 0; i < apr_answers.size(); i++) begin
      apr_answer_t answer;
      int key;
      int closed;
      answer = apr_answers[i];
      key    = pass_key(answer.tag, answer.epoch, answer.iteration);
      closed = pass_tracks.exists(key) ? pass_tracks[key] : 0;
      if ((closed & answer.tracks) == answer.tracks) begin
        queue_apriori(answer.index, answer.tag, answer.epoch, answer.tracks,
                      pass_end[key] + longint'(answer.delay), answer.mode, answer.magnitude);
        pass_tracks.delete(key);
        apr_answers.delete(i);
        i--;
      end
    end
  endfunction

  function automatic void hold_after(int tag, longint beats, int cycles);
    beat_hold_t hold;
    hold.tag    = tag;
    hold.beats  = beats;
    hold.cycles = cycles;
    beat_holds.push_back(hold);
  endfunction

  function automatic void plan_beat_holds(int tag, longint start);
    ready_gap_t gap;
    for (int i = 0; i < beat_holds.size(); i++) begin
      if (beat_holds[i].tag == tag && beat_holds[i].beats == tag_beats[tag]) begin
        gap.from_cycle  = start;
        gap.until_cycle = start + longint'(beat_holds[i].cycles);
        beat_gaps.push_back(gap);
        beat_holds.delete(i);
        i--;
      end
    end
  endfunction

  function automatic bit beat_held(longint at);
    foreach (beat_gaps[i]) begin
      if (at >= beat_gaps[i].from_cycle && at < beat_gaps[i].until_cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  // TREADY for the edge after this one
  function automatic bit ready_next();
    if (beat_held(cycle + 1)) return 1'b0;
    case (ready_mode)
      READY_RANDOM:   return draw(100) < ready_percent;
      READY_PERIODIC: return (cycle % longint'(ready_on + ready_off)) < longint'(ready_on);
      default:        return 1'b1;
    endcase
  endfunction

  // LLR sink
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_llr_tready <= 1'b0;
    end else begin
      if (i_llr_tvalid && o_llr_tready) begin
        llr_user_t user;
        user = llr_user_t'(i_llr_tuser);
        llr_beats++;
        tag_beats[int'(user.tag)] = tag_beats.exists(int'(user.tag)) ?
            tag_beats[int'(user.tag)] + 1 : 1;
        plan_beat_holds(int'(user.tag), cycle + 1);
        if (i_llr_tlast) llr_packets++;
      end
      o_llr_tready <= ready_next();
    end
    cycle <= cycle + 1;
  end

  // A-priori source. A hardware reset drops what is queued, because the
  // decoder and the block share their reset.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      apr_queue.delete();
      apr_next_cycle = 0;
      o_apr_tvalid <= 1'b0;
      o_apr_tdata  <= '0;
      o_apr_tlast  <= 1'b0;
      o_apr_tuser  <= '0;
    end else begin
      bit sent;
      bit go;
      sent = o_apr_tvalid && i_apr_tready;
      if (sent) begin
        apr_beats++;
        void'(apr_queue.pop_front());
      end
      note_pass_end();
      queue_answers();
      if (!o_apr_tvalid || sent) begin
        go = apr_queue.size() > 0 && cycle + 1 >= apr_queue[0].release_cycle &&
            cycle + 1 >= apr_next_cycle;
        if (go && draw(100) < apr_gap_percent) begin
          go = apr_deadline > 0 && apr_queue[0].index > 0 &&
              cycle + 1 >= apr_answer_start + longint'(apr_deadline * apr_queue[0].index);
        end
        if (go) begin
          if (apr_queue[0].index == 0) apr_answer_start = cycle + 1;
          apr_next_cycle = cycle + 1 + longint'(apr_period);
          o_apr_tvalid <= 1'b1;
          o_apr_tdata  <= apr_queue[0].data;
          o_apr_tlast  <= apr_queue[0].last;
          o_apr_tuser  <= apr_queue[0].user;
        end else begin
          o_apr_tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
