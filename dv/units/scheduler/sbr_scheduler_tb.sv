// Self-checking testbench of the window scheduler with stand-ins for its neighbors
module sbr_scheduler_tb;

  import sbr_pkg::*;

  localparam int NUM_CTX = NUM_LANES * NUM_CONTEXTS;
  localparam int MAX_SECTORS = 64;
  localparam int RETRY_PASS = 8;
  localparam int TIMEOUT = 2000000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int ERROR_LIMIT = 10;
  // The main loop stops at TIMEOUT and lists the unfinished sectors, so the
  // watchdog sits above it and only catches a wait outside the loop
  localparam longint CYCLE_LIMIT = 3_000_000;

  `include "dv/units/sbr_unit_checks.svh"

  logic                                            clear;
  logic                                            drain;
  logic                                            drained;
  ctrl_t                                           ctrl;
  logic                                            start_valid;
  sector_start_t                                   start;
  logic                                            end_valid;
  sector_end_t                                     sector_end;
  logic                                            slot_free_valid;
  logic          [   SLOT_W-1:0]                   slot_free;
  logic                                            slot_take;
  logic                                            policy_valid;
  logic          [   SLOT_W-1:0]                   policy_slot;
  retry_policy_t                                   policy;
  logic                                            retry_valid;
  retry_t                                          retry;
  logic                                            retry_ready;
  logic          [NUM_SLOTS-1:0][      STEP_W-1:0] buf_written;
  logic          [NUM_SLOTS-1:0][      STEP_W-1:0] apr_avail;
  logic          [NUM_SLOTS-1:0][      STEP_W-1:0] nbr_error_bits;
  sector_cfg_t   [NUM_SLOTS-1:0]                   cfg;
  logic          [NUM_LANES-1:0]                   issue_valid;
  logic                                            issue_ctx;
  win_desc_t                                       issue_desc;
  logic          [NUM_LANES-1:0][NUM_CONTEXTS-1:0] ctx_done;
  logic                                            retire_valid;
  win_desc_t                                       retire_desc;
  logic                                            rslot_free_valid;
  logic          [  RSLOT_W-1:0]                   rslot_free;
  logic                                            sent_valid;
  win_desc_t                                       sent_desc;
  logic          [         15:0]                   sent_quality;
  logic          [NUM_LANES-1:0]                   dec_write_valid;
  logic          [NUM_LANES-1:0][      SLOT_W-1:0] dec_write_slot;
  logic          [NUM_LANES-1:0][      STEP_W-1:0] dec_write_step;
  logic          [NUM_LANES-1:0]                   dec_write_bit;
  logic          [  NUM_REQ-1:0]                   dec_rd_valid;
  logic          [  NUM_REQ-1:0][      SLOT_W-1:0] dec_rd_slot;
  logic          [  NUM_REQ-1:0][      WORD_W-1:0] dec_rd_word;
  logic          [  NUM_REQ-1:0]                   dec_rd_ready;
  logic          [  NUM_REQ-1:0]                   dec_rdata_valid;
  logic          [  NUM_REQ-1:0][  WORD_STEPS-1:0] dec_rdata;
  logic          [  NUM_REQ-1:0]                   dec_rdata_pop;
  logic                                            release_valid;
  logic          [   SLOT_W-1:0]                   release_slot;
  logic          [   STEP_W-1:0]                   release_step;
  logic                                            status_valid;
  status_t                                         status;
  logic                                            status_ready;
  logic                                            ev_retry_reject;

  sbr_scheduler dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained),
      .i_ctrl              (ctrl),
      .i_sector_start_valid(start_valid),
      .i_sector_start      (start),
      .i_sector_end_valid  (end_valid),
      .i_sector_end        (sector_end),
      .o_slot_free_valid   (slot_free_valid),
      .o_slot_free         (slot_free),
      .i_slot_take         (slot_take),
      .i_policy_valid      (policy_valid),
      .i_policy_slot       (policy_slot),
      .i_policy            (policy),
      .i_retry_valid       (retry_valid),
      .i_retry             (retry),
      .o_retry_ready       (retry_ready),
      .i_buf_written       (buf_written),
      .i_apr_avail         (apr_avail),
      .i_nbr_error_bits    (nbr_error_bits),
      .o_sector_cfg        (cfg),
      .o_issue_valid       (issue_valid),
      .o_issue_ctx         (issue_ctx),
      .o_issue_desc        (issue_desc),
      .i_ctx_done          (ctx_done),
      .o_retire_valid      (retire_valid),
      .o_retire_desc       (retire_desc),
      .i_rslot_free_valid  (rslot_free_valid),
      .i_rslot_free        (rslot_free),
      .i_window_sent_valid (sent_valid),
      .i_window_sent_desc  (sent_desc),
      .i_window_quality    (sent_quality),
      .i_dec_write_valid   (dec_write_valid),
      .i_dec_write_slot    (dec_write_slot),
      .i_dec_write_step    (dec_write_step),
      .i_dec_write_bit     (dec_write_bit),
      .i_dec_rd_valid      (dec_rd_valid),
      .i_dec_rd_slot       (dec_rd_slot),
      .i_dec_rd_word       (dec_rd_word),
      .o_dec_rd_ready      (dec_rd_ready),
      .o_dec_rdata_valid   (dec_rdata_valid),
      .o_dec_rdata         (dec_rdata),
      .i_dec_rdata_pop     (dec_rdata_pop),
      .o_release_valid     (release_valid),
      .o_release_slot      (release_slot),
      .o_release_step      (release_step),
      .o_status_valid      (status_valid),
      .o_status            (status),
      .i_status_ready      (status_ready),
      .o_ev_retry_reject   (ev_retry_reject)
  );

  // Sector plan and progress
  typedef struct {
    int            tag;
    int            slot;
    mode_e         mode;
    int            len;
    int            iterations;
    bit            hold;
    bit            nbr;
    int            abort_at;        // -1: none
    int            written_stop;    // buffer stops here after an overflow, -1: none
    int            end_eff;
    bit            aborted;
    int            nbr_errors;
    int            sync_retries;
    int            next_pass;       // 0 first, 1.. iterations, RETRY_PASS retry
    bit            started;
    bit            ended;
    bit            done;
    bit            held;
    mode_e         retry_mode;
    bit            retry_apriori;
    int            llr_scale;
    retry_policy_t policy;
    bit            send_policy;
    int            retries_done;
    mode_e         expect_mode;
    int            expect_scale;
    bit            expect_apriori;
    int            quality;
    int            released;
    int            finals;
  } sector_t;

  sector_t sectors     [MAX_SECTORS];
  int      num_sectors;
  int      slot_owner  [  NUM_SLOTS];  // sector in the slot, -1 free

  // Windows issued in the running pass, per slot and kind
  typedef struct {
    int        lane;
    int        ctx;
    win_desc_t desc;
    bit        done;
    bit        sent;
  } window_t;

  window_t windows      [NUM_SLOTS] [   2] [$];
  int      issued_count [NUM_SLOTS] [   2];
  int      sent_count   [NUM_SLOTS] [   2];
  int      apr_avail_now[NUM_SLOTS];
  int      apr_delay    [NUM_SLOTS];
  int      apr_seen_done[NUM_SLOTS];
  bit      apr_running  [NUM_SLOTS];
  bit      dec_complete [NUM_SLOTS] [4096];

  // Engine contexts
  typedef struct {
    bit        busy;
    win_desc_t desc;
    int        step;
    int        sector;
    int        next_word;
    int        last_word;
    int        outstanding;
    bit        have[4096];
  } context_t;

  context_t contexts                                               [     NUM_CTX];
  bit       rslot_held                                             [RETIRE_SLOTS];

  string    test_name;
  int       seed;
  int       cycle;
  int       statuses;
  int       rejects_expected;
  int       rejects_seen;
  int       windows_total;
  int       retries_run                                            [           4];
  int       retries_apriori;
  bit       draining;
  int       drain_start;
  int       drain_after;

  // Media stand-in
  int       media_sector;
  int       media_state;  // 0 idle, 1 slot taken, 2 writing, 3 gap
  int       media_timer;
  int       media_slot;

  // Reference rules, written out again from the documents
  function automatic bit decision_of(int tag, int step);
    int unsigned mix;
    mix = tag * 32'd2654435761 ^ step * 32'd2246822519;
    mix = mix ^ (mix >> 15);
    return mix[7];
  endfunction

  function automatic int core_len(bit upper, int index);
    return (upper && index == 0) ? WIN_CORE + UPPER_OFFSET : WIN_CORE;
  endfunction

  function automatic int pass_kinds(mode_e mode);
    return (mode == MODE_THREE) ? 2 : 1;
  endfunction

  // Number of windows of a kind that a pass issues
  function automatic int expected_windows(int sector, bit upper);
    int first;
    int count;
    int data_end;
    data_end = STEP_BIAS + sectors[sector].len;
    first    = STEP_BIAS;
    count    = 0;
    while (first < data_end) begin
      if (sectors[sector].aborted && first >= sectors[sector].end_eff) break;
      first += core_len(upper, count);
      count++;
    end
    return count;
  endfunction

  function automatic mode_e pass_mode(int sector);
    return (sectors[sector].next_pass == RETRY_PASS) ? sectors[sector].expect_mode :
        sectors[sector].mode;
  endfunction

  // Retry policy: retries allowed, and whether the hold ends after the last
  function automatic int retry_limit(int sector);
    return (sectors[sector].policy.retries == 0) ? 1 : int'(sectors[sector].policy.retries);
  endfunction

  function automatic bit hold_ends(int sector);
    return sectors[sector].retries_done >= retry_limit(sector) && !sectors[sector].policy.keep;
  endfunction

  // Mode, scale and a-priori input of the next retry, from the policy's action
  task automatic plan_retry(int sector);
    sector_t plan;
    plan = sectors[sector];
    case (plan.policy.action[plan.retries_done])
      RETRY_THREE: begin
        sectors[sector].expect_mode    = MODE_THREE;
        sectors[sector].expect_scale   = plan.llr_scale;
        sectors[sector].expect_apriori = 1'b0;
      end
      RETRY_SCALE: begin
        sectors[sector].expect_mode    = plan.mode;
        sectors[sector].expect_scale   = plan.policy.scale;
        sectors[sector].expect_apriori = 1'b0;
      end
      RETRY_APRIORI: begin
        sectors[sector].expect_mode    = plan.mode;
        sectors[sector].expect_scale   = plan.llr_scale;
        sectors[sector].expect_apriori = 1'b1;
      end
      default: begin
        sectors[sector].expect_mode    = plan.retry_mode;
        sectors[sector].expect_scale   = $urandom_range(0, 15);
        sectors[sector].expect_apriori = plan.retry_apriori;
      end
    endcase
    if (plan.aborted) sectors[sector].expect_apriori = 1'b0;
    retries_run[plan.policy.action[plan.retries_done]]++;
    retries_apriori += sectors[sector].expect_apriori;
    sectors[sector].retries_done++;
  endtask

  // Known words are loaded by the store itself
  task automatic mark_edges(int slot, int len);
    for (int word = 1; word <= 3; word++) dec_complete[slot][word] = 1'b1;
    dec_complete[slot][(STEP_BIAS+len)/WORD_STEPS]   = 1'b1;
    dec_complete[slot][(STEP_BIAS+len)/WORD_STEPS+1] = 1'b1;
  endtask

  // Checks on one issued window
  task automatic check_issue(int lane, int ctx, win_desc_t desc);
    int slot;
    int sector;
    int kind;
    int index;
    int first;
    int data_end;
    mode_e mode;
    slot   = desc.slot;
    sector = slot_owner[slot];
    kind   = (desc.sub == SUB_UPPER);
    if (sector < 0) begin
      fail($sformatf("window issued for empty slot %0d", slot));
      return;
    end
    mode     = pass_mode(sector);
    data_end = STEP_BIAS + sectors[sector].len;
    index    = issued_count[slot][kind];

    // Tiling
    first    = STEP_BIAS;
    for (int previous = 0; previous < index; previous++) first += core_len(kind, previous);
    if (desc.core_first != first) begin
      fail($sformatf(
           "slot %0d kind %0d window %0d core starts at %0d, expected %0d",
           slot,
           kind,
           index,
           desc.core_first,
           first
           ));
    end
    if (desc.core_last != ((first + core_len(
            kind, index
        ) >= data_end) ? data_end - 1 : first + core_len(
            kind, index
        ) - 1)) begin
      fail($sformatf("slot %0d window %0d core ends at %0d", slot, index, desc.core_last));
    end
    if (desc.first_step != desc.core_first - WIN_WARM || desc.last_step != desc.core_last + WIN_WARM)
    begin
      fail("warm-up span wrong");
    end
    if (desc.last_window != (first + core_len(kind, index) >= data_end)) fail("last flag wrong");
    if (sectors[sector].aborted && first >= sectors[sector].end_eff) begin
      fail($sformatf("window at %0d issued past the end step %0d", first, sectors[sector].end_eff));
    end

    // Descriptor fields
    if (sectors[sector].next_pass == 0 && desc.pass != PASS_FIRST) fail("pass field wrong");
    if (sectors[sector].next_pass == RETRY_PASS && (desc.pass != PASS_RETRY ||
                                                    int'(desc.iteration) != sectors[sector].retries_done))
    begin
      fail("retry pass or number wrong");
    end
    if (sectors[sector].next_pass > 0 && sectors[sector].next_pass < RETRY_PASS &&
        (desc.pass != PASS_ITER || int'(desc.iteration) != sectors[sector].next_pass)) begin
      fail("iteration field wrong");
    end
    if (sectors[sector].next_pass == RETRY_PASS) begin
      if (desc.apriori != sectors[sector].expect_apriori) fail("retry apriori flag wrong");
      if (int'(cfg[slot].llr_scale) != sectors[sector].expect_scale) fail("retry LLR scale wrong");
      if (int'(cfg[slot].apr_retry) != (sectors[sector].expect_apriori ?
                                        sectors[sector].retries_done : 0)) begin
        fail("apr_retry wrong");
      end
    end else begin
      if (desc.apriori != (desc.pass == PASS_ITER)) fail("apriori flag wrong");
      if (int'(cfg[slot].llr_scale) != sectors[sector].llr_scale) fail("LLR scale wrong");
      if (cfg[slot].apr_retry != '0) fail("apr_retry set outside a retry");
    end
    case (mode)
      MODE_ONE: if (desc.sub != SUB_SINGLE || desc.out_tracks != 3'b001) fail("one-track fields");
      MODE_TWO: if (desc.sub != SUB_PAIR || desc.out_tracks != 3'b011) fail("two-track fields");
      default: begin
        if (kind == 0 && (desc.sub != SUB_LOWER || desc.out_tracks != 3'b001)) fail("lower fields");
        if (kind == 1 && (desc.out_tracks != 3'b110 || desc.track_low != 2'd1 ||
                          desc.iti != ITI_DECIDED)) begin
          fail("upper fields");
        end
      end
    endcase
    if (kind == 0 && desc.iti != (sectors[sector].nbr ? ITI_KNOWN : ITI_NONE)) fail("iti wrong");

    // Dependencies
    if (desc.pass == PASS_FIRST && kind == 0 && int'(buf_written[slot]) <= first) begin
      fail($sformatf(
           "first-pass window at %0d issued with only %0d written", first, buf_written[slot]));
    end
    if (desc.apriori) begin
      int need;
      need = (desc.last_step + 1 < data_end) ? desc.last_step + 1 : data_end;
      if (apr_avail_now[slot] < need) fail("iteration window issued before its a-priori data");
    end
    if (kind == 1) begin
      if (issued_count[slot][0] < index + 2 && issued_count[slot][0] < expected_windows(
              sector, 0
          )) begin
        fail($sformatf("upper window %0d issued before lower window %0d", index, index + 1));
      end
      if (!dec_complete[slot][(desc.first_step - 2) / WORD_STEPS] ||
          !dec_complete[slot][desc.first_step / WORD_STEPS]) begin
        fail($sformatf("upper window %0d issued before its first decisions", index));
      end
    end

    // Resources
    if (contexts[lane*NUM_CONTEXTS+ctx].busy) fail("context issued while busy");
    if (rslot_held[desc.rslot]) fail($sformatf("retirement slot %0d reused", desc.rslot));
    rslot_held[desc.rslot] = 1'b1;
    windows[slot][kind].push_back('{lane: lane, ctx: ctx, desc: desc, done: 0, sent: 0});
    issued_count[slot][kind]++;
    windows_total++;
  endtask

  // Expected status of the pass that just completed
  task automatic check_status(status_t record);
    int sector;
    int slot;
    sector = -1;
    for (int candidate = 0; candidate < num_sectors; candidate++) begin
      if (sectors[candidate].started && !sectors[candidate].done &&
          sectors[candidate].tag == int'(record.tag)) begin
        sector = candidate;
      end
    end
    if (sector < 0) begin
      fail($sformatf("status for unknown tag %0d", record.tag));
      return;
    end
    slot = sectors[sector].slot;
    statuses++;
    if ($test$plusargs("trace"))
      $display("cycle %0d status tag %0d pass %0d", cycle, record.tag, record.pass);
    if (!sectors[sector].ended) fail("status before the sector ended");
    for (int kind = 0; kind < pass_kinds(pass_mode(sector)); kind++) begin
      if (issued_count[slot][kind] != expected_windows(sector, kind[0])) begin
        fail($sformatf(
             "tag %0d kind %0d: %0d windows issued, expected %0d",
             record.tag,
             kind,
             issued_count[slot][kind],
             expected_windows(
                 sector, kind[0]
             )
             ));
      end
      if (sent_count[slot][kind] != issued_count[slot][kind]) fail("status before all sent");
    end
    case (sectors[sector].next_pass)
      0: if (record.pass != PASS_FIRST) fail("status pass should be first");
      RETRY_PASS: begin
        if (record.pass != PASS_RETRY || int'(record.iteration) != sectors[sector].retries_done)
          fail("status of a retry wrong");
      end
      default: begin
        if (record.pass != PASS_ITER || int'(record.iteration) != sectors[sector].next_pass) begin
          fail("status iteration wrong");
        end
      end
    endcase
    if (int'(record.end_step) != sectors[sector].end_eff) begin
      fail($sformatf("status end step %0d, expected %0d", record.end_step, sectors[sector].end_eff
           ));
    end
    if (record.abort_lock != (sectors[sector].abort_at >= 0)) fail("abort flag wrong");
    if (int'(record.quality) != ((sectors[sector].quality > 65535) ? 65535 :
                                 sectors[sector].quality)) begin
      fail($sformatf("quality %0d, expected %0d", record.quality, sectors[sector].quality));
    end
    if (int'(record.sync_retries) != sectors[sector].sync_retries) fail("sync retries wrong");
    if (int'(record.nbr_error_bits) != (sectors[sector].nbr ? sectors[sector].nbr_errors : 0))
      fail("neighbor errors wrong");

    // Next pass, whose lower windows write the decisions again
    sectors[sector].quality = 0;
    for (int word = 0; word < 4096; word++) dec_complete[slot][word] = 1'b0;
    mark_edges(slot, sectors[sector].len);
    for (int kind = 0; kind < 2; kind++) begin
      windows[slot][kind].delete();
      issued_count[slot][kind] = 0;
      sent_count[slot][kind]   = 0;
    end
    if (sectors[sector].next_pass != RETRY_PASS && !sectors[sector].aborted &&
        sectors[sector].next_pass < sectors[sector].iterations) begin
      sectors[sector].next_pass++;
    end else if (sectors[sector].hold && (sectors[sector].next_pass != RETRY_PASS || !hold_ends(
            sector
        ))) begin
      sectors[sector].held = 1'b1;
    end else begin
      sectors[sector].done = 1'b1;
    end
  endtask

  // Release never passes a window of the running pass that is not yet sent
  task automatic check_release(int slot, int step);
    int sector;
    sector = slot_owner[slot];
    if (sector < 0) begin
      fail("release of an empty slot");
      return;
    end
    if (step <= sectors[sector].released) fail("release step moves back");
    sectors[sector].released = step;
    if (sectors[sector].held) fail("release of a held sector");
    if (step == 65535) begin
      sectors[sector].finals++;
      return;
    end
    if (sectors[sector].next_pass == 0 && sectors[sector].iterations > 0 &&
        !sectors[sector].aborted) begin
      fail("release during a first pass that has iterations after it");
    end
    if (sectors[sector].hold && (sectors[sector].next_pass != RETRY_PASS || !hold_ends(sector)))
      fail("release of hold");
    for (int kind = 0; kind < 2; kind++) begin
      foreach (windows[slot][kind][index]) begin
        if (!windows[slot][kind][index].sent &&
            int'(windows[slot][kind][index].desc.first_step) < step) begin
          fail($sformatf(
               "release to %0d under an unsent window at %0d",
               step,
               windows[slot][kind][index].desc.first_step
               ));
        end
      end
      // Windows not yet issued start after the last issued one
      if (issued_count[slot][kind] < expected_windows(
              sector, kind[0]
          ) && kind < pass_kinds(
              pass_mode(sector)
          )) begin
        int first;
        first = STEP_BIAS;
        for (int index = 0; index < issued_count[slot][kind]; index++) begin
          first += core_len(kind[0], index);
        end
        if (first - WIN_WARM < step) fail("release under a window not yet issued");
      end
    end
  endtask

  // Sector plans per test
  task automatic plan_sectors(int count);
    num_sectors = count;
    for (int sector = 0; sector < count; sector++) begin
      sectors[sector] = '{
          mode: MODE_ONE,
          retry_mode: MODE_ONE,
          expect_mode: MODE_ONE,
          default: 0
      };
      sectors[sector].tag = sector + 1;
      sectors[sector].abort_at = -1;
      sectors[sector].written_stop = -1;
      sectors[sector].nbr = $urandom_range(0, 1);
      sectors[sector].nbr_errors = $urandom_range(0, 50);
      sectors[sector].sync_retries = $urandom_range(0, 15);
      sectors[sector].len = WORD_STEPS * $urandom_range(1, 400);
      case (test_name)
        "one":   sectors[sector].mode = MODE_ONE;
        "two":   sectors[sector].mode = MODE_TWO;
        "three": sectors[sector].mode = MODE_THREE;
        default: sectors[sector].mode = mode_e'($urandom_range(0, 2));
      endcase
      if (sector == 0) sectors[sector].len = MAX_DATA_STEPS;
      if (sector == 1) sectors[sector].len = 1008;
      if (test_name != "one" && test_name != "three") begin
        sectors[sector].iterations = $urandom_range(0, 2);
      end
      if (test_name == "retry") sectors[sector].hold = $urandom_range(0, 2) != 0;
      if (test_name == "mix") sectors[sector].hold = $urandom_range(0, 2) == 0;
      if (test_name == "retry") sectors[sector].retry_mode = mode_e'($urandom_range(0, 2));
      else sectors[sector].retry_mode = sectors[sector].mode;
      sectors[sector].llr_scale     = $urandom_range(0, 15);
      sectors[sector].retry_apriori = $urandom_range(0, 1);
      sectors[sector].send_policy   = 1'b1;
      if (test_name == "retry" || test_name == "mix") begin
        sectors[sector].policy.retries = 2'($urandom_range(0, 3));
        sectors[sector].policy.keep    = $urandom_range(0, 1);
        sectors[sector].policy.scale   = 4'($urandom_range(0, 15));
        for (int n = 0; n < RETRY_MAX; n++) begin
          sectors[sector].policy.action[n] = retry_action_e'($urandom_range(0, 3));
        end
      end else begin
        // The slot take clears the policy of the slot's previous sector
        sectors[sector].send_policy = $urandom_range(0, 1);
      end
      if ((test_name == "mix" || test_name == "three") && sector > 1 && $urandom_range(
              0, 3
          ) == 0) begin
        int data_end;
        data_end                 = STEP_BIAS + sectors[sector].len + EDGE_STEPS;
        sectors[sector].abort_at = $urandom_range(STEP_BIAS - EDGE_STEPS + 4, data_end - 4);
        sectors[sector].abort_at -= sectors[sector].abort_at % LANES;
        if ($urandom_range(0, 1) == 0) begin
          sectors[sector].written_stop = sectors[sector].abort_at -
              WORD_STEPS * $urandom_range(1, 8);
          if (sectors[sector].written_stop < 0) sectors[sector].written_stop = 0;
          sectors[sector].written_stop -= sectors[sector].written_stop % WORD_STEPS;
        end
      end
    end
  endtask

  // Sequencer and buffer stand-in, one sector on the media at a time
  task automatic drive_media();
    case (media_state)
      0: begin
        if (media_sector < num_sectors && slot_free_valid && $urandom_range(0, 3) == 0) begin
          media_slot = slot_free;
          if (slot_owner[media_slot] >= 0) fail("slot offered while still owned");
          slot_take   = 1'b1;
          media_state = 1;
          media_timer = 20;
        end
      end
      1: begin
        media_timer--;
        if (media_timer == 10 && sectors[media_sector].send_policy) begin
          policy_valid = 1'b1;
          policy_slot  = SLOT_W'(media_slot);
          policy       = sectors[media_sector].policy;
        end
        if (media_timer == 0) begin
          sector_t plan;
          plan                 = sectors[media_sector];
          start                = '0;
          start.slot           = SLOT_W'(media_slot);
          start.cmd.tag        = TAG_W'(plan.tag);
          start.cmd.mode       = plan.mode;
          start.cmd.data_len   = STEP_W'(plan.len);
          start.cmd.nbr_enable = plan.nbr;
          start.cmd.iterations = 2'(plan.iterations);
          start.cmd.hold       = plan.hold;
          start.cmd.llr_scale  = 4'(plan.llr_scale);
          for (int index = 0; index < NBR_EDGE_PRE; index++) begin
            start.edge_bits.pre[index] = decision_of(plan.tag, STEP_BIAS - NBR_EDGE_PRE + index);
          end
          for (int index = 0; index < EDGE_STEPS; index++) begin
            start.edge_bits.post[index] = decision_of(plan.tag, STEP_BIAS + plan.len + index);
          end
          start_valid = 1'b1;
          if ($test$plusargs("trace"))
            $display(
                "cycle %0d start sector %0d tag %0d slot %0d len %0d mode %0d",
                cycle,
                media_sector,
                plan.tag,
                media_slot,
                plan.len,
                plan.mode
            );
          sectors[media_sector].slot    = media_slot;
          sectors[media_sector].started = 1'b1;
          slot_owner[media_slot]        = media_sector;
          nbr_error_bits[media_slot]    = STEP_W'(plan.nbr_errors);
          for (int word = 0; word < 4096; word++) dec_complete[media_slot][word] = 1'b0;
          mark_edges(media_slot, plan.len);
          buf_written[media_slot] = '0;
          media_state             = 2;
        end
      end
      2: begin
        int stop;
        int written_now;
        bit finished;
        sector_t plan;
        plan        = sectors[media_sector];
        stop        = (plan.abort_at >= 0) ? plan.abort_at : STEP_BIAS + plan.len + EDGE_STEPS;
        written_now = int'(buf_written[media_slot]);
        if (written_now == 0) written_now = STEP_BIAS - EDGE_STEPS;
        finished = written_now >= stop;
        // Whole words, or the flushed part of one at an abort
        if (!finished && $urandom_range(0, 3) == 0) begin
          int next;
          next = written_now + WORD_STEPS;
          if (next > stop) next = stop;
          if (plan.written_stop >= 0 && next > plan.written_stop) begin
            // Overflow: the rest of the sector never reaches the buffer
            finished = 1'b1;
          end else begin
            buf_written[media_slot] = STEP_W'(next);
          end
        end
        if (finished) begin
          sector_end                    = '0;
          sector_end.slot               = SLOT_W'(media_slot);
          sector_end.end_step           = STEP_W'(stop);
          sector_end.abort_lock         = plan.abort_at >= 0;
          sector_end.sync_retries       = 4'(plan.sync_retries);
          end_valid                     = 1'b1;
          sectors[media_sector].ended   = 1'b1;
          sectors[media_sector].aborted = plan.abort_at >= 0;
          sectors[media_sector].end_eff = STEP_BIAS + plan.len + EDGE_STEPS;
          if (plan.abort_at >= 0) begin
            sectors[media_sector].end_eff = (int'(buf_written[media_slot]) < stop) ?
                int'(buf_written[media_slot]) : stop;
          end
          media_state = 3;
          media_timer = $urandom_range(1, 200);
        end
      end
      default: begin
        media_timer--;
        if (media_timer == 0) begin
          media_sector++;
          media_state = 0;
        end
      end
    endcase
  endtask

  // A-priori stand-in: data follows some time after the pass before an iteration
  task automatic drive_apriori();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      int data_end;
      data_end = STEP_BIAS + int'(cfg[slot].data_len);
      if (int'(cfg[slot].iterations_done) != apr_seen_done[slot] || !cfg[slot].apr_pending) begin
        apr_seen_done[slot] = cfg[slot].iterations_done;
        apr_avail_now[slot] = 0;
        apr_running[slot]   = 1'b0;
      end
      if (cfg[slot].valid && cfg[slot].apr_pending && !apr_running[slot]) begin
        apr_running[slot]   = 1'b1;
        apr_delay[slot]     = $urandom_range(10, 400);
        apr_avail_now[slot] = STEP_BIAS;
      end
      if (apr_running[slot]) begin
        if (apr_delay[slot] > 0) apr_delay[slot]--;
        else if (apr_avail_now[slot] < data_end) apr_avail_now[slot] += $urandom_range(4, 16);
        if (apr_avail_now[slot] > data_end) apr_avail_now[slot] = data_end;
      end
      apr_avail[slot] = STEP_W'(apr_avail_now[slot]);
    end
  endtask

  // Engine contexts, each one step every two cycles on its own phase
  task automatic drive_contexts();
    for (int index = 0; index < NUM_CTX; index++) begin
      int lane;
      int slot;
      int step;
      int end_step;
      bit erased;
      bit ready;
      lane = index / NUM_CONTEXTS;
      if (!contexts[index].busy) continue;
      slot     = contexts[index].desc.slot;
      end_step = int'(cfg[slot].end_step);

      // Decision reads of upper windows, in order, two ahead
      if (contexts[index].desc.sub == SUB_UPPER) begin
        if (dec_rdata_valid[index]) begin
          int word;
          word = contexts[index].next_word - contexts[index].outstanding;
          for (int bit_index = 0; bit_index < WORD_STEPS; bit_index++) begin
            int bit_step;
            bit_step = word * WORD_STEPS + bit_index;
            if (bit_step >= STEP_BIAS - NBR_EDGE_PRE && bit_step < end_step &&
                dec_rdata[index][bit_index] !== decision_of(
                    sectors[contexts[index].sector].tag, bit_step
                )) begin
              fail($sformatf("decision of step %0d read wrong", bit_step));
            end
          end
          contexts[index].have[word] = 1'b1;
          contexts[index].outstanding--;
          dec_rdata_pop[index] = 1'b1;
        end
        if (contexts[index].next_word <= contexts[index].last_word &&
            contexts[index].outstanding < 2) begin
          dec_rd_valid[index] = 1'b1;
          dec_rd_slot[index]  = SLOT_W'(slot);
          dec_rd_word[index]  = WORD_W'(contexts[index].next_word);
        end
      end

      if (cycle % NUM_CONTEXTS != index % NUM_CONTEXTS) continue;
      step = contexts[index].step;
      if (step > int'(contexts[index].desc.last_step)) begin
        ctx_done[lane][index%NUM_CONTEXTS] = 1'b1;
        contexts[index].busy               = 1'b0;
        foreach (windows[slot][0][w]) begin
          if (windows[slot][0][w].lane == lane && windows[slot][0][w].ctx == index % 2 &&
              !windows[slot][0][w].done && windows[slot][0][w].desc == contexts[index].desc) begin
            windows[slot][0][w].done = 1'b1;
          end
        end
        foreach (windows[slot][1][w]) begin
          if (windows[slot][1][w].lane == lane && windows[slot][1][w].ctx == index % 2 &&
              !windows[slot][1][w].done && windows[slot][1][w].desc == contexts[index].desc) begin
            windows[slot][1][w].done = 1'b1;
          end
        end
        continue;
      end
      erased = cfg[slot].ended && step >= end_step;
      ready  = erased || step < int'(buf_written[slot]);
      if (contexts[index].desc.sub == SUB_UPPER && !erased) begin
        for (int back = 0; back <= 2; back++) begin
          if (step - back < end_step && !contexts[index].have[(step-back)/WORD_STEPS]) ready = 1'b0;
        end
      end
      if (!ready) continue;

      // Lower windows decide T0 as their core steps leave the path memory
      if (contexts[index].desc.sub == SUB_LOWER && step - WIN_WARM >= int'(contexts[index].desc.core_first)
          && step - WIN_WARM <= int'(contexts[index].desc.core_last)) begin
        int core_step;
        core_step             = step - WIN_WARM;
        dec_write_valid[lane] = 1'b1;
        dec_write_slot[lane]  = SLOT_W'(slot);
        dec_write_step[lane]  = STEP_W'(core_step);
        dec_write_bit[lane]   = decision_of(sectors[contexts[index].sector].tag, core_step);
      end
      contexts[index].step++;
    end
  endtask

  // Decision words the testbench has completed, seen by the store a few cycles later
  task automatic note_decisions();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (dec_write_valid[lane] && dec_write_step[lane] % WORD_STEPS == WORD_STEPS - 1) begin
        dec_complete[dec_write_slot[lane]][dec_write_step[lane]/WORD_STEPS] = 1'b1;
      end
    end
  endtask

  // LLR unit stand-in: send each stream's head once its context is done
  task automatic drive_sender();
    int slot;
    int kind;
    if ($urandom_range(0, 2) == 0) return;
    slot = $urandom_range(0, NUM_SLOTS - 1);
    kind = $urandom_range(0, 1);
    foreach (windows[slot][kind][index]) begin
      if (!windows[slot][kind][index].sent) begin
        if (windows[slot][kind][index].done) begin
          int sector;
          sector       = slot_owner[slot];
          sent_valid   = 1'b1;
          sent_desc    = windows[slot][kind][index].desc;
          sent_quality = 16'($urandom_range(0, 3000));
          sectors[sector].quality += sent_quality;
          rslot_free_valid                = 1'b1;
          rslot_free                      = sent_desc.rslot;
          rslot_held[sent_desc.rslot]     = 1'b0;
          windows[slot][kind][index].sent = 1'b1;
          sent_count[slot][kind]++;
        end
        return;
      end
    end
  endtask

  // Retry commands for held sectors, and now and then one that must be
  // rejected: a tag not held, a sector still running, or no retry left
  task automatic drive_retry();
    if (!retry_ready || $urandom_range(0, 200) != 0) return;
    for (int sector = 0; sector < num_sectors; sector++) begin
      if (sectors[sector].held) begin
        bit left;
        left        = sectors[sector].retries_done < retry_limit(sector);
        retry_valid = 1'b1;
        retry       = '0;
        retry.tag   = TAG_W'(sectors[sector].tag);
        if ($urandom_range(0, 2) == 0 || (!left && $urandom_range(0, 1) == 0)) begin
          retry.release_hold   = 1'b1;
          sectors[sector].held = 1'b0;
          sectors[sector].done = 1'b1;
        end else if (!left) begin
          retry.mode = sectors[sector].retry_mode;
          rejects_expected++;
        end else begin
          bit commanded;
          commanded = sectors[sector].policy.action[sectors[sector].retries_done] == RETRY_COMMANDED;
          plan_retry(sector);
          retry.mode = sectors[sector].retry_mode;
          retry.apriori = sectors[sector].retry_apriori;
          retry.llr_scale = commanded ? 4'(sectors[sector].expect_scale) :
              4'($urandom_range(0, 15));
          sectors[sector].held = 1'b0;
          sectors[sector].next_pass = RETRY_PASS;
        end
        return;
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      retry_valid = 1'b1;
      retry       = '0;
      retry.tag   = TAG_W'(200);
      for (int sector = 0; sector < num_sectors; sector++) begin
        if (sectors[sector].started && !sectors[sector].done && $urandom_range(0, 1) == 0) begin
          retry.tag = TAG_W'(sectors[sector].tag);
        end
      end
      rejects_expected++;
    end
  endtask

  task automatic idle_inputs();
    start_valid      = 1'b0;
    end_valid        = 1'b0;
    slot_take        = 1'b0;
    policy_valid     = 1'b0;
    retry_valid      = 1'b0;
    sent_valid       = 1'b0;
    rslot_free_valid = 1'b0;
    ctx_done         = '0;
    dec_write_valid  = '0;
    dec_rd_valid     = '0;
    dec_rdata_pop    = '0;
  endtask

  initial begin
    int sectors_wanted;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sectors=%d", sectors_wanted)) sectors_wanted = 10;
    void'($urandom(seed));
    plan_sectors(sectors_wanted);
    cycle            = 0;
    statuses         = 0;
    rejects_expected = 0;
    rejects_seen     = 0;
    windows_total    = 0;
    retries_run      = '{default: 0};
    retries_apriori  = 0;
    media_sector     = 0;
    media_state      = 0;
    ctrl             = '0;
    clear            = 1'b0;
    drain            = 1'b0;
    draining         = 1'b0;
    drain_start      = 0;
    drain_after      = $urandom_range(3, 300);
    status_ready     = 1'b0;
    buf_written      = '0;
    apr_avail        = '0;
    nbr_error_bits   = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_owner[slot]    = -1;
      apr_seen_done[slot] = 0;
      apr_running[slot]   = 1'b0;
      apr_avail_now[slot] = 0;
      for (int kind = 0; kind < 2; kind++) begin
        issued_count[slot][kind] = 0;
        sent_count[slot][kind]   = 0;
      end
    end
    for (int index = 0; index < NUM_CTX; index++) contexts[index].busy = 1'b0;
    for (int rslot = 0; rslot < RETIRE_SLOTS; rslot++) rslot_held[rslot] = 1'b0;
    idle_inputs();

    // Reset, with nothing offered or accepted meanwhile
    rst_n = 1'b0;
    repeat (5) begin
      @(negedge clk);
      if (slot_free_valid || retry_ready || status_valid || dec_rd_ready != '0) begin
        fail("port active in reset");
      end
    end
    rst_n = 1'b1;
    #1;
    if (slot_free_valid || retry_ready) fail("port active in the first cycle after reset");

    forever begin
      bit all_done;
      @(negedge clk);
      cycle++;
      idle_inputs();

      // Outputs of the last edge
      if (issue_valid != '0) begin
        int lane;
        lane = $clog2(issue_valid);
        if (draining) fail("window issued during a drain");
        check_issue(lane, issue_ctx, issue_desc);
        contexts[lane*NUM_CONTEXTS+issue_ctx].busy = 1'b1;
        contexts[lane*NUM_CONTEXTS+issue_ctx].desc = issue_desc;
        contexts[lane*NUM_CONTEXTS+issue_ctx].step = issue_desc.first_step;
        contexts[lane*NUM_CONTEXTS+issue_ctx].sector = slot_owner[issue_desc.slot];
        contexts[lane*NUM_CONTEXTS+issue_ctx].outstanding = 0;
        contexts[lane*NUM_CONTEXTS+issue_ctx].next_word = (issue_desc.first_step - 2) / WORD_STEPS;
        contexts[lane*NUM_CONTEXTS+issue_ctx].last_word = issue_desc.last_step / WORD_STEPS;
        for (int word = 0; word < 4096; word++)
        contexts[lane*NUM_CONTEXTS+issue_ctx].have[word] = 0;
      end
      if (release_valid && !draining) check_release(release_slot, release_step);
      if (ev_retry_reject) rejects_seen++;

      // Slots leave once their sector is done and released
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_owner[slot] >= 0 && !cfg[slot].valid && sectors[slot_owner[slot]].started) begin
          // A drain ends every pass, so slots may go before their sector's passes are done
          if (!draining && !sectors[slot_owner[slot]].done)
            fail("slot freed before its sector was done");
          if (!draining && sectors[slot_owner[slot]].finals != 1)
            fail("slot freed without a final release");
          slot_owner[slot] = -1;
        end
      end

      all_done = media_sector >= num_sectors;
      for (int sector = 0; sector < num_sectors; sector++) begin
        if (!sectors[sector].done) all_done = 1'b0;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) if (slot_owner[slot] >= 0) all_done = 1'b0;
      if (all_done) break;

      // The drain test starts a soft reset's drain while a context runs in a
      // sector that is still being written, then stops the buffer, the
      // a-priori source and the sender, so the context runs into samples that
      // never come.
      if (test_name == "drain" && !draining && windows_total >= drain_after) begin
        for (int index = 0; index < NUM_CTX; index++) begin
          if (contexts[index].busy && !cfg[contexts[index].desc.slot].ended &&
              int'(contexts[index].desc.last_step) >= int'(buf_written[contexts[index].desc.slot])) begin
            draining = 1'b1;
          end
        end
        if (draining) begin
          drain       = 1'b1;
          drain_start = cycle;
        end
      end
      if (draining) begin
        if (drained) break;
        if (cycle - drain_start > DRAIN_LIMIT) begin
          fail("drain did not finish");
          break;
        end
      end

      if (!draining) begin
        drive_media();
        drive_apriori();
        drive_sender();
        drive_retry();
      end
      drive_contexts();
      note_decisions();
      status_ready = draining || $urandom_range(0, 3) != 0;

      #1;
      if (status_valid && status_ready && !draining) check_status(status);
      for (int index = 0; index < NUM_CTX; index++) begin
        if (dec_rd_valid[index] && dec_rd_ready[index]) begin
          contexts[index].next_word++;
          contexts[index].outstanding++;
        end
      end

      if (cycle > TIMEOUT) begin
        for (int sector = 0; sector < num_sectors; sector++) begin
          if (!sectors[sector].done) begin
            $display("sector %0d tag %0d slot %0d pass %0d held %0d started %0d ended %0d", sector,
                     sectors[sector].tag, sectors[sector].slot, sectors[sector].next_pass,
                     sectors[sector].held, sectors[sector].started, sectors[sector].ended);
          end
        end
        fail("run did not finish");
        break;
      end
    end

    // Clear after the drain test, and every slot is free again
    if (draining && drained) begin
      int busy_contexts;
      busy_contexts = 0;
      for (int index = 0; index < NUM_CTX; index++) busy_contexts += contexts[index].busy;
      $display("drained %0d cycles after the drain started, %0d contexts busy in the stand-in",
               cycle - drain_start, busy_contexts);
      if (busy_contexts != 0) fail("drained while a context was busy");
      idle_inputs();
      @(negedge clk);
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
      drain = 1'b0;
      @(negedge clk);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (cfg[slot].valid) fail($sformatf("slot %0d still valid after the clear", slot));
      end
      if (!slot_free_valid || slot_free != '0) fail("slot 0 not offered after the clear");
    end

    // Drain with nothing in flight, late reject pulses still counted
    idle_inputs();
    drain = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (ev_retry_reject) rejects_seen++;
    end
    if (!drained) fail("not drained when idle");
    drain = 1'b0;

    if (rejects_seen != rejects_expected) begin
      fail($sformatf("%0d retry rejects, expected %0d", rejects_seen, rejects_expected));
    end
    $display("cycles %0d windows %0d statuses %0d rejects %0d", cycle, windows_total, statuses,
             rejects_seen);
    $display(
        "retries as commanded %0d, three-track %0d, scaled %0d, a-priori action %0d, with a-priori input %0d",
        retries_run[RETRY_COMMANDED], retries_run[RETRY_THREE], retries_run[RETRY_SCALE],
        retries_run[RETRY_APRIORI], retries_apriori);
    if (test_name == "retry" && (retries_apriori == 0 || rejects_expected == 0))
      fail("retry test ran no a-priori retry or no rejected command");
    if (windows_total < (draining ? drain_after : 10)) fail("too few windows");
    finish_run();
  end

endmodule
