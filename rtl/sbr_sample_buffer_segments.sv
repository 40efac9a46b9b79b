// Segment free list, per-slot segment maps and in-order release
module sbr_sample_buffer_segments
  import sbr_pkg::*;
#(
    parameter int SEG_ID_W  = $clog2(NUM_SEGMENTS),
    parameter int SEG_IDX_W = WORD_W - $clog2(SEG_WORDS),
    parameter int PHYS_W    = $clog2(NUM_SEGMENTS * SEG_WORDS)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_sector_start_valid,
    input  logic [ SLOT_W-1:0]             i_sector_start_slot,
    // Write path: word about to enter the write FIFO
    input  logic                           i_alloc_valid,
    input  logic [ SLOT_W-1:0]             i_alloc_slot,
    input  logic [ WORD_W-1:0]             i_alloc_word,
    output logic                           o_alloc_ok,
    output logic [ PHYS_W-1:0]             o_alloc_addr,
    output logic                           o_overflow,
    // Release from the scheduler
    input  logic                           i_release_valid,
    input  logic [ SLOT_W-1:0]             i_release_slot,
    input  logic [ STEP_W-1:0]             i_release_step,
    output logic                           o_release_busy,
    // Lane lookups
    input  logic [NUM_REQ-1:0][SLOT_W-1:0] i_lookup_slot,
    input  logic [NUM_REQ-1:0][WORD_W-1:0] i_lookup_word,
    output logic [NUM_REQ-1:0][PHYS_W-1:0] o_lookup_addr,
    output logic [NUM_REQ-1:0]             o_lookup_mapped
);

  localparam int SEG_SHIFT = $clog2(SEG_WORDS);
  localparam int STEP_SHIFT = SEG_SHIFT + $clog2(WORD_STEPS);
  localparam int SECTOR_STEPS = STEP_BIAS + MAX_DATA_STEPS + EDGE_STEPS;
  localparam int SECTOR_SEGMENTS = (SECTOR_STEPS + SEG_WORDS * WORD_STEPS - 1) /
      (SEG_WORDS * WORD_STEPS);
  localparam int LIVE_MAX = (NUM_SEGMENTS < SECTOR_SEGMENTS) ? NUM_SEGMENTS : SECTOR_SEGMENTS;
  localparam int MAP_W = $clog2(LIVE_MAX);
  localparam int MAP_DEPTH = 1 << MAP_W;
  localparam int FREE_COUNT_W = $clog2(NUM_SEGMENTS + 1);

  typedef logic [SEG_IDX_W-1:0] seg_idx_t;
  typedef logic [SEG_ID_W-1:0] seg_id_t;

  // Free list
  seg_id_t  [NUM_SEGMENTS-1:0]                free_r;
  seg_id_t                                    free_head_r;
  seg_id_t                                    free_tail_r;
  logic     [FREE_COUNT_W-1:0]                free_count_r;
  logic                                       free_pop;
  logic                                       free_push;
  seg_id_t                                    free_push_id;

  // Maps and per-slot pointers
  seg_id_t  [   NUM_SLOTS-1:0][MAP_DEPTH-1:0] map_seg_r;
  logic     [   NUM_SLOTS-1:0][MAP_DEPTH-1:0] map_valid_r;
  seg_idx_t [   NUM_SLOTS-1:0]                alloc_next_r;
  seg_idx_t [   NUM_SLOTS-1:0]                release_next_r;
  seg_idx_t [   NUM_SLOTS-1:0]                release_target_r;
  logic     [   NUM_SLOTS-1:0]                dropping_r;
  logic     [   NUM_SLOTS-1:0]                release_due;
  logic     [      SLOT_W-1:0]                release_pick;
  logic                                       release_any;
  seg_idx_t                                   release_new_target;

  // Ownership mirror for the checks
  logic     [NUM_SEGMENTS-1:0]                owned_r;

  function automatic seg_id_t next_free(input seg_id_t ptr);
    return (32'(ptr) == NUM_SEGMENTS - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Allocation on the write path
  seg_idx_t alloc_index;
  logic     alloc_new;
  logic     alloc_mapped;
  seg_id_t  alloc_seg;

  assign alloc_index = seg_idx_t'(i_alloc_word >> SEG_SHIFT);
  assign alloc_new = alloc_index == alloc_next_r[i_alloc_slot];
  assign alloc_mapped = map_valid_r[i_alloc_slot][MAP_W'(alloc_index)] &&
      (alloc_index < alloc_next_r[i_alloc_slot]) &&
      (alloc_index >= release_next_r[i_alloc_slot]);
  assign alloc_seg = alloc_new ? free_r[free_head_r] : map_seg_r[i_alloc_slot][MAP_W'(alloc_index)];

  always_comb begin
    o_alloc_ok = 1'b0;
    o_overflow = 1'b0;
    free_pop   = 1'b0;
    if (i_alloc_valid && !dropping_r[i_alloc_slot]) begin
      if (alloc_mapped) begin
        o_alloc_ok = 1'b1;
      end else if (alloc_new && free_count_r != '0) begin
        o_alloc_ok = 1'b1;
        free_pop   = 1'b1;
      end else if (alloc_new) begin
        o_overflow = 1'b1;
      end
    end
  end

  assign o_alloc_addr = PHYS_W'({alloc_seg, i_alloc_word[SEG_SHIFT-1:0]});

  // Release walker, one segment a cycle, lowest slot first
  always_comb begin
    release_any  = 1'b0;
    release_pick = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      release_due[slot] = (release_next_r[slot] < release_target_r[slot]) &&
          (release_next_r[slot] < alloc_next_r[slot]);
    end
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (release_due[slot]) begin
        release_any  = 1'b1;
        release_pick = SLOT_W'(slot);
      end
    end
  end

  assign free_push          = release_any;
  assign free_push_id       = map_seg_r[release_pick][MAP_W'(release_next_r[release_pick])];
  assign release_new_target = seg_idx_t'(i_release_step >> STEP_SHIFT);
  assign o_release_busy     = release_any;

  // Free list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int seg = 0; seg < NUM_SEGMENTS; seg++) free_r[seg] <= seg_id_t'(seg);
      free_head_r  <= '0;
      free_tail_r  <= '0;
      free_count_r <= FREE_COUNT_W'(NUM_SEGMENTS);
    end else begin
      if (free_pop) free_head_r <= next_free(free_head_r);
      if (free_push) begin
        free_r[free_tail_r] <= free_push_id;
        free_tail_r         <= next_free(free_tail_r);
      end
      free_count_r <= free_count_r + FREE_COUNT_W'(free_push) - FREE_COUNT_W'(free_pop);
    end
  end

  // Maps and pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      map_valid_r      <= '0;
      alloc_next_r     <= '0;
      release_next_r   <= '0;
      release_target_r <= '0;
      dropping_r       <= '0;
      owned_r          <= '0;
    end else begin
      if (free_pop) begin
        map_valid_r[i_alloc_slot][MAP_W'(alloc_index)] <= 1'b1;
        alloc_next_r[i_alloc_slot]                     <= alloc_next_r[i_alloc_slot] + 1'b1;
        owned_r[alloc_seg]                             <= 1'b1;
      end
      if (o_overflow) dropping_r[i_alloc_slot] <= 1'b1;

      if (release_any) begin
        map_valid_r[release_pick][MAP_W'(release_next_r[release_pick])] <= 1'b0;
        release_next_r[release_pick] <= release_next_r[release_pick] + 1'b1;
        owned_r[free_push_id] <= 1'b0;
      end
      if (i_release_valid && release_new_target > release_target_r[i_release_slot]) begin
        release_target_r[i_release_slot] <= release_new_target;
      end

      if (i_sector_start_valid) begin
        alloc_next_r[i_sector_start_slot]     <= '0;
        release_next_r[i_sector_start_slot]   <= '0;
        release_target_r[i_sector_start_slot] <= '0;
        dropping_r[i_sector_start_slot]       <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_pop) map_seg_r[i_alloc_slot][MAP_W'(alloc_index)] <= alloc_seg;
  end

  // Lane lookups
  for (genvar req = 0; req < NUM_REQ; req++) begin : g_lookup
    seg_idx_t lookup_index;
    assign lookup_index = seg_idx_t'(i_lookup_word[req] >> SEG_SHIFT);
    assign o_lookup_addr[req] = PHYS_W'({
      map_seg_r[i_lookup_slot[req]][MAP_W'(lookup_index)], i_lookup_word[req][SEG_SHIFT-1:0]
    });
    assign o_lookup_mapped[req] = map_valid_r[i_lookup_slot[req]][MAP_W'(lookup_index)] &&
        (lookup_index < alloc_next_r[i_lookup_slot[req]]) &&
        (lookup_index >= release_next_r[i_lookup_slot[req]]);
  end

`ifndef SYNTHESIS
  // Checks
  a_alloc_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    free_pop |-> !owned_r[alloc_seg])
  else $error("sbr_sample_buffer_segments: segment %0d allocated while on a map", alloc_seg);

  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    free_push |-> owned_r[free_push_id])
  else $error("sbr_sample_buffer_segments: segment %0d released while on no map", free_push_id);

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    32'(free_count_r) + 32'($countones(
      owned_r
  )) == NUM_SEGMENTS)
  else $error("sbr_sample_buffer_segments: free list and maps disagree");

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_alloc_valid && !dropping_r[i_alloc_slot] |-> alloc_mapped || alloc_new)
  else
    $error(
        "sbr_sample_buffer_segments: write to segment index %0d of slot %0d out of order",
        alloc_index,
        i_alloc_slot
    );

  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_sector_start_valid |->
      alloc_next_r[i_sector_start_slot] == release_next_r[i_sector_start_slot])
  else
    $error(
        "sbr_sample_buffer_segments: sector start on slot %0d that still holds segments",
        i_sector_start_slot
    );

  a_live_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    free_pop |-> 32'(alloc_next_r[i_alloc_slot] - release_next_r[i_alloc_slot]) < MAP_DEPTH)
  else $error("sbr_sample_buffer_segments: live segments of slot %0d exceed the map", i_alloc_slot);
`endif

`ifdef FORMAL
  function automatic int owned_count();
    int count;
    count = 0;
    for (int seg = 0; seg < NUM_SEGMENTS; seg++) count += int'(owned_r[seg]);
    return count;
  endfunction

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && !i_clear && !init_r) begin
      assert (!free_pop || !owned_r[alloc_seg]);
      assert (!free_push || owned_r[free_push_id]);
      assert (int'(free_count_r) + owned_count() == NUM_SEGMENTS);
    end
  end
`endif

endmodule
