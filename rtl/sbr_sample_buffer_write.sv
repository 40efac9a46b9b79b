// Write assembler: four-step beats into whole 16-step words
module sbr_sample_buffer_write
  import sbr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_write_valid,
    input  buf_write_t              i_write,
    input  logic                    i_flush_valid,
    input  logic       [SLOT_W-1:0] i_flush_slot,
    // Closed word towards allocation
    output logic                    o_word_valid,
    output logic       [SLOT_W-1:0] o_word_slot,
    output logic       [WORD_W-1:0] o_word_index,
    output buf_word_t               o_word_data,
    output logic       [STEP_W-1:0] o_word_end,
    output logic                    o_idle
);

  localparam int BEATS = WORD_STEPS / LANES;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int WORD_SHIFT = $clog2(WORD_STEPS);

  logic                      asm_valid_r;
  logic      [   SLOT_W-1:0] asm_slot_r;
  logic      [   WORD_W-1:0] asm_word_r;
  buf_word_t                 asm_data_r;
  logic      [   STEP_W-1:0] asm_end_r;
  logic      [NUM_SLOTS-1:0] flush_pending_r;

  logic                      word_valid_r;
  logic      [   SLOT_W-1:0] word_slot_r;
  logic      [   WORD_W-1:0] word_index_r;
  buf_word_t                 word_data_r;
  logic      [   STEP_W-1:0] word_end_r;

  logic      [   WORD_W-1:0] beat_word;
  logic      [   BEAT_W-1:0] beat_index;
  logic                      beat_same;
  logic                      beat_last;
  logic                      flush_now;
  buf_word_t                 beat_merged;
  buf_word_t                 beat_fresh;

  assign beat_word  = WORD_W'(i_write.step >> WORD_SHIFT);
  assign beat_index = BEAT_W'(i_write.step >> LANE_SHIFT);
  assign beat_same  = asm_valid_r && (asm_slot_r == i_write.slot) && (asm_word_r == beat_word);
  assign beat_last  = 32'(beat_index) == BEATS - 1;
  assign flush_now  = !i_write_valid && asm_valid_r && flush_pending_r[asm_slot_r];

  // Beat placed into the open word or a new one
  always_comb begin
    beat_merged = asm_data_r;
    beat_fresh  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_merged.erase[LANES*beat_index+lane] = i_write.erase[lane];
      beat_fresh.erase[LANES*beat_index+lane]  = i_write.erase[lane];
      for (int track = 0; track < NUM_TRACKS; track++) begin
        beat_merged.sample[track][LANES*beat_index+lane] = i_write.sample[track][lane];
        beat_fresh.sample[track][LANES*beat_index+lane]  = i_write.sample[track][lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      asm_valid_r     <= 1'b0;
      word_valid_r    <= 1'b0;
      flush_pending_r <= '0;
    end else begin
      word_valid_r <= 1'b0;

      if (i_write_valid) begin
        if (beat_same) begin
          asm_data_r <= beat_merged;
          asm_end_r  <= i_write.step + STEP_W'(LANES);
          if (beat_last) begin
            asm_valid_r  <= 1'b0;
            word_valid_r <= 1'b1;
            word_slot_r  <= asm_slot_r;
            word_index_r <= asm_word_r;
            word_data_r  <= beat_merged;
            word_end_r   <= i_write.step + STEP_W'(LANES);
          end
        end else begin
          // A beat of another word closes the open one first
          if (asm_valid_r) begin
            word_valid_r <= 1'b1;
            word_slot_r  <= asm_slot_r;
            word_index_r <= asm_word_r;
            word_data_r  <= asm_data_r;
            word_end_r   <= asm_end_r;
          end
          if (beat_last && !asm_valid_r) begin
            asm_valid_r  <= 1'b0;
            word_valid_r <= 1'b1;
            word_slot_r  <= i_write.slot;
            word_index_r <= beat_word;
            word_data_r  <= beat_fresh;
            word_end_r   <= i_write.step + STEP_W'(LANES);
          end else begin
            asm_valid_r <= 1'b1;
            asm_slot_r  <= i_write.slot;
            asm_word_r  <= beat_word;
            asm_data_r  <= beat_fresh;
            asm_end_r   <= i_write.step + STEP_W'(LANES);
          end
        end
      end else if (flush_now) begin
        asm_valid_r  <= 1'b0;
        word_valid_r <= 1'b1;
        word_slot_r  <= asm_slot_r;
        word_index_r <= asm_word_r;
        word_data_r  <= asm_data_r;
        word_end_r   <= asm_end_r;
      end

      // Flush requests wait for a cycle without a beat
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (i_flush_valid && i_flush_slot == SLOT_W'(slot)) begin
          flush_pending_r[slot] <= 1'b1;
        end else if (!i_write_valid && !(asm_valid_r && asm_slot_r == SLOT_W'(slot))) begin
          flush_pending_r[slot] <= 1'b0;
        end else if (flush_now && asm_slot_r == SLOT_W'(slot)) begin
          flush_pending_r[slot] <= 1'b0;
        end
      end
    end
  end

  assign o_word_valid = word_valid_r;
  assign o_word_slot  = word_slot_r;
  assign o_word_index = word_index_r;
  assign o_word_data  = word_data_r;
  assign o_word_end   = word_end_r;
  // A word still open after its sector's flush holds only steps past the
  // written range, so a drain does not wait for it and the clear drops it.
  assign o_idle       = !word_valid_r && (flush_pending_r == '0);

`ifndef SYNTHESIS
  // Checks
  a_beat_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_write_valid |-> i_write.step[LANE_SHIFT-1:0] == '0)
  else $error("sbr_sample_buffer_write: beat step %0d not a multiple of %0d", i_write.step, LANES);

  a_beat_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_write_valid && asm_valid_r && asm_slot_r == i_write.slot |->
      i_write.step == asm_end_r || beat_word != asm_word_r)
  else $error("sbr_sample_buffer_write: beat step %0d out of order", i_write.step);
`endif

endmodule
