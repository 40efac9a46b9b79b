// Types and constants shared by the parts of a BMU lane
package sbr_bmu_pkg;
  import sbr_pkg::*;

  // Arithmetic widths, all in tap units of 1/64
  localparam int ITI_W = TAP_W + 2;
  localparam int RES_W = EQ_W + 2;
  localparam int IDEAL_W = TAP_W + 3;
  localparam int ERR_W = RES_W + 1;
  localparam int MAG_W = ERR_W - 1;
  localparam int SQ_SHIFT = 6;
  localparam int SQ_W = 2 * MAG_W - SQ_SHIFT;
  localparam int WEIGHT_W = 12;
  localparam int WEIGHT_SHIFT = 10;
  localparam int PROD_W = SQ_W + WEIGHT_W - WEIGHT_SHIFT;
  localparam int CHAN_W = 8;
  localparam int APR_CLIP_W = APR_W + 1;

  // Reciprocal table, R(i) = round(8192 / (64 + i))
  localparam int RECIP_BITS = 6;
  localparam int RECIP_ENTRIES = 1 << RECIP_BITS;
  localparam int RECIP_W = 8;
  localparam int WEIGHT_EXP = 14;

  // Table sizes
  localparam int UPPER_VALUES = 64;
  localparam int LOWER_VALUES = 8;

  // Credits a context holds on each read port
  localparam int FETCH_CREDITS = 4;
  localparam int CREDIT_W = $clog2(FETCH_CREDITS + 1);

  // Setup cycles between issue and the first step
  localparam int SETUP_CYCLES = 4;

  typedef logic signed [TAP_W-1:0] tap_t;

  // Per-context constants of the metric pipeline
  typedef struct packed {
    logic                pair;
    logic                iti_on;
    tap_t [OWN_TAPS-1:0] own_low;
    tap_t [1:0]          own_up;
    tap_t [ITI_TAPS-1:0] iti_low;
    tap_t [ITI_TAPS-1:0] iti_up;
    logic [WEIGHT_W-1:0] weight_low;
    logic [WEIGHT_W-1:0] weight_up;
  } ctx_param_t;

  // One step as selected from the fetched words
  typedef struct packed {
    logic                         valid;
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
