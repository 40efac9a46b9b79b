// SOVA engine types and trellis helpers
package sbr_sova_pkg;

  import sbr_pkg::*;

  // Path memory entries a state, and the entry that is output in each mode
  localparam int NUM_ENTRIES = PATH_DEPTH - 1;
  localparam int STORED_ENTRIES = NUM_ENTRIES - 1;
  localparam int OUT_ENTRY_PAIR = PATH_DEPTH - 2;
  localparam int OUT_ENTRY_SINGLE = PATH_DEPTH - 4;

  typedef logic [PM_W-1:0] metric_t;
  typedef logic [REL_W-1:0] rel_t;
  typedef rel_t [NUM_SYMBOLS-1:0] rel_vec_t;
  typedef logic [SYM_W-1:0] symbol_t;
  typedef logic [STATE_W-1:0] state_t;

  typedef struct packed {
    symbol_t  symbol;
    rel_vec_t rel;
  } entry_t;

  // The oldest entry goes straight to the output column and is not stored
  typedef entry_t [NUM_ENTRIES-1:0] path_t;
  typedef entry_t [STORED_ENTRIES-1:0] stored_path_t;

  // Predecessor of a to-state for dropped symbol m
  function automatic state_t pred_pair(input int unsigned state, input int unsigned m);
    return state_t'((((state >> 2) & 1) << 3) | (((m >> 1) & 1) << 2) | ((state & 1) << 1) |
                    (m & 1));
  endfunction

  function automatic state_t pred_single(input int unsigned state, input int unsigned m);
    return state_t'(((state & 7) << 1) | (m & 1));
  endfunction

  // Modulo order: bit PM_W-1 of the difference
  function automatic logic metric_less(input metric_t a, input metric_t b);
    metric_t difference;
    difference = a - b;
    return difference[PM_W-1];
  endfunction

  function automatic rel_t rel_sat_add(input rel_t a, input rel_t b);
    logic [REL_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[REL_W] ? rel_t'(REL_MAX) : sum[REL_W-1:0];
  endfunction

  function automatic rel_t rel_min(input rel_t a, input rel_t b);
    return (b < a) ? b : a;
  endfunction

endpackage
