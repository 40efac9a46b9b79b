// Saraburi-TDMR shared parameters and types
package sbr_pkg;

  // Build sizes
  // The full-size set is the default. SBR_SMALL selects the reduced set used by
  // formal, fast unit tests and the layout run. Both keep every field width of
  // the ports and the 11-bit ACS and reliability loops.
`ifdef SBR_SMALL
`ifdef SBR_LAYOUT_LLR
  // The LLR unit's layout has one lane. The scheduler's decision store has no
  // one-lane form, so this define is kept apart from SBR_LAYOUT.
  localparam int NUM_ENGINES = 1;
`else
  localparam int NUM_ENGINES = 2;
`endif
`ifdef SBR_LAYOUT
  // Layout set, never simulated. It brings the engine, the scheduler, the LLR
  // unit and an equalizer track under about 40,000 cells each, so that each
  // fits one layout run.
  localparam int PATH_DEPTH = 8;
  localparam int REL_DEPTH = 2;
  localparam int FIR_TAPS = 1;
  localparam int WIN_CORE = 480;
  localparam int APR_RING_WORDS = 256;
  localparam int MAX_DATA_STEPS = 9216;
`else
  localparam int PATH_DEPTH = 16;
  localparam int REL_DEPTH = 8;
  localparam int FIR_TAPS = 3;
  localparam int WIN_CORE = 96;
  localparam int APR_RING_WORDS = 64;
  localparam int MAX_DATA_STEPS = 36864;
`endif
  localparam int NUM_SEGMENTS = 8;
  localparam int SEG_WORDS = 32;
  localparam int RETIRE_SLOTS = 6;
`else
  localparam int NUM_ENGINES = 10;
  localparam int PATH_DEPTH = 32;
  localparam int REL_DEPTH = 16;
  localparam int FIR_TAPS = 7;
  localparam int WIN_CORE = 480;
  localparam int NUM_SEGMENTS = 40;
  localparam int SEG_WORDS = 128;
  localparam int RETIRE_SLOTS = 24;
  localparam int APR_RING_WORDS = 1024;
  localparam int MAX_DATA_STEPS = 36864;
