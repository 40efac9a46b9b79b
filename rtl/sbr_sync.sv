// Sync unit: preamble and mark detectors, sector sequencer and buffer writer.
// The sequencer pops a command at the read-gate rise and follows the detectors
// through preamble, mark search and data. Its end tokens and the start records
// of sectors that never found the mark wait in FIFOs until the buffer writer,
// which runs a fixed delay later, reaches the sector's end word.
module sbr_sync
  import sbr_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_clear,
    input  logic                                                 i_drain,
    output logic                                                 o_drained,
    input  ctrl_t                                                i_ctrl,
    input  logic                                                 i_read_gate,
    input  logic                                                 i_servo_gate,
    input  logic                                                 i_cmd_valid,
    input  cmd_t                                                 i_cmd,
    input  zone_cfg_t                                            i_cmd_zone,
    input  logic          [     SLOT_W-1:0]                      i_cmd_slot,
    output logic                                                 o_cmd_pop,
    output zone_cfg_t                                            o_zone,
    output seq_t                                                 o_seq,
    input  logic          [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] i_eq_sample,
    input  logic          [ NUM_TRACKS-1:0][LANES-1:0]           i_eq_decision,
    input  logic                                                 i_eq_valid,
    input  logic          [ NUM_TRACKS-1:0][VAR_W-1:0]           i_eq_var,
    input  logic          [ NUM_TRACKS-1:0][MSE_W-1:0]           i_eq_mse,
    input  logic          [      LANES-1:0]                      i_erase,
    input  logic                                                 i_defect_event,
    input  logic          [NUM_READERS-1:0]                      i_reader_failed,
    input  logic                                                 i_lock_lost,
    input  logic          [  NUM_SLOTS-1:0]                      i_nbr_complete,
    input  logic                                                 i_buf_overflow,
    output logic                                                 o_sector_start_valid,
    output sector_start_t                                        o_sector_start,
    output logic                                                 o_sector_end_valid,
    output sector_end_t                                          o_sector_end,
    output logic                                                 o_buf_write_valid,
    output buf_write_t                                           o_buf_write,
    output logic                                                 o_ev_cmd_empty,
    output logic                                                 o_ev_sync_fail,
    output logic                                                 o_ev_abort,
    output logic                                                 o_ev_overflow
);

  localparam int TOKEN_DEPTH = 8;
  localparam int TOKEN_W = $bits(sector_end_t) + 1;

  logic seq_reset;
  assign seq_reset = !i_rst_n || i_clear || i_drain;

  // Detectors
  logic restart;
  logic [5:0] sync_len;
  logic [NUM_TRACKS-1:0] detect;
  logic [NUM_TRACKS-1:0][LANES-1:0] match;
  logic [LANES-1:0] candidate;

  sbr_sync_soft u_soft (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_load     (o_cmd_pop),
      .i_zone     (i_cmd_zone),
      .i_sample   (i_eq_sample[0]),
      .o_candidate(candidate)
  );

  sbr_sync_detect u_detect (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_decision (i_eq_decision),
      .i_restart  (restart),
      .i_pattern  (o_zone.sync_pattern),
      .i_sync_len (sync_len),
      .i_tolerance(o_zone.sync_tolerance),
      .o_detect   (detect),
      .o_match    (match)
  );

  // Sequencer
  logic finish;
  logic finish_data;
  sector_end_t end_record;
  sector_start_t early_record;
  logic token_next;
  logic token_due;
  logic writer_start;
  sector_start_t start_record;
  logic [1:0] mark_lane;
  logic [STEP_W-1:0] write_count;
  logic [NUM_TRACKS-1:0] sync_miss;
  logic [11:0] sync_offset;
  logic [3:0] sync_retries;

  sbr_sync_seq u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_drain        (i_drain),
      .o_drained      (o_drained),
      .i_ctrl         (i_ctrl),
      .i_read_gate    (i_read_gate),
      .i_servo_gate   (i_servo_gate),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd          (i_cmd),
      .i_cmd_zone     (i_cmd_zone),
      .i_cmd_slot     (i_cmd_slot),
      .o_cmd_pop      (o_cmd_pop),
      .o_zone         (o_zone),
      .o_seq          (o_seq),
      .i_eq_valid     (i_eq_valid),
      .i_eq_var       (i_eq_var),
      .i_eq_mse       (i_eq_mse),
      .i_reader_failed(i_reader_failed),
      .i_lock_lost    (i_lock_lost),
      .i_nbr_complete (i_nbr_complete),
      .i_detect       (detect),
      .i_match        (match),
      .i_candidate    (candidate),
      .o_restart      (restart),
      .o_sync_len     (sync_len),
      .o_finish       (finish),
      .o_finish_data  (finish_data),
      .o_end_record   (end_record),
      .o_early_record (early_record),
      .o_end_next     (token_next),
      .o_end_due      (token_due),
      .o_start        (writer_start),
      .o_start_record (start_record),
      .o_mark_lane    (mark_lane),
      .o_write_count  (write_count),
      .o_sync_miss    (sync_miss),
      .o_sync_offset  (sync_offset),
      .o_sync_retries (sync_retries),
      .o_ev_cmd_empty (o_ev_cmd_empty)
  );

  // End tokens wait in a FIFO until the writer reaches the end word
  logic token_empty;
  logic token_full;
  logic [TOKEN_W-1:0] token_head;
  logic [$clog2(TOKEN_DEPTH+1)-1:0] token_level;
  logic [SLOT_W-1:0] token_slot;
  logic early_start;

  assign token_slot  = token_head[TOKEN_W-2-:SLOT_W];
  assign early_start = token_next && !token_head[TOKEN_W-1];

  sbr_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_drain),
      .i_push (finish),
      .i_wdata({finish_data, end_record}),
      .i_pop  (token_due),
      .o_rdata(token_head),
      .o_full (token_full),
      .o_empty(token_empty),
      .o_level(token_level)
  );

  // Start records of sectors that never found the mark wait with their tokens
  sector_start_t early_head;
  logic early_empty;
  logic early_full;
  logic [$clog2(TOKEN_DEPTH+1)-1:0] early_level;

  sbr_fifo #(
      .WIDTH($bits(sector_start_t)),
      .DEPTH(TOKEN_DEPTH)
  ) u_early_starts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_drain),
      .i_push (finish && !finish_data),
      .i_wdata(early_record),
      .i_pop  (early_start),
      .o_rdata(early_head),
      .o_full (early_full),
      .o_empty(early_empty),
      .o_level(early_level)
  );

  // Buffer writer
  sbr_sync_writer u_writer (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_drain             (i_drain),
      .i_eq_sample         (i_eq_sample),
      .i_erase             (i_erase),
      .i_defect_event      (i_defect_event),
      .i_reader_failed     (i_reader_failed),
      .i_buf_overflow      (i_buf_overflow),
      .i_start             (writer_start),
      .i_start_record      (start_record),
      .i_early_start       (early_start),
      .i_early_record      (early_head),
      .i_mark_lane         (mark_lane),
      .i_write_count       (write_count),
      .i_sync_miss         (sync_miss),
      .i_sync_offset       (sync_offset),
      .i_sync_retries      (sync_retries),
      .i_end               (token_due),
      .i_end_record        (token_head[TOKEN_W-2:0]),
      .o_sector_start_valid(o_sector_start_valid),
      .o_sector_start      (o_sector_start),
      .o_sector_end_valid  (o_sector_end_valid),
      .o_sector_end        (o_sector_end),
      .o_buf_write_valid   (o_buf_write_valid),
      .o_buf_write         (o_buf_write),
      .o_ev_sync_fail      (o_ev_sync_fail),
      .o_ev_abort          (o_ev_abort),
      .o_ev_overflow       (o_ev_overflow)
  );

  // Records owed to popped sectors, and slots with a start record out
  logic [2:0] owed_r;
  logic [NUM_SLOTS-1:0] started_r;

  always_ff @(posedge i_clk) begin
    if (seq_reset) begin
      owed_r    <= '0;
      started_r <= '0;
    end else begin
      owed_r <= owed_r + 3'(o_cmd_pop) - 3'(o_sector_end_valid);
      if (o_sector_start_valid) begin
        started_r[o_sector_start.slot] <= 1'b1;
      end
      if (o_sector_end_valid) begin
        started_r[o_sector_end.slot] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_end_answers_pop :
  assert property (@(posedge i_clk) disable iff (seq_reset) o_sector_end_valid |-> owed_r != '0);

  a_end_after_start :
  assert property (@(posedge i_clk) disable iff (seq_reset)
                   o_sector_end_valid |-> started_r[o_sector_end.slot]);

  a_start_slot_free :
  assert property (@(posedge i_clk) disable iff (seq_reset)
                   o_sector_start_valid |-> !started_r[o_sector_start.slot]);

  a_write_slot_started :
  assert property (@(posedge i_clk) disable iff (seq_reset)
                   o_buf_write_valid |-> started_r[o_buf_write.slot]);

  a_token_room :
  assert property (@(posedge i_clk) disable iff (seq_reset) finish |-> !token_full);

  a_token_present :
  assert property (@(posedge i_clk) disable iff (seq_reset) token_due |-> !token_empty);

  a_early_room :
  assert property (@(posedge i_clk) disable iff (seq_reset) finish |-> !early_full);

  a_early_present :
  assert property (@(posedge i_clk) disable iff (seq_reset) early_start |-> !early_empty);

  a_early_matches_token :
  assert property (@(posedge i_clk) disable iff (seq_reset)
                   early_start |-> early_head.slot == token_slot);

  a_level_bound :
  assert property (@(posedge i_clk) disable iff (seq_reset) early_level <= token_level);
`endif

endmodule
