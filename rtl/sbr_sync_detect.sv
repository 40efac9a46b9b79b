// Preamble and sync-mark detectors of the three tracks.
// The preamble detector counts the run of decisions that differ from the one two
// steps earlier, as the 2T pattern does. The mark detector compares the last
// sync_len decisions at every lane with the pattern and flags a match when at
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
  localparam int RUN_W = 6;
  localparam int RUN_DETECT = 32;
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

  // Stage B: preamble runs and mismatch totals
  logic [NUM_TRACKS-1:0][RUN_W-1:0] run_next;
  logic [NUM_TRACKS-1:0] detect_next;
  logic [NUM_TRACKS-1:0][RUN_W-1:0] run_r;
  logic [NUM_TRACKS-1:0] detect_r;
  logic [COUNT_W-1:0] mismatch_r[NUM_TRACKS][LANES];

  always_comb begin
    for (int track = 0; track < NUM_TRACKS; track++) begin
      logic [RUN_W-1:0] run;
      run                = run_r[track];
      detect_next[track] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (!alternate_r[track][lane]) begin
          run = '0;
        end else if (run != '1) begin
          run = run + 1'b1;
        end
        if (run >= RUN_W'(unsigned'(RUN_DETECT))) begin
          detect_next[track] = 1'b1;
        end
      end
      run_next[track] = run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset || i_restart) begin
      run_r    <= '0;
      detect_r <= '0;
    end else begin
      run_r    <= run_next;
      detect_r <= detect_next;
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

endmodule
