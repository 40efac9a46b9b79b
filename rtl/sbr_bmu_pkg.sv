// Types and constants shared by the parts of a BMU lane
package sbr_bmu_pkg;
  import sbr_pkg::*;

  // Arithmetic widths. Residuals and taps are in units of 1/64, scaled values
  // in units of 1/8 of the square root of one metric unit.
  localparam int ITI_W = TAP_W + 2;
  localparam int RES_W = EQ_W + 2;
  localparam int SCALE_W = 10;
  localparam int SCALE_SHIFT = 9;
  localparam int PROD_W = RES_W + SCALE_W;
  localparam int SCALED_W = PROD_W - SCALE_SHIFT;
  localparam int TABLE_W = 11;
  localparam int DIFF_W = SCALED_W + 1;
  localparam int MAG_W = 7;
  localparam int CHAN_W = 8;
  localparam int SQ_SHIFT = 2 * MAG_W - CHAN_W;
  localparam int APR_CLIP_W = APR_W + 1;

  // Scale lookup, R(j) = round(2^15 / sqrt(j + 1/2)) for j = 32 to 127. The
  // first pass weighs with the variance latched at sync, which on a clean
  // sector holds only preamble words and misses the equalizer's misfit on
  // data, so the floor stays above that misfit's share (a deviation of 0.18).
  localparam int VAR_FLOOR = 2048;
  localparam int SCALE_INDEX_W = 7;
  localparam int SCALE_INDEX_LOW = 32;
  localparam int SCALE_ENTRY_W = 13;

  // Scaled ideal-value tables, four stored entries each
  localparam int NUM_TABLES = 3;
  localparam int TABLE_ENTRIES = 4;
  localparam int TABLE_P = 0;
  localparam int TABLE_Q = 1;
  localparam int TABLE_L = 2;
  localparam int BUILD_SLOTS = NUM_TABLES * TABLE_ENTRIES / 2;
  localparam int BUILD_W = $clog2(BUILD_SLOTS + 1);

  // Distances per step, 64 from the A tables and 8 from L
  localparam int UPPER_VALUES = 64;
  localparam int LOWER_VALUES = 8;
  localparam int HIGH_VALUES = 8;

  // Credits a context holds on each read port
  localparam int FETCH_CREDITS = 4;
  localparam int CREDIT_W = $clog2(FETCH_CREDITS + 1);

  // Cycles from issue until the scales are in the context and builds may start
  localparam int SETUP_CYCLES = 4;

  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [TABLE_W-1:0] table_t;

  // Per-context constants. The taps of each table are kept for the build slots.
  typedef struct packed {
    logic                       pair;
    logic                       iti_on;
    tap_t [ITI_TAPS-1:0]        iti_low;
    tap_t [NUM_TABLES-1:0][2:0] table_tap;
    logic [SCALE_W-1:0]         scale_low;
    logic [SCALE_W-1:0]         scale_a;
  } ctx_param_t;

  // One step as selected from the fetched words
  typedef struct packed {
    logic                         valid;
    logic                         build;
    logic [BUILD_W-1:0]           build_index;
    logic                         ctx;
    logic                         start;
    logic                         core;
    logic                         last;
    logic                         erase;
    logic [1:0][EQ_W-1:0] sample;
    logic [ITI_TAPS-1:0]          iti_bit;
    logic [ITI_TAPS-1:0]          iti_use;
    logic [1:0][LLR_W-1:0]        apriori;
  } step_t;

endpackage
