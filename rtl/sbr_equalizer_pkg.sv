// Equalizer pipeline constants and the per-word flags
package sbr_equalizer_pkg;
  import sbr_pkg::*;

  // Cycles from o_stream_start to the first word on i_stream_bits
  localparam int NBR_STREAM_LATENCY = 6;

  // Cycles from a front-end word to the defect monitor's loop hold for it
  localparam int HOLD_LATENCY = 7;

  localparam int ACC_EXTRA = 10;
  localparam int ACC_W = COEF_W + ACC_EXTRA;
  localparam int PRODUCT_W = COEF_W + FE_W;
  localparam int FIR_SUM_W = PRODUCT_W + 5;
  localparam int FIR_SHIFT = COEF_FRAC + FE_FRAC - EQ_FRAC;
  localparam int LEVEL_W = 13;
  localparam int GRAD_W = EQ_W + FE_W;
  localparam int DELTA_W = GRAD_W + COEF_FRAC;
  localparam int VAR_ACC_W = 31;
  localparam int VAR_FRAC = 15;
  localparam int VAR_OUT_SHIFT = 9;
  localparam int MSE_SHIFT = 10;
  localparam int SQUARE_W = 2 * EQ_W;

  // Flags that travel with a word
  typedef struct packed {
    logic                  valid;
    logic                  active;
    logic                  preamble;
    logic                  first_preamble;
    logic                  data;
    logic                  hold;
    logic                  nbr_use;
    logic                  stream_ok;
    logic                  lms_ok;
    logic                  below_use;
    logic                  substitute;
    logic [NUM_TRACKS-1:0] on;
  } word_flags_t;

endpackage
