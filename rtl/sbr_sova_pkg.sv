// SOVA engine types and trellis helpers
package sbr_sova_pkg;

  import sbr_pkg::*;

  // Path memory split
  // Entries 0 to UPDATE_ENTRIES-1 are held per state and run through the
  // reliability update. The newest frozen entry is pushed into a column delay
  // line, and the output reads it back FROZEN_STEPS later at the state that the
  // ancestor pointers give.
  localparam int UPDATE_ENTRIES = REL_DEPTH - 1;
  localparam int OUT_ENTRY_PAIR = PATH_DEPTH - 2;
  localparam int OUT_ENTRY_SINGLE = PATH_DEPTH - 4;
  localparam int FROZEN_STEPS_PAIR = OUT_ENTRY_PAIR - UPDATE_ENTRIES;
  localparam int FROZEN_STEPS_SINGLE = OUT_ENTRY_SINGLE - UPDATE_ENTRIES;
  localparam int ANCESTORS = FROZEN_STEPS_PAIR - 1;
  localparam int FROZEN_INDEX_W = $clog2(FROZEN_STEPS_PAIR + 1);
  localparam int FROZEN_RING = 2 ** FROZEN_INDEX_W;

  typedef logic [PM_W-1:0] metric_t;
  typedef logic [REL_W-1:0] rel_t;
  typedef logic [REL_W:0] rel_sum_t;
  typedef rel_t [NUM_SYMBOLS-1:0] rel_vec_t;
  typedef logic [SYM_W-1:0] symbol_t;
  typedef logic [STATE_W-1:0] state_t;

  // The entry of the own symbol is always zero and is not stored. Slot k holds
  // the reliability of symbol (symbol ^ k), so one-track mode only fills slot 1.
  typedef rel_t [NUM_SYMBOLS-1:1] other_rel_t;

  typedef struct packed {
    symbol_t    symbol;
    other_rel_t rel;
  } entry_t;

  typedef entry_t [UPDATE_ENTRIES-1:0] path_t;
  typedef entry_t [NUM_STATES-1:0] column_t;
  typedef logic [FROZEN_INDEX_W-1:0] frozen_index_t;
  typedef logic [FROZEN_INDEX_W:0] frozen_address_t;

  // Predecessor of a to-state for dropped symbol m, in a trellis of
  // state_w state bits. Each track field of the to-state moves up one bit and
  // the track's bit of m fills its lowest bit. In two-track mode the lower
  // track holds the low lower_w bits.
  function automatic int unsigned pred_pair_sized(input int unsigned state, input int unsigned m,
                                                  input int state_w, input int lower_w);
    int unsigned shifted;
    shifted = (state << 1) & ~(1 << lower_w) & ((1 << state_w) - 1);
    return shifted | (((m >> 1) & 1) << lower_w) | (m & 1);
  endfunction

  function automatic int unsigned pred_single_sized(input int unsigned state, input int unsigned m,
                                                    input int state_w);
    return ((state << 1) | (m & 1)) & ((1 << state_w) - 1);
  endfunction

  function automatic state_t pred_pair(input int unsigned state, input int unsigned m);
    return state_t'(pred_pair_sized(state, m, STATE_W, STATE_W / 2));
  endfunction

  function automatic state_t pred_single(input int unsigned state, input int unsigned m);
    return state_t'(pred_single_sized(state, m, STATE_W));
  endfunction

  // Modulo order: bit PM_W-1 of the difference
  function automatic logic metric_less(input metric_t a, input metric_t b);
    metric_t difference;
    difference = a - b;
    return difference[PM_W-1];
  endfunction

  function automatic rel_t rel_sat(input rel_sum_t sum);
    return sum[REL_W] ? rel_t'(REL_MAX) : sum[REL_W-1:0];
  endfunction

  function automatic rel_sum_t rel_sum_min(input rel_sum_t a, input rel_sum_t b);
    return (b < a) ? b : a;
  endfunction

endpackage
