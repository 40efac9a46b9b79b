// Segment ownership invariants, bound into sbr_sample_buffer_segments for the proof
module sbr_sample_buffer_segments_check
  import sbr_pkg::*;
#(
    parameter int SEG_ID_W   = 3,
    parameter int SEG_IDX_W  = 7,
    parameter int MAP_DEPTH  = 8,
    parameter int COUNT_W    = 4,
    parameter int SEGMENTS   = 73,
    parameter int STEP_SHIFT = 9
) (
    input logic                                                 i_clk,
    input logic                                                 i_rst_n,
    input logic                                                 i_clear,
    input logic                                                 i_sector_start_valid,
    input logic [      SLOT_W-1:0]                              i_sector_start_slot,
    input logic                                                 i_alloc_valid,
    input logic [      SLOT_W-1:0]                              i_alloc_slot,
    input logic [      WORD_W-1:0]                              i_alloc_word,
    input logic                                                 i_release_valid,
    input logic [      STEP_W-1:0]                              i_release_step,
    input logic [NUM_SEGMENTS-1:0][ SEG_ID_W-1:0]               i_free,
    input logic [    SEG_ID_W-1:0]                              i_free_head,
    input logic [    SEG_ID_W-1:0]                              i_free_tail,
    input logic [     COUNT_W-1:0]                              i_free_count,
    input logic [   NUM_SLOTS-1:0][MAP_DEPTH-1:0][SEG_ID_W-1:0] i_map_seg,
    input logic [   NUM_SLOTS-1:0][MAP_DEPTH-1:0]               i_map_valid,
    input logic [   NUM_SLOTS-1:0][SEG_IDX_W-1:0]               i_alloc_next,
    input logic [   NUM_SLOTS-1:0][SEG_IDX_W-1:0]               i_release_next,
    input logic [   NUM_SLOTS-1:0][SEG_IDX_W-1:0]               i_release_target,
    input logic [NUM_SEGMENTS-1:0]                              i_owned,
    input logic                                                 i_alloc_mapped,
    input logic                                                 i_alloc_new,
    input logic [   NUM_SLOTS-1:0]                              i_dropping,
    input logic                                                 i_free_pop,
    input logic [    SEG_ID_W-1:0]                              i_alloc_seg,
    input logic                                                 i_free_push,
    input logic [    SEG_ID_W-1:0]                              i_free_push_id
);

  localparam int MAP_W = $clog2(MAP_DEPTH);
  localparam int SEG_SHIFT = $clog2(SEG_WORDS);

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  typedef logic [SEG_IDX_W-1:0] seg_idx_t;

  // Segments held by a slot, exact while release_next does not pass alloc_next
  function automatic seg_idx_t span(input logic [SLOT_W-1:0] slot);
    return i_alloc_next[slot] - i_release_next[slot];
  endfunction

  // Map entry of a slot that holds a segment in use
  function automatic logic live(input logic [SLOT_W-1:0] slot, input logic [MAP_W-1:0] entry);
    logic [MAP_W-1:0] offset;
    offset = entry - MAP_W'(i_release_next[slot]);
    return seg_idx_t'(offset) < span(slot);
  endfunction

  // Free-list position that holds a free segment
  function automatic logic on_free_list(input logic [SEG_ID_W-1:0] position);
    logic [SEG_ID_W-1:0] offset;
    offset = position - i_free_head;
    return COUNT_W'(offset) < i_free_count;
  endfunction

  // Environment: the buffer's writer and the scheduler keep their side of the
  // checks in sbr_sample_buffer_segments (words of a sector in order, a sector
  // started only on an empty slot and
  // not written in its start cycle, live segments within the map) and stay
  // inside one sector of the largest length.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && !i_clear && !init_r) begin
      if (i_alloc_valid && !i_dropping[i_alloc_slot]) assume (i_alloc_mapped || i_alloc_new);
      if (i_alloc_valid && i_alloc_new) begin
        assume (span(i_alloc_slot) < seg_idx_t'(MAP_DEPTH));
        assume (seg_idx_t'(i_alloc_word >> SEG_SHIFT) < seg_idx_t'(SEGMENTS));
      end
      if (i_sector_start_valid) begin
        assume (span(i_sector_start_slot) == '0);
        assume (!(i_alloc_valid && i_alloc_slot == i_sector_start_slot));
      end
      if (i_release_valid) assume ((i_release_step >> STEP_SHIFT) <= STEP_W'(SEGMENTS));
    end
  end

  // Where every segment is: a free-list position, or a map entry of a slot
  logic [NUM_SEGMENTS-1:0]               on_map_r;
  logic [NUM_SEGMENTS-1:0][  SLOT_W-1:0] where_slot_r;
  logic [NUM_SEGMENTS-1:0][   MAP_W-1:0] where_entry_r;
  logic [NUM_SEGMENTS-1:0][SEG_ID_W-1:0] where_position_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      on_map_r <= '0;
      for (int seg = 0; seg < NUM_SEGMENTS; seg++) where_position_r[seg] <= SEG_ID_W'(seg);
    end else begin
      if (i_free_pop) begin
        on_map_r[i_alloc_seg]      <= 1'b1;
        where_slot_r[i_alloc_seg]  <= i_alloc_slot;
        where_entry_r[i_alloc_seg] <= MAP_W'(i_alloc_word >> SEG_SHIFT);
      end
      if (i_free_push) begin
        on_map_r[i_free_push_id]         <= 1'b0;
        where_position_r[i_free_push_id] <= i_free_tail;
      end
    end
  end

  // The proved property: every segment has exactly one place, a position on
  // the free list or a live map entry, that place holds it, and every free
  // position and live entry holds the segment placed there. The free list and
  // the live entries together are as many as the segments, and the ownership
  // mirror agrees.
  always_comb begin
    if (i_rst_n && !i_clear && !init_r) begin
      logic [SEG_IDX_W:0] total;
      total = (SEG_IDX_W + 1)'(i_free_count);
      for (int slot = 0; slot < NUM_SLOTS; slot++) total += (SEG_IDX_W + 1)'(span(SLOT_W'(slot)));
      assert (total == (SEG_IDX_W + 1)'(NUM_SEGMENTS));

      for (int position = 0; position < NUM_SEGMENTS; position++) begin
        if (on_free_list(SEG_ID_W'(position))) begin
          assert (!on_map_r[i_free[position]]);
          assert (where_position_r[i_free[position]] == SEG_ID_W'(position));
        end
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int entry = 0; entry < MAP_DEPTH; entry++) begin
          if (live(SLOT_W'(slot), MAP_W'(entry))) begin
            assert (on_map_r[i_map_seg[slot][entry]]);
            assert (where_slot_r[i_map_seg[slot][entry]] == SLOT_W'(slot));
            assert (where_entry_r[i_map_seg[slot][entry]] == MAP_W'(entry));
          end
        end
      end
      for (int seg = 0; seg < NUM_SEGMENTS; seg++) begin
        assert (i_owned[seg] == on_map_r[seg]);
        if (on_map_r[seg]) begin
          assert (live(where_slot_r[seg], where_entry_r[seg]));
          assert (i_map_seg[where_slot_r[seg]][where_entry_r[seg]] == SEG_ID_W'(seg));
        end else begin
          assert (on_free_list(where_position_r[seg]));
          assert (i_free[where_position_r[seg]] == SEG_ID_W'(seg));
        end
      end
    end
  end

  // Strengthening for induction: pointer ranges, the free list's tail and the
  // valid bits
  always_comb begin
    if (i_rst_n && !i_clear && !init_r) begin
      assert (i_free_count <= COUNT_W'(NUM_SEGMENTS));
      assert (i_free_tail == i_free_head + SEG_ID_W'(i_free_count));
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        assert (i_release_next[slot] <= i_alloc_next[slot]);
        assert (span(SLOT_W'(slot)) <= seg_idx_t'(MAP_DEPTH));
        assert (i_alloc_next[slot] <= seg_idx_t'(SEGMENTS));
        assert (i_release_target[slot] <= seg_idx_t'(SEGMENTS));
        for (int entry = 0; entry < MAP_DEPTH; entry++) begin
          assert (i_map_valid[slot][entry] == live(SLOT_W'(slot), MAP_W'(entry)));
        end
      end
    end
  end

endmodule

bind sbr_sample_buffer_segments sbr_sample_buffer_segments_check #(
    .SEG_ID_W  (SEG_ID_W),
    .SEG_IDX_W (SEG_IDX_W),
    .MAP_DEPTH (MAP_DEPTH),
    .COUNT_W   (FREE_COUNT_W),
    .SEGMENTS  (SECTOR_SEGMENTS),
    .STEP_SHIFT(STEP_SHIFT)
) u_segments_check (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_clear             (i_clear),
    .i_sector_start_valid(i_sector_start_valid),
    .i_sector_start_slot (i_sector_start_slot),
    .i_alloc_valid       (i_alloc_valid),
    .i_alloc_slot        (i_alloc_slot),
    .i_alloc_word        (i_alloc_word),
    .i_release_valid     (i_release_valid),
    .i_release_step      (i_release_step),
    .i_free              (free_r),
    .i_free_head         (free_head_r),
    .i_free_tail         (free_tail_r),
    .i_free_count        (free_count_r),
    .i_map_seg           (map_seg_r),
    .i_map_valid         (map_valid_r),
    .i_alloc_next        (alloc_next_r),
    .i_release_next      (release_next_r),
    .i_release_target    (release_target_r),
    .i_owned             (owned_r),
    .i_alloc_mapped      (alloc_mapped),
    .i_alloc_new         (alloc_new),
    .i_dropping          (dropping_r),
    .i_free_pop          (free_pop),
    .i_alloc_seg         (alloc_seg),
    .i_free_push         (free_push),
    .i_free_push_id      (free_push_id)
);
