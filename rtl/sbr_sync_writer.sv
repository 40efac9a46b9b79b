// Buffer writer of the sync unit.
// Equalized words run through a fixed delay so that the steps before the data
// are still at hand when the mark is found. Once armed, the writer rotates the
// delayed words onto four-step boundaries and writes every step from 32 to the
// end of the postamble, then turns the sector's end token into the end record.
module sbr_sync_writer
  import sbr_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_clear,
    input  logic                                                 i_drain,
    input  logic          [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] i_eq_sample,
    input  logic          [      LANES-1:0]                      i_erase,
    input  logic                                                 i_defect_event,
    input  logic          [NUM_READERS-1:0]                      i_reader_failed,
    input  logic                                                 i_buf_overflow,
    input  logic                                                 i_start,
    input  sector_start_t                                        i_start_record,
    input  logic                                                 i_early_start,
    input  sector_start_t                                        i_early_record,
    input  logic          [            1:0]                      i_mark_lane,
    input  logic          [     STEP_W-1:0]                      i_write_count,
    input  logic          [ NUM_TRACKS-1:0]                      i_sync_miss,
    input  logic          [           11:0]                      i_sync_offset,
    input  logic          [            3:0]                      i_sync_retries,
    input  logic                                                 i_end,
    input  sector_end_t                                          i_end_record,
    output logic                                                 o_sector_start_valid,
    output sector_start_t                                        o_sector_start,
    output logic                                                 o_sector_end_valid,
    output sector_end_t                                          o_sector_end,
    output logic                                                 o_buf_write_valid,
    output buf_write_t                                           o_buf_write,
    output logic                                                 o_ev_sync_fail,
    output logic                                                 o_ev_abort,
    output logic                                                 o_ev_overflow
);

  // The newest word of a write is 15 cycles older than the equalizer output
  localparam int WRITE_STAGE = 15;
  localparam logic [STEP_W-1:0] FIRST_STEP = STEP_W'(unsigned'(STEP_BIAS - EDGE_STEPS));
  localparam logic [STEP_W-1:0] LANE_STEPS = STEP_W'(unsigned'(LANES));

  logic reset;
  assign reset = !i_rst_n || i_clear || i_drain;

  // Sample delay line
  logic [NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] delay_r[WRITE_STAGE+1];
  logic [LANES-1:0] previous_erase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      delay_r          <= '{default: '0};
      previous_erase_r <= '0;
    end else begin
      delay_r[0] <= i_eq_sample;
      for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
        delay_r[stage] <= delay_r[stage-1];
      end
      previous_erase_r <= i_erase;
    end
  end

  // Rotation onto step boundaries
  logic [NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] newest_word;
  logic [NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] previous_word;
  logic [NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] rotated_sample;
  logic [LANES-1:0] rotated_erase;
  logic [1:0] mark_lane_r;

  assign newest_word   = delay_r[WRITE_STAGE-1];
  assign previous_word = delay_r[WRITE_STAGE];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int source;
      source = lane + 1 + int'(mark_lane_r);
      for (int track = 0; track < NUM_TRACKS; track++) begin
        rotated_sample[track][lane] = (source >= LANES) ? newest_word[track][source-LANES] :
                                                          previous_word[track][source];
      end
      rotated_erase[lane] = (source >= LANES) ? i_erase[source-LANES] : previous_erase_r[source];
    end
  end

  // Write state
  logic open_r;
  logic swallow_r;
  logic [STEP_W-1:0] writes_left_r;
  logic [STEP_W-1:0] next_step_r;
  logic [SLOT_W-1:0] slot_r;
  logic [NUM_TRACKS-1:0] sync_miss_r;
  logic [11:0] sync_offset_r;
  logic [3:0] sync_retries_r;
  logic [STEP_W-1:0] erased_r;
  logic [7:0] events_r;
  logic write;
  logic overflow_end;
  logic token_end;
  logic finish;
  logic [STEP_W-1:0] erased_total;
  logic [7:0] events_total;

  assign overflow_end = open_r && i_buf_overflow;
  assign token_end    = i_end && !swallow_r;
  assign finish       = overflow_end || token_end;
  assign write        = open_r && (writes_left_r != '0) && !i_end && !i_buf_overflow;

  always_comb begin
    logic [2:0] erased_now;
    erased_now = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      erased_now = erased_now + 3'(rotated_erase[lane]);
    end
    erased_total = erased_r;
    if (write) begin
      erased_total = (erased_r > STEP_W'('1) - STEP_W'(erased_now)) ? '1 :
                     erased_r + STEP_W'(erased_now);
    end
    events_total = events_r;
    if (open_r && i_defect_event && (events_r != '1)) begin
      events_total = events_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      open_r         <= 1'b0;
      swallow_r      <= 1'b0;
      writes_left_r  <= '0;
      next_step_r    <= FIRST_STEP;
      slot_r         <= '0;
      sync_miss_r    <= '0;
      sync_offset_r  <= '0;
      sync_retries_r <= '0;
      mark_lane_r    <= '0;
      erased_r       <= '0;
      events_r       <= '0;
    end else begin
      if (i_start) begin
        open_r         <= 1'b1;
        writes_left_r  <= i_write_count;
        next_step_r    <= FIRST_STEP;
        slot_r         <= i_start_record.slot;
        sync_miss_r    <= i_sync_miss;
        sync_offset_r  <= i_sync_offset;
        sync_retries_r <= i_sync_retries;
        mark_lane_r    <= i_mark_lane;
        erased_r       <= '0;
        events_r       <= '0;
      end else if (finish) begin
        open_r        <= 1'b0;
        writes_left_r <= '0;
        next_step_r   <= FIRST_STEP;
        erased_r      <= '0;
        events_r      <= '0;
      end else begin
        erased_r <= erased_total;
        events_r <= events_total;
        if (write) begin
          writes_left_r <= writes_left_r - 1'b1;
          next_step_r   <= next_step_r + LANE_STEPS;
        end
      end
      if (overflow_end && !i_end) begin
        swallow_r <= 1'b1;
      end else if (i_end) begin
        swallow_r <= 1'b0;
      end
    end
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (reset) begin
      o_sector_start_valid <= 1'b0;
      o_sector_start       <= '0;
      o_buf_write_valid    <= 1'b0;
      o_buf_write          <= '0;
      o_sector_end_valid   <= 1'b0;
      o_sector_end         <= '0;
      o_ev_sync_fail       <= 1'b0;
      o_ev_abort           <= 1'b0;
      o_ev_overflow        <= 1'b0;
    end else begin
      o_sector_start_valid <= i_start || i_early_start;
      if (i_start) begin
        o_sector_start <= i_start_record;
      end else if (i_early_start) begin
        o_sector_start <= i_early_record;
      end

      o_buf_write_valid <= write;
      if (write) begin
        o_buf_write.slot   <= slot_r;
        o_buf_write.step   <= next_step_r;
        o_buf_write.erase  <= rotated_erase;
        o_buf_write.sample <= rotated_sample;
      end

      o_sector_end_valid <= finish;
      o_ev_sync_fail     <= 1'b0;
      o_ev_abort         <= 1'b0;
      o_ev_overflow      <= 1'b0;
      if (finish) begin
        o_sector_end <= token_end ? i_end_record : '0;
        o_sector_end.slot <= token_end ? i_end_record.slot : slot_r;
        o_sector_end.sync_miss <= token_end ? i_end_record.sync_miss : sync_miss_r;
        o_sector_end.sync_offset <= token_end ? i_end_record.sync_offset : sync_offset_r;
        o_sector_end.sync_retries <= token_end ? i_end_record.sync_retries : sync_retries_r;
        o_sector_end.abort_overflow <= overflow_end || (token_end && i_end_record.abort_overflow);
        o_sector_end.end_step <= open_r ? next_step_r : FIRST_STEP;
        o_sector_end.reader_failed <= i_reader_failed;
        o_sector_end.erased_steps <= open_r ? erased_total : '0;
        o_sector_end.defect_events <= open_r ? events_total : '0;
        o_ev_sync_fail <= token_end && i_end_record.sync_fail;
        o_ev_abort                  <= overflow_end || (token_end && (i_end_record.abort_lock ||
                                       i_end_record.abort_servo || i_end_record.abort_read_gate));
        o_ev_overflow <= overflow_end;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !open_r);

  a_start_not_with_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !i_end);

  a_one_start_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && i_early_start));

  a_early_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_early_start |-> !open_r);

  a_write_steps_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_drain)
                   o_buf_write_valid && $past(
      o_buf_write_valid
  ) |-> o_buf_write.step == $past(
      o_buf_write.step
  ) + LANE_STEPS);

  a_first_write_at_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_drain)
                   o_buf_write_valid && $past(
      o_sector_start_valid
  ) |-> o_buf_write.step == FIRST_STEP);

  a_write_inside_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_buf_write_valid |-> !o_sector_end_valid);
`endif

endmodule
