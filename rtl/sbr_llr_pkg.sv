// Types shared by the parts of the LLR unit
package sbr_llr_pkg;
  import sbr_pkg::*;

  // Retirement store
  localparam int SLOT_WORDS = (WIN_CORE + UPPER_OFFSET) / WORD_STEPS;
  localparam int SLOT_WORD_W = $clog2(SLOT_WORDS + 1);
  localparam int STORE_DEPTH = RETIRE_SLOTS * SLOT_WORDS;
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int STORE_W = 2 * WORD_STEPS * LLR_W;

  // Window quality
  localparam int QUALITY_W = 16;
  localparam int QUALITY_LIMIT = 8;

  // Side queue per context, deep enough for the engine's path delay
  localparam int SIDE_DEPTH = 2 * PATH_DEPTH;
  localparam int SIDE_W = 1 + 2 * (APR_W + 1);

  // Extrinsic before scaling and the scaled product
  localparam int EXT_W = LLR_W + 1;
  localparam int PROD_W = EXT_W + 4;

  // A-priori hold after a final packet
  // The scheduler shows a completed pass on i_sector_cfg in the third cycle
  // after the pass's last LLR beat and the ring restarts the slot at the end
  // of that cycle, so a-priori TREADY stays low for those three cycles.
  localparam int APR_HOLD = 3;

  typedef logic [1:0][WORD_STEPS-1:0][LLR_W-1:0] llr_word_t;

  // One finished word of a context on its way to the retirement store
  typedef struct packed {
    logic [RSLOT_W-1:0]     rslot;
    logic [SLOT_WORD_W-1:0] word;
    logic                   last;
    logic [QUALITY_W-1:0]   quality;
    llr_word_t              llr;
  } retire_word_t;

endpackage
