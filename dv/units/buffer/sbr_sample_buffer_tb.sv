// Sample buffer testbench, samples hashed from sector, track and step
module sbr_sample_buffer_tb;

  import sbr_pkg::*;

  localparam int SEG_STEPS = SEG_WORDS * WORD_STEPS;
  localparam int FIRST_STEP = STEP_BIAS - EDGE_STEPS;
  localparam int LATENCY_MAX = 28;
  localparam int CLOSE_WAIT = NUM_SEGMENTS + 4;
  localparam int ERROR_LIMIT = 10;
  // The main loop gives up on its own after 400,000 cycles, so the watchdog
  // sits above that and only catches a wait outside the loop
  localparam longint CYCLE_LIMIT = 1_000_000;

  `include "dv/units/sbr_unit_checks.svh"

  logic                                      clear;
  logic                                      drain;
  logic                                      drained;
  logic                                      write_valid;
  buf_write_t                                write;
  logic                                      start_valid;
  sector_start_t                             start;
  logic                                      end_valid;
  sector_end_t                               sector_end;
  logic                                      overflow;
  logic          [NUM_SLOTS-1:0][STEP_W-1:0] written;
  logic                                      release_valid;
  logic          [   SLOT_W-1:0]             release_slot;
  logic          [   STEP_W-1:0]             release_step;
  logic          [  NUM_REQ-1:0]             rd_valid;
  logic          [  NUM_REQ-1:0][SLOT_W-1:0] rd_slot;
  logic          [  NUM_REQ-1:0][WORD_W-1:0] rd_word;
  logic          [  NUM_REQ-1:0]             rd_ready;
  logic          [  NUM_REQ-1:0]             rdata_valid;
  buf_word_t     [  NUM_REQ-1:0]             rdata;
  logic          [  NUM_REQ-1:0]             rdata_pop;

  sbr_sample_buffer dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained),
      .i_write_valid       (write_valid),
      .i_write             (write),
      .i_sector_start_valid(start_valid),
      .i_sector_start      (start),
      .i_sector_end_valid  (end_valid),
      .i_sector_end        (sector_end),
      .o_overflow          (overflow),
      .o_written           (written),
      .i_release_valid     (release_valid),
      .i_release_slot      (release_slot),
      .i_release_step      (release_step),
      .i_rd_valid          (rd_valid),
      .i_rd_slot           (rd_slot),
      .i_rd_word           (rd_word),
      .o_rd_ready          (rd_ready),
      .o_rdata_valid       (rdata_valid),
      .o_rdata             (rdata),
      .i_rdata_pop         (rdata_pop)
  );

  // Reference data
  function automatic logic [EQ_W-1:0] sample_of(int sector, int track, int step);
    int unsigned mix;
    mix = sector * 32'd2654435761 ^ (track + 1) * 32'd40503 ^ step * 32'd2246822519;
    mix = mix ^ (mix >> 13);
    mix = mix * 32'd3266489917;
    return EQ_W'(mix ^ (mix >> 16));
  endfunction

  function automatic logic erase_of(int sector, int step);
    return ((sector * 5 + step * 13) % 11) == 0;
  endfunction

  // Expected word: steps at or past the sector's written end read as zero
  function automatic buf_word_t word_of(int sector, int word, int end_step);
    buf_word_t value;
    value = '0;
    for (int index = 0; index < WORD_STEPS; index++) begin
      int step;
      step = word * WORD_STEPS + index;
      if (step < end_step) begin
        value.erase[index] = erase_of(sector, step);
        for (int track = 0; track < NUM_TRACKS; track++) begin
          value.sample[track][index] = sample_of(sector, track, step);
        end
      end
    end
    return value;
  endfunction

  // Scenario state
  string test_name;
  int    seed;
  int    sectors_total;
  int    data_len;
  int    cycle;

  // Slot model
  typedef enum {
    SLOT_IDLE,
    SLOT_WRITING,
    SLOT_ENDED,
    SLOT_CLOSING
  } slot_state_e;

  slot_state_e slot_state                             [NUM_SLOTS];
  int          slot_sector                            [NUM_SLOTS];
  int          slot_end                               [NUM_SLOTS];  // first step not written
  int          slot_released                          [NUM_SLOTS];
  int          slot_timer                             [NUM_SLOTS];
  int          slot_overflowed                        [NUM_SLOTS];

  // Writer
  int          sectors_started;
  int          write_slot;
  int          write_step;
  int          write_last;  // first step not to write
  int          abort_step;  // -1: none
  bit          writing;
  bit          pause_writer;

  // Requesters
  typedef struct {
    int sector;
    int slot;
    int word;
    int end_step;
    int accept_cycle;
  } pending_t;

  pending_t pending         [NUM_REQ] [$];
  bit       req_busy        [NUM_REQ];
  pending_t req_now         [NUM_REQ];
  int       responses;
  int       max_latency;
  int       overflow_pulses;
  int       first_valid_seen[NUM_REQ];

  // Reads stay away from words whose segments may already be free
  function automatic int lowest_outstanding(int slot);
    int lowest;
    lowest = 1 << 30;
    for (int req = 0; req < NUM_REQ; req++) begin
      if (req_busy[req] && req_now[req].slot == slot && req_now[req].word < lowest) begin
        lowest = req_now[req].word;
      end
      foreach (pending[req][index]) begin
        if (pending[req][index].slot == slot && pending[req][index].word < lowest) begin
          lowest = pending[req][index].word;
        end
      end
    end
    return lowest;
  endfunction

  task automatic idle_inputs();
    write_valid   = 1'b0;
    start_valid   = 1'b0;
    end_valid     = 1'b0;
    release_valid = 1'b0;
    rd_valid      = '0;
    rdata_pop     = '0;
  endtask

  task automatic model_reset();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_state[slot]      = SLOT_IDLE;
      slot_overflowed[slot] = 0;
    end
    for (int req = 0; req < NUM_REQ; req++) begin
      pending[req].delete();
      req_busy[req] = 1'b0;
    end
    writing = 1'b0;
  endtask

  // Writer: one sector at a time, each into a free slot
  task automatic drive_writer();
    if (!writing && !pause_writer && sectors_started < sectors_total) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_state[slot] == SLOT_IDLE) begin
          start                 = '0;
          start.slot            = SLOT_W'(slot);
          start.cmd.data_len    = STEP_W'(data_len);
          start_valid           = 1'b1;
          slot_state[slot]      = SLOT_WRITING;
          slot_sector[slot]     = sectors_started + 1;
          slot_end[slot]        = FIRST_STEP;
          slot_released[slot]   = 0;
          slot_overflowed[slot] = 0;
          write_slot            = slot;
          write_step            = FIRST_STEP;
          write_last            = STEP_BIAS + data_len + EDGE_STEPS;
          writing               = 1'b1;
          sectors_started++;
          if (test_name == "abort" && sectors_started % 2 == 0) begin
            abort_step = FIRST_STEP +
                LANES * $urandom_range(8, (write_last - FIRST_STEP) / LANES - 8);
            if (abort_step % WORD_STEPS == 0) abort_step += LANES;
          end else begin
            abort_step = -1;
          end
          return;
        end
      end
    end else if (writing) begin
      int stop;
      stop = (abort_step >= 0) ? abort_step : write_last;
      if (write_step < stop) begin
        // Occasional idle cycles, as around a servo field
        if ($urandom_range(0, 15) != 0) begin
          write      = '0;
          write.slot = SLOT_W'(write_slot);
          write.step = STEP_W'(write_step);
          for (int lane = 0; lane < LANES; lane++) begin
            write.erase[lane] = erase_of(slot_sector[write_slot], write_step + lane);
            for (int track = 0; track < NUM_TRACKS; track++) begin
              write.sample[track][lane] =
                  sample_of(slot_sector[write_slot], track, write_step + lane);
            end
          end
          write_valid = 1'b1;
          write_step += LANES;
        end
      end else begin
        sector_end             = '0;
        sector_end.slot        = SLOT_W'(write_slot);
        sector_end.end_step    = STEP_W'(stop);
        end_valid              = 1'b1;
        slot_state[write_slot] = SLOT_ENDED;
        slot_timer[write_slot] = 0;
        if (!slot_overflowed[write_slot]) slot_end[write_slot] = stop;
        writing = 1'b0;
      end
    end
  endtask

  // Scheduler stand-in: release ended sectors in pieces, then whole
  task automatic drive_release();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_state[slot] == SLOT_ENDED) slot_timer[slot]++;
      if (slot_state[slot] == SLOT_CLOSING) begin
        slot_timer[slot]++;
        if (slot_timer[slot] > CLOSE_WAIT) slot_state[slot] = SLOT_IDLE;
      end
    end
    if (test_name == "overflow") return;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_state[slot] == SLOT_ENDED && slot_timer[slot] > 200 && $urandom_range(
              0, 7
          ) == 0) begin
        int limit;
        int target;
        limit  = lowest_outstanding(slot);
        limit  = (limit >= (1 << 26)) ? (1 << 30) : limit * WORD_STEPS;
        target = slot_released[slot] + SEG_STEPS / 2;
        if (slot_timer[slot] > 4000 || target >= slot_end[slot]) begin
          if (limit >= (1 << 29)) begin
            release_valid       = 1'b1;
            release_slot        = SLOT_W'(slot);
            release_step        = '1;
            slot_released[slot] = 1 << 20;
            slot_state[slot]    = SLOT_CLOSING;
            slot_timer[slot]    = 0;
          end
        end else if (target <= limit) begin
          release_valid       = 1'b1;
          release_slot        = SLOT_W'(slot);
          release_step        = STEP_W'(target);
          slot_released[slot] = target;
        end
        return;
      end
    end
  endtask

  // Requesters: random words of live sectors that are already written
  task automatic drive_requests();
    for (int req = 0; req < NUM_REQ; req++) begin
      if (!req_busy[req] && !(sectors_started == sectors_total && !writing) && $urandom_range(
              0, 3
          ) == 0) begin
        int slot;
        int low_word;
        int high_word;
        int known_end;
        slot = $urandom_range(0, NUM_SLOTS - 1);
        // The written pointer of a slot starting this cycle is the old sector's
        if ((slot_state[slot] == SLOT_WRITING || slot_state[slot] == SLOT_ENDED) &&
            !(start_valid && int'(start.slot) == slot)) begin
          known_end = int'(written[slot]);
          low_word  = (slot_released[slot] + WORD_STEPS - 1) / WORD_STEPS;
          if (low_word < FIRST_STEP / WORD_STEPS) low_word = FIRST_STEP / WORD_STEPS;
          high_word = (known_end - 1) / WORD_STEPS;
          if (known_end > FIRST_STEP && high_word >= low_word) begin
            req_now[req].sector   = slot_sector[slot];
            req_now[req].slot     = slot;
            req_now[req].word     = $urandom_range(low_word, high_word);
            req_now[req].end_step = (slot_state[slot] == SLOT_ENDED) ? slot_end[slot] : 1 << 30;
            req_busy[req]         = 1'b1;
          end
        end
      end
      if (req_busy[req]) begin
        rd_valid[req] = 1'b1;
        rd_slot[req]  = SLOT_W'(req_now[req].slot);
        rd_word[req]  = WORD_W'(req_now[req].word);
      end
    end
  endtask

  // Handshakes that the coming edge will complete
  task automatic note_handshakes();
    for (int req = 0; req < NUM_REQ; req++) begin
      if (rd_valid[req] && rd_ready[req]) begin
        pending_t entry;
        entry              = req_now[req];
        entry.accept_cycle = cycle;
        pending[req].push_back(entry);
        req_busy[req] = 1'b0;
      end
      if (rdata_valid[req] && first_valid_seen[req] < 0) first_valid_seen[req] = cycle;
      if (rdata_valid[req] && $urandom_range(0, 2) != 0) begin
        pending_t entry;
        buf_word_t want;
        int end_step;
        if (pending[req].size() == 0) begin
          fail($sformatf("requester %0d got a word it never asked for", req));
        end else begin
          entry    = pending[req].pop_front();
          end_step = entry.end_step;
          want     = word_of(entry.sector, entry.word, end_step);
          if (rdata[req] !== want) begin
            fail($sformatf(
                 "requester %0d sector %0d word %0d: data differs", req, entry.sector, entry.word));
          end
          if (first_valid_seen[req] - entry.accept_cycle > max_latency) begin
            max_latency = first_valid_seen[req] - entry.accept_cycle;
          end
          responses++;
        end
        rdata_pop[req]        = 1'b1;
        first_valid_seen[req] = -1;
      end
    end
  endtask

  // Written pointers never pass what was sent, and overflow ends a sector
  task automatic check_outputs();
    if (overflow) begin
      overflow_pulses++;
      if (!writing) fail("overflow with no sector writing");
      else if (!slot_overflowed[write_slot]) begin
        slot_overflowed[write_slot] = 1;
        slot_end[write_slot]        = int'(written[write_slot]);
        // Words in the write FIFO may still land, so the end is taken later
      end
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if ((slot_state[slot] == SLOT_WRITING || slot_state[slot] == SLOT_ENDED) &&
          slot_overflowed[slot]) begin
        if (int'(written[slot]) > slot_end[slot]) slot_end[slot] = int'(written[slot]);
      end
      if (slot_state[slot] == SLOT_WRITING && slot == write_slot && writing &&
          int'(written[slot]) > write_step) begin
        fail($sformatf(
             "slot %0d written %0d past the last beat %0d", slot, written[slot], write_step));
      end
      if (slot_state[slot] == SLOT_ENDED && !slot_overflowed[slot] && slot_timer[slot] == 16 &&
          int'(written[slot]) != slot_end[slot]) begin
        fail($sformatf(
             "slot %0d written %0d, expected %0d after its end", slot, written[slot], slot_end[slot]
             ));
      end
    end
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    idle_inputs();
    model_reset();
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      if (rd_ready != '0 || rdata_valid != '0) fail("read port active in reset");
    end
    rst_n = 1'b1;
    #1;
    if (rd_ready != '0) fail("read port ready in the first cycle after reset");
    @(negedge clk);
    cycle++;
  endtask

  // Main loop
  initial begin
    int run_cycles;
    bit reset_done;
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sectors=%d", sectors_total)) sectors_total = 12;
    void'($urandom(seed));
    // Four short sectors must fit the store at once
    data_len = (NUM_SEGMENTS / NUM_SLOTS) * SEG_STEPS - 128;
    if (data_len > 4096) data_len = 4096;
    if (test_name == "overflow") data_len = MAX_DATA_STEPS;
    if (test_name == "overflow") sectors_total = 3;
    cycle           = 0;
    responses       = 0;
    max_latency     = 0;
    overflow_pulses = 0;
    sectors_started = 0;
    pause_writer    = 1'b0;
    reset_done      = 1'b0;
    clear           = 1'b0;
    drain           = 1'b0;
    for (int req = 0; req < NUM_REQ; req++) first_valid_seen[req] = -1;
    do_reset(5);

    run_cycles = 0;
    forever begin
      @(negedge clk);
      cycle++;
      run_cycles++;
      idle_inputs();
      check_outputs();
      drive_writer();
      drive_release();
      drive_requests();
      #1;
      note_handshakes();

      // Reset or clear in mid-traffic, then the traffic starts again
      if (test_name == "reset" && !reset_done && sectors_started == 3 && writing &&
          write_step > FIRST_STEP + data_len / 2) begin
        reset_done = 1'b1;
        if (seed % 2 == 0) begin
          do_reset(3);
        end else begin
          idle_inputs();
          clear = 1'b1;
          model_reset();
          @(negedge clk);
          cycle++;
          clear = 1'b0;
        end
        for (int req = 0; req < NUM_REQ; req++) first_valid_seen[req] = -1;
      end

      if (sectors_started == sectors_total && !writing) begin
        bit quiet;
        quiet = 1'b1;
        for (int req = 0; req < NUM_REQ; req++) begin
          if (req_busy[req] || pending[req].size() != 0) quiet = 1'b0;
        end
        if (test_name == "overflow") begin
          if (quiet && slot_state[write_slot] == SLOT_ENDED && slot_timer[write_slot] > 200) break;
        end else begin
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            if (slot_state[slot] != SLOT_IDLE) quiet = 1'b0;
          end
          if (quiet) break;
        end
      end
      if (run_cycles > 400000) begin
        fail("run did not finish");
        break;
      end
    end

    // Overflow: the third full sector loses its writes at its third segment
    // Overflow: full sectors take segments until the free list runs dry
    if (test_name == "overflow") begin
      int per_sector;
      int free_segments;
      int expect_pulses;
      per_sector    = (STEP_BIAS + MAX_DATA_STEPS + EDGE_STEPS + SEG_STEPS - 1) / SEG_STEPS;
      free_segments = NUM_SEGMENTS;
      expect_pulses = 0;
      for (int slot = 0; slot < sectors_total; slot++) begin
        int take;
        take = (per_sector < free_segments) ? per_sector : free_segments;
        free_segments -= take;
        if (take < per_sector) begin
          expect_pulses++;
          if (int'(written[slot]) != take * SEG_STEPS) begin
            fail($sformatf(
                 "overflowed slot %0d written %0d, expected %0d",
                 slot,
                 written[slot],
                 take * SEG_STEPS
                 ));
          end
        end else if (int'(written[slot]) != STEP_BIAS + MAX_DATA_STEPS + EDGE_STEPS) begin
          fail($sformatf("slot %0d written %0d, expected the whole sector", slot, written[slot]));
        end
      end
      if (overflow_pulses != expect_pulses) begin
        fail($sformatf("%0d overflow pulses, expected %0d", overflow_pulses, expect_pulses));
      end
    end

    idle_inputs();
    repeat (8) @(negedge clk);
    if (!drained) fail("buffer not drained when idle");
    $display("responses %0d max latency %0d overflow pulses %0d", responses, max_latency,
             overflow_pulses);
    if (max_latency > LATENCY_MAX)
      fail($sformatf("latency %0d above %0d", max_latency, LATENCY_MAX));
    if (responses < 100) fail("too few reads checked");
    finish_run();
  end

endmodule
