// Diagnostic capture types and constants
package sbr_capture_pkg;

  import sbr_pkg::*;

  typedef enum logic [1:0] {
    CAPTURE_ADC = 2'd0,
    CAPTURE_FE  = 2'd1,
    CAPTURE_EQ  = 2'd2
  } capture_source_e;

  // Capture words are formatted into bytes before packing, so the word size
  // of each source is a byte count.
  localparam int CAPTURE_WORD_BYTES = 15;
  localparam int CAPTURE_WORD_W = 8 * CAPTURE_WORD_BYTES;
  localparam int CAPTURE_ADC_BYTES = NUM_READERS * LANES;
  localparam int CAPTURE_FE_BYTES = NUM_READERS * LANES * FE_W / 8;
  localparam int CAPTURE_EQ_BYTES = 2 * LANES;

  // Words reach the packer this many cycles after their port
  localparam int CAPTURE_DELAY = 48;

  // Write bursts
  localparam int CAPTURE_BURST = 16;
  localparam int CAPTURE_OUTSTANDING = 4;
  localparam int CAPTURE_FIFO_DEPTH = 64;
  localparam logic [AXI_ID_W-1:0] CAPTURE_AXI_ID = AXI_ID_W'(1);

  // Capture set-up from the register file
  typedef struct packed {
    capture_source_e   source;
    logic [1:0]        track;
    logic [STEP_W-1:0] start;
  } capture_cfg_t;

  // State of the latest capture
  typedef struct packed {
    logic               busy;
    logic               done;
    logic               overrun;
    logic               aborted;
    logic [7:0]         errors;
    logic [15:0]        beats;
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
    logic               valid;
  } capture_status_t;

endpackage