`endif

  // Readers, tracks and samples
  localparam int NUM_READERS = 3;
  localparam int NUM_TRACKS = 3;
  localparam int LANES = 4;
  localparam int ADC_W = 7;
  localparam int FE_W = 10;
  localparam int FE_FRAC = 5;
  localparam int EQ_W = 9;
  localparam int EQ_FRAC = 5;
  localparam int COEF_W = 12;
  localparam int COEF_FRAC = 9;
  localparam int MAX_FIR_TAPS = 7;
  localparam int TAP_W = 8;
  localparam int TAP_FRAC = 6;
  localparam int OWN_TAPS = 4;
  localparam int ITI_TAPS = 3;
  localparam int VAR_W = 16;
  localparam int VAR_FLOOR_W = 8;
  localparam int VAR_FLOOR_SHIFT = 6;
  localparam int MSE_W = 16;
  localparam int PHASE_W = 6;
  localparam int FREQ_W = 10;
  localparam int NUM_SEED_SETS = NUM_READERS + 1;

  // Sample-path pipeline latencies in cycles, front end and equalizer
  localparam int FE_LATENCY = 7;
  localparam int EQ_LATENCY = 14;

  // Sector format and step numbering
  // Internal step indices are biased so that data bit 0 is step STEP_BIAS.
  // The buffer holds EDGE_STEPS before and after the data, and the known
  // neighbor bits reach NBR_EDGE_PRE steps before the data.
  localparam int STEP_W = 16;
  localparam int STEP_BIAS = 64;
  localparam int EDGE_STEPS = 32;
  localparam int NBR_EDGE_PRE = 34;
  localparam int MIN_POSTAMBLE = 32;
  localparam int SYNC_MAX = 32;
  localparam int WORD_STEPS = 16;

  // Soft mark search
  localparam int SOFT_PREAMBLE_BITS = 8;
  localparam int SOFT_KNOWN_MAX = SYNC_MAX + SOFT_PREAMBLE_BITS;
  localparam int SOFT_TAPS = 5;
  localparam int SOFT_TAP_W = TAP_W + 2;

  // Windows
  localparam int WIN_WARM = 32;
  localparam int UPPER_OFFSET = 48;
  localparam int NUM_CONTEXTS = 2;
  localparam int NUM_LANES = NUM_ENGINES;
  localparam int ENGINE_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int RSLOT_W = $clog2(RETIRE_SLOTS);
  localparam int NUM_SLOTS = 4;
  localparam int SLOT_W = 2;

  // Trellis and metrics
  localparam int NUM_STATES = 16;
  localparam int STATE_W = 4;
  localparam int MAX_BRANCHES = 4;
  localparam int NUM_SYMBOLS = 4;
  localparam int SYM_W = 2;
  localparam int PM_W = 11;
  localparam int BM_W = 9;
  localparam int REL_W = 7;
  localparam int REL_MAX = (1 << REL_W) - 1;
  localparam int LLR_W = 8;
  localparam int LLR_MAX = 127;
  localparam int C_MAX_1T = 150;
  localparam int A_MAX_1T = 50;
  localparam int BM_MAX_1T = 200;
  localparam int C_MAX_2T = 240;
  localparam int A_MAX_2T = 48;
  localparam int BM_MAX_2T = 336;
  localparam int APR_W = 6;

  // Streams, AXI and APB
  localparam int STREAM_W = 128;
  localparam int BEAT_LLRS = STREAM_W / LLR_W;
  localparam int TAG_W = 8;
  localparam int EPOCH_W = 2;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // Registers and queues
  localparam int NUM_ZONES = 8;
  localparam int ZONE_W = 3;
  localparam int ZONE_WORDS = 256;
  localparam int CMD_DEPTH = 8;
  localparam int STATUS_DEPTH = 8;
  localparam int RETRY_MAX = 3;

  typedef enum logic [1:0] {
    MODE_ONE   = 2'd0,
    MODE_TWO   = 2'd1,
    MODE_THREE = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    PASS_FIRST = 2'd0,
    PASS_ITER  = 2'd1,
    PASS_RETRY = 2'd2
  } pass_e;

  // Trellis run by one window
  typedef enum logic [1:0] {
    SUB_SINGLE = 2'd0,
    SUB_PAIR   = 2'd1,
    SUB_LOWER  = 2'd2,
    SUB_UPPER  = 2'd3
  } sub_e;

  // Source of the ITI subtracted from the lower trellis track
  typedef enum logic [1:0] {
    ITI_NONE = 2'd0,
    ITI_KNOWN = 2'd1,
    ITI_DECIDED = 2'd2
  } iti_e;

  // Sector command, as pushed by firmware
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [ZONE_W-1:0]     zone;
    mode_e                 mode;
    logic [STEP_W-1:0]     data_len;
    logic                  nbr_enable;
    logic [AXI_ADDR_W-1:0] nbr_addr;
    logic [1:0]            iterations;
    logic                  hold;
    logic [3:0]            llr_scale;
    logic                  capture;
  } cmd_t;

  // Retry of a sector held after its last pass
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    mode_e            mode;
    logic [3:0]       llr_scale;
    logic             release_hold;
    logic             apriori;
  } retry_t;

  // What one retry of a zone's policy runs
  typedef enum logic [1:0] {
    RETRY_COMMANDED = 2'd0,
    RETRY_THREE     = 2'd1,
    RETRY_SCALE     = 2'd2,
    RETRY_APRIORI   = 2'd3
  } retry_action_e;

  // Zone retry policy, zone words 8 and 9
  typedef struct packed {
    logic [1:0]                    retries;
    logic                          keep;
    retry_action_e [RETRY_MAX-1:0] action;
    logic [3:0]                    scale;
  } retry_policy_t;

  // Zone table entry as loaded for one sector
  typedef struct packed {
    logic [11:0] preamble_len;
    logic [SYNC_MAX-1:0] sync_pattern;
    logic [5:0] sync_len;
    logic [3:0] sync_tolerance;
    logic [11:0] sync_window;
    logic [11:0] sync_threshold;
    logic [3:0] sync_retry_limit;
    logic [7:0] postamble_len;
    logic [NUM_READERS-1:0][3:0] delay_int;
    logic [NUM_READERS-1:0][3:0] delay_frac;
    logic [3:0] dc_shift;
    logic [3:0] agc_shift;
    logic [FE_W-1:0] agc_target;
    logic [FE_W-1:0] agc_pre_target;
    logic [3:0] timing_kp_shift;
    logic [3:0] timing_ki_shift;
    logic [3:0] lms_shift;
    logic [3:0] var_shift;
    logic [11:0] lol_threshold;
    logic [7:0] lol_count;
    logic [11:0] ta_threshold;
    logic [5:0] ta_adc_threshold;
    logic [FE_W-1:0] dropout_threshold;
    logic [7:0] dropout_len;
    logic [7:0] erase_pre;
    logic [7:0] erase_post;
    logic [15:0] fail_len;
    logic [NUM_TRACKS-1:0][OWN_TAPS-1:0][TAP_W-1:0] target_own;
    logic [NUM_TRACKS-1:0][ITI_TAPS-1:0][TAP_W-1:0] target_iti;
    logic [NUM_TRACKS-1:0][VAR_FLOOR_W-1:0] var_floor;
    logic [NUM_SEED_SETS-1:0][NUM_TRACKS-1:0][NUM_READERS-1:0][MAX_FIR_TAPS-1:0][COEF_W-1:0] seed;
    retry_policy_t retry;
  } zone_cfg_t;

  // Block-wide control from the register file
  typedef struct packed {
    logic                   enable;
    logic [EPOCH_W-1:0]     epoch;
    logic [NUM_READERS-1:0] reader_fail_clear;
    logic [3:0]             axi_cache;
    logic [2:0]             axi_prot;
    logic [3:0]             nbr_outstanding;
    logic                   capture_enable;
    logic [AXI_ADDR_W-1:0]  capture_addr;
    logic [15:0]            capture_beats;
  } ctrl_t;

  // Per-sector statistics and outcome
  typedef struct packed {
    logic [TAG_W-1:0]                 tag;
    logic [EPOCH_W-1:0]               epoch;
    pass_e                            pass;
    logic [1:0]                       iteration;
    logic                             sync_fail;
    logic                             abort_lock;
    logic                             abort_servo;
    logic                             abort_overflow;
    logic                             abort_read_gate;
    logic                             nbr_in_time;
    logic [NUM_TRACKS-1:0]            sync_miss;
    logic [NUM_READERS-1:0]           reader_failed;
    logic [STEP_W-1:0]                end_step;
    logic [11:0]                      sync_offset;
    logic [STEP_W-1:0]                erased_steps;
    logic [7:0]                       defect_events;
    logic [7:0]                       sync_retries;
    logic [STEP_W-1:0]                nbr_error_bits;
    logic [NUM_TRACKS-1:0][MSE_W-1:0] mse;
    logic [15:0]                      quality;
  } status_t;

  // Known bits of every track around the data, from the sector format
  typedef struct packed {
    logic [NBR_EDGE_PRE-1:0] pre;
    logic [EDGE_STEPS-1:0]   post;
  } edge_bits_t;

  // Sector as the sequencer hands it to the detection path
  typedef struct packed {
    logic [SLOT_W-1:0]                              slot;
    cmd_t                                           cmd;
    logic [EPOCH_W-1:0]                             epoch;
    logic [NUM_TRACKS-1:0][OWN_TAPS-1:0][TAP_W-1:0] target_own;
    logic [NUM_TRACKS-1:0][ITI_TAPS-1:0][TAP_W-1:0] target_iti;
    logic [NUM_TRACKS-1:0][VAR_W-1:0]               var_sync;
    logic                                           nbr_in_time;
    edge_bits_t                                     edge_bits;
  } sector_start_t;

  // End of a sector's sample phase
  typedef struct packed {
    logic [SLOT_W-1:0]                slot;
    logic [STEP_W-1:0]                end_step;
    logic                             sync_fail;
    logic                             abort_lock;
    logic                             abort_servo;
    logic                             abort_overflow;
    logic                             abort_read_gate;
    logic [NUM_TRACKS-1:0][VAR_W-1:0] var_end;
    logic [NUM_TRACKS-1:0]            sync_miss;
    logic [NUM_READERS-1:0]           reader_failed;
    logic [11:0]                      sync_offset;
    logic [STEP_W-1:0]                erased_steps;
    logic [7:0]                       defect_events;
    logic [3:0]                       sync_retries;
    logic [NUM_TRACKS-1:0][MSE_W-1:0] mse;
  } sector_end_t;

  // Window descriptor
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    pass_e                 pass;
    logic [1:0]            iteration;
    sub_e                  sub;
    logic [1:0]            track_low;
    logic [NUM_TRACKS-1:0] out_tracks;
    iti_e                  iti;
    logic                  apriori;
    logic [STEP_W-1:0]     first_step;
    logic [STEP_W-1:0]     core_first;
    logic [STEP_W-1:0]     core_last;
    logic [STEP_W-1:0]     last_step;
    logic [RSLOT_W-1:0]    rslot;
    logic                  last_window;
  } win_desc_t;

  // One step into an engine context: bm[to-state][dropped symbol]
  typedef struct packed {
    logic                                              valid;
    logic                                              ctx;
    logic                                              pair;
    logic                                              start;
    logic                                              core;
    logic                                              last;
    logic [NUM_STATES-1:0][MAX_BRANCHES-1:0][BM_W-1:0] bm;
  } eng_in_t;

  // One decided core step out of an engine context
  typedef struct packed {
    logic                              valid;
    logic                              ctx;
    logic                              last;
    logic [SYM_W-1:0]                  symbol;
    logic [NUM_SYMBOLS-1:0][REL_W-1:0] rel;
  } eng_out_t;

  // Sample buffer write, LANES steps of every track
  typedef struct packed {
    logic [SLOT_W-1:0]                                  slot;
    logic [STEP_W-1:0]                                  step;
    logic [LANES-1:0]                                   erase;
    logic [NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] sample;
  } buf_write_t;

  // One buffer word as read by a lane
  typedef struct packed {
    logic [WORD_STEPS-1:0]                                   erase;
    logic [NUM_TRACKS-1:0][WORD_STEPS-1:0][EQ_W-1:0] sample;
  } buf_word_t;

  // LLR stream sideband
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
    logic [1:0]         track;
    pass_e              pass;
    logic [1:0]         iteration;
    logic [STEP_W-1:0]  step;
    logic               first;
    logic               abort;
    logic               final_packet;
  } llr_user_t;

  // A-priori stream sideband
  typedef struct packed {
    logic [1:0]         retry;
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
    logic [1:0]         track;
    logic [STEP_W-1:0]  step;
  } apr_user_t;


  // Sector as the detection path sees it, one entry a slot
  typedef struct packed {
    logic                                           valid;
    logic [TAG_W-1:0]                               tag;
    logic [EPOCH_W-1:0]                             epoch;
    mode_e                                          mode;
    logic [STEP_W-1:0]                              data_len;
    logic [3:0]                                     llr_scale;
    logic [NUM_TRACKS-1:0][OWN_TAPS-1:0][TAP_W-1:0] target_own;
    logic [NUM_TRACKS-1:0][ITI_TAPS-1:0][TAP_W-1:0] target_iti;
    logic [NUM_TRACKS-1:0][VAR_W-1:0]               var_sync;
    logic [NUM_TRACKS-1:0][VAR_W-1:0]               var_end;
    logic                                           ended;
    logic                                           aborted;
    logic [STEP_W-1:0]                              end_step;
    logic [1:0]                                     iterations;
    logic [1:0]                                     iterations_done;
    logic                                           apr_pending;
    logic [1:0]                                     apr_retry;
    logic                                           nbr_enable;
  } sector_cfg_t;


  // Sequencer state seen by the sample-path loops
  typedef struct packed {
    logic              active;
    mode_e             mode;
    logic [SLOT_W-1:0] slot;
    logic              preamble;
    logic              data;
    logic              sync_pulse;
    logic              end_pulse;
    logic              nbr_use;
    logic [1:0]        seed_set;
    logic [STEP_W-1:0] step;
  } seq_t;

  // Per-step sideband from a BMU lane to its LLR lane
  typedef struct packed {
    logic                valid;
    logic                ctx;
    logic                erase;
    logic [1:0][APR_W:0] apriori;
  } side_t;

  // Read ports shared by the lane-facing stores
  localparam int NUM_REQ = NUM_LANES * NUM_CONTEXTS;
  localparam int WORD_W = STEP_W - $clog2(WORD_STEPS);

  typedef struct packed {
    logic [WORD_STEPS-1:0] error;
    logic [WORD_STEPS-1:0] bits;
  } nbr_word_t;

  typedef logic [1:0][WORD_STEPS-1:0][LLR_W-1:0] apr_word_t;

  // Counted events, one bit each
  localparam int EV_CMD_EMPTY = 0;
  localparam int EV_SYNC_FAIL = 1;
  localparam int EV_ABORT = 2;
  localparam int EV_OVERFLOW = 3;
  localparam int EV_NBR_ERROR = 4;
  localparam int EV_APR_DISCARD = 5;
  localparam int EV_RETRY_REJECT = 6;
  localparam int EV_READER_FAIL = 7;
  localparam int NUM_EVENTS = 8;

  // Units taking part in the datapath soft-reset drain
  localparam int DRAIN_SYNC = 0;
  localparam int DRAIN_BUFFER = 1;
  localparam int DRAIN_SCHEDULER = 2;
  localparam int DRAIN_LLR = 3;
  localparam int DRAIN_AXI = 4;
  localparam int NUM_DRAIN = 5;

  localparam int LLR_USER_W = $bits(llr_user_t);
  localparam int APR_USER_W = $bits(apr_user_t);

  // AXI4 burst and response codes
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

endpackage
