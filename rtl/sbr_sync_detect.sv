// Preamble and sync-mark detectors of the three tracks.
// The preamble detector counts, over the last 32 steps, the decisions that do not
// differ from the one two steps earlier, as every step of the 2T pattern does, and
// allows two such failures per tolerated bit error. The mark detector compares the
// last sync_len decisions at every lane with the pattern and flags a match when at
// most sync_tolerance bits differ. Results for a word leave three cycles later.
module sbr_sync_detect
  import sbr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_clear,
    input  logic [NUM_TRACKS-1:0][LANES-1:0] i_decision,
    input  logic                             i_restart,
    input  logic [  SYNC_MAX-1:0]            i_pattern,
    input  logic [           5:0]            i_sync_len,
    input  logic [           3:0]            i_tolerance,
    output logic [NUM_TRACKS-1:0]            o_detect,
    output logic [NUM_TRACKS-1:0][LANES-1:0] o_match
);

  localparam int HISTORY = SYNC_MAX + LANES - 1;
  localparam int CHUNK = 8;
  localparam int CHUNKS = SYNC_MAX / CHUNK;
  localparam int CHUNK_COUNT_W = $clog2(CHUNK + 1);
  localparam int PREAMBLE_STEPS = 32;
  localparam int FAIL_W = $clog2(PREAMBLE_STEPS + 1);
  localparam int PREAMBLE_TOLERANCE_MAX = 2;
  localparam int COUNT_W = $clog2(SYNC_MAX + 1);

  logic reset;
  assign reset = !i_rst_n || i_clear;

  // Pattern bits in use, bit j compared with the decision j steps back
  logic [SYNC_MAX-1:0] pattern_mask;

  always_comb begin
    for (int bit_index = 0; bit_index < SYNC_MAX; bit_index++) begin
      pattern_mask[bit_index] = (i_sync_len > 6'(unsigned'(bit_index)));
    end
  end

  // Decision history, oldest first, then the current word
  logic [NUM_TRACKS-1:0][HISTORY-1:0] history_r;
  logic [NUM_TRACKS-1:0][HISTORY+LANES-1:0] window;

  always_comb begin
    for (int track = 0; track < NUM_TRACKS; track++) begin
      window[track] = {i_decision[track], history_r[track]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      history_r <= '0;
    end else begin
      for (int track = 0; track < NUM_TRACKS; track++) begin
        history_r[track] <= window[track][HISTORY+LANES-1:LANES];
      end
    end
  end

  // Stage A: alternation bits and chunk mismatch counts
  logic [NUM_TRACKS-1:0][LANES-1:0] alternate_r;
  logic [NUM_TRACKS-1:0][LANES-1:0][CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_r;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      alternate_r   <= '0;
      chunk_count_r <= '0;
    end else begin
      for (int track = 0; track < NUM_TRACKS; track++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          alternate_r[track][lane] <= window[track][HISTORY+lane] ^ window[track][HISTORY+lane-2];
          for (int chunk = 0; chunk < CHUNKS; chunk++) begin
            chunk_count_r[track][lane][chunk] <= mismatches(window[track], lane, chunk);
          end
        end
      end
    end
  end

  function automatic logic [CHUNK_COUNT_W-1:0] mismatches(input logic [HISTORY+LANES-1:0] bits,
                                                          input int lane, input int chunk);
    mismatches = '0;
    for (int offset = 0; offset < CHUNK; offset++) begin
      int back;
      back = chunk * CHUNK + offset;
      if (pattern_mask[back] && (bits[HISTORY+lane-back] != i_pattern[back])) begin
        mismatches = mismatches + 1'b1;
      end
    end
  endfunction

  // Stage B: preamble failure counts and mismatch totals
  logic [NUM_TRACKS-1:0][PREAMBLE_STEPS-1:0] fail_history_r;
  logic [NUM_TRACKS-1:0][FAIL_W-1:0] fail_count_r;
  logic [NUM_TRACKS-1:0][FAIL_W-1:0] fail_count_next;
  logic [NUM_TRACKS-1:0] detect_next;
  logic [NUM_TRACKS-1:0] detect_r;
  logic [FAIL_W-1:0] fail_limit;
  logic [COUNT_W-1:0] mismatch_r[NUM_TRACKS][LANES];

  // A tolerance above two would let random data pass for the preamble too often.
  assign fail_limit = (i_tolerance > 4'(PREAMBLE_TOLERANCE_MAX)) ?
      FAIL_W'(2 * PREAMBLE_TOLERANCE_MAX) : FAIL_W'({i_tolerance, 1'b0});

  always_comb begin
    for (int track = 0; track < NUM_TRACKS; track++) begin
      logic [FAIL_W-1:0] count;
      count              = fail_count_r[track];
      detect_next[track] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        count = count + FAIL_W'(!alternate_r[track][lane]) - FAIL_W'(fail_history_r[track][lane]);
        if (count <= fail_limit) begin
          detect_next[track] = 1'b1;
        end
      end
      fail_count_next[track] = count;
    end
  end

  // Steps before the restart count as failures, so a detection needs 32 new steps.
  always_ff @(posedge i_clk) begin
    if (reset || i_restart) begin
      fail_history_r <= '1;
      fail_count_r   <= {NUM_TRACKS{FAIL_W'(PREAMBLE_STEPS)}};
      detect_r       <= '0;
    end else begin
      for (int track = 0; track < NUM_TRACKS; track++) begin
        fail_history_r[track] <= {
          ~alternate_r[track], fail_history_r[track][PREAMBLE_STEPS-1:LANES]
        };
      end
      fail_count_r <= fail_count_next;
      detect_r     <= detect_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      mismatch_r <= '{default: '{default: '0}};
    end else begin
      for (int track = 0; track < NUM_TRACKS; track++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          mismatch_r[track][lane] <= COUNT_W'(chunk_count_r[track][lane][0]) +
                                     COUNT_W'(chunk_count_r[track][lane][1]) +
                                     COUNT_W'(chunk_count_r[track][lane][2]) +
                                     COUNT_W'(chunk_count_r[track][lane][3]);
        end
      end
    end
  end

  // Stage C: tolerance compare
  always_ff @(posedge i_clk) begin
    if (reset) begin
      o_detect <= '0;
      o_match  <= '0;
    end else begin
      o_detect <= detect_r;
      for (int track = 0; track < NUM_TRACKS; track++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          o_match[track][lane] <= (mismatch_r[track][lane] <= COUNT_W'(i_tolerance));
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  for (genvar track = 0; track < NUM_TRACKS; track++) begin : g_fail_check
    a_fail_count :
    assert property (@(posedge i_clk) disable iff (reset) fail_count_r[track] == FAIL_W'($countones(
        fail_history_r[track]
    )));
  end
`endif

endmodule
