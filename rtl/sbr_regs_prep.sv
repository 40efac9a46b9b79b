// Command preparer: takes a slot for the head command, snapshots its zone and starts the fetch
//
// The zone table lives in a single-port RAM shared with APB. A load reads the
// zone's used words into the snapshot registers, one a cycle, and APB zone
// accesses wait while it runs, so a snapshot never holds half of a write.
// Every RAM request is decided a cycle early and held in flops that drive the
// macro pins, so APB hands in its requests for the next cycle. The prepared
// command is offered to the sequencer once the load is done and the neighbor
// fetch, if any, has been accepted.
module sbr_regs_prep
  import sbr_pkg::*;
#(
    parameter int ZONE_USED   = 160,
    parameter int ZONE_ADDR_W = ZONE_W + $clog2(ZONE_WORDS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_allow,
    // Command queue head
    input  logic                        i_cmd_available,
    input  cmd_t                        i_cmd_head,
    output logic                        o_cmd_dequeue,
    // Scheduler slots
    input  logic                        i_slot_free_valid,
    input  logic      [     SLOT_W-1:0] i_slot_free,
    output logic                        o_slot_take,
    // Sequencer
    output logic                        o_cmd_valid,
    output cmd_t                        o_cmd,
    output zone_cfg_t                   o_cmd_zone,
    output logic      [     SLOT_W-1:0] o_cmd_slot,
    input  logic                        i_cmd_pop,
    // Neighbor fetch
    output logic                        o_fetch_valid,
    output logic      [     SLOT_W-1:0] o_fetch_slot,
    output logic      [ AXI_ADDR_W-1:0] o_fetch_addr,
    output logic      [     STEP_W-1:0] o_fetch_len,
    input  logic                        i_fetch_ready,
    // APB side of the zone table, requests for the next cycle
    input  logic                        i_zone_read,
    input  logic                        i_zone_write,
    input  logic                        i_zone_write_done,
    input  logic      [ZONE_ADDR_W-1:0] i_zone_addr,
    input  logic      [ APB_DATA_W-1:0] i_zone_wdata,
    output logic      [ APB_DATA_W-1:0] o_zone_rdata,
    output logic                        o_zone_busy,
    output logic                        o_zone_busy_nxt,
    output logic                        o_preparing
);

  localparam int WORD_INDEX_W = $clog2(ZONE_WORDS);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(ZONE_USED - 1);
  localparam int SEED_BASE = 16;

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_LOAD,
    PREP_READY
  } prep_state_e;

  prep_state_e state_r;
  cmd_t cmd_r;
  logic [SLOT_W-1:0] slot_r;
  logic fetch_pending_r;
  logic reading_r;
  logic [WORD_INDEX_W-1:0] read_index_r;
  logic capture_r;
  logic [WORD_INDEX_W-1:0] capture_index_r;
  logic [ZONE_USED-1:0][APB_DATA_W-1:0] word_r;
  logic take;
  logic load_done;
  logic reading_nxt;
  logic [WORD_INDEX_W-1:0] read_index_nxt;
  logic [ZONE_W-1:0] zone_nxt;
  logic load_read_nxt;
  logic load_read_r;
  logic ram_enable_nxt;
  logic ram_enable_r;
  logic ram_write_r;
  logic [ZONE_ADDR_W-1:0] ram_addr_r;
  logic [APB_DATA_W-1:0] ram_wdata_r;
  logic forward;
  logic [APB_DATA_W-1:0] capture_data;

  assign take      = (state_r == PREP_IDLE) && i_allow && i_cmd_available && i_slot_free_valid;
  assign load_done = (state_r == PREP_LOAD) && !reading_r && !capture_r && !fetch_pending_r;

  // Load progress
  // load_read_r marks a cycle in which the RAM reads word read_index_r for
  // the load. An APB write due in the next cycle takes the RAM and the load
  // waits a cycle.
  always_comb begin
    reading_nxt    = reading_r;
    read_index_nxt = read_index_r;
    if (load_read_r) begin
      read_index_nxt = read_index_r + 1'b1;
      if (read_index_r == LAST_WORD) reading_nxt = 1'b0;
    end
    if (take) begin
      reading_nxt    = 1'b1;
      read_index_nxt = '0;
    end
    if (i_clear) begin
      reading_nxt    = 1'b0;
      read_index_nxt = '0;
    end
  end

  assign zone_nxt      = take ? i_cmd_head.zone : cmd_r.zone;
  assign load_read_nxt = reading_nxt && !i_zone_write;

  // Preparer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r         <= PREP_IDLE;
      fetch_pending_r <= 1'b0;
      reading_r       <= 1'b0;
      read_index_r    <= '0;
      capture_r       <= 1'b0;
    end else begin
      capture_r    <= load_read_r;
      reading_r    <= reading_nxt;
      read_index_r <= read_index_nxt;
      if (o_fetch_valid && i_fetch_ready) fetch_pending_r <= 1'b0;

      case (state_r)
        PREP_IDLE: begin
          if (take) begin
            state_r         <= PREP_LOAD;
            fetch_pending_r <= i_cmd_head.nbr_enable;
          end
        end
        PREP_LOAD: begin
          if (load_done) state_r <= PREP_READY;
        end
        PREP_READY: begin
          if (i_cmd_pop) state_r <= PREP_IDLE;
        end
        default: state_r <= PREP_IDLE;
      endcase
    end
  end

  // Command and slot of the sector being prepared
  always_ff @(posedge i_clk) begin
    if (take) begin
      cmd_r  <= i_cmd_head;
      slot_r <= i_slot_free;
    end
    capture_index_r <= read_index_r;
  end

  // Zone RAM requests
  // APB reads and writes never meet each other, and an APB read never meets
  // a load, because APB zone accesses wait while reading_r is set.
  assign ram_enable_nxt = i_zone_read || i_zone_write || load_read_nxt;

  // A write whose PREADY cycle is the first cycle of a hardware reset has
  // completed, so its request is still taken. Nothing else is.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_enable_r <= i_zone_write_done;
      ram_write_r  <= i_zone_write_done;
      load_read_r  <= 1'b0;
    end else begin
      ram_enable_r <= ram_enable_nxt;
      ram_write_r  <= i_zone_write;
      load_read_r  <= load_read_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_enable_nxt) ram_addr_r <= load_read_nxt ? {zone_nxt, read_index_nxt} : i_zone_addr;
    if (i_zone_write) ram_wdata_r <= i_zone_wdata;
  end

  sbr_ram_sp #(
      .WIDTH(APB_DATA_W),
      .DEPTH(NUM_ZONES * ZONE_WORDS)
  ) u_zone_ram (
      .i_clk  (i_clk),
      .i_en   (ram_enable_r),
      .i_we   (ram_write_r),
      .i_addr (ram_addr_r),
      .i_wdata(ram_wdata_r),
      .o_rdata(o_zone_rdata)
  );

  // Snapshot words
  // A byte-masked APB write reaches the RAM in the cycle after PREADY. If the
  // load read the same word in the cycle before, the snapshot takes the
  // written word instead, because the write completed on APB first.
  assign forward      = ram_write_r && (ram_addr_r == {cmd_r.zone, capture_index_r});
  assign capture_data = forward ? ram_wdata_r : o_zone_rdata;

  always_ff @(posedge i_clk) begin
    if (capture_r) word_r[capture_index_r] <= capture_data;
  end

  // Snapshot fields
  always_comb begin
    zone_cfg_t zone;
    zone                  = '0;
    zone.preamble_len     = word_r[0][11:0];
    zone.sync_pattern     = word_r[1][SYNC_MAX-1:0];
    zone.sync_len         = word_r[2][5:0];
    zone.sync_tolerance   = word_r[2][11:8];
    zone.sync_window      = word_r[2][27:16];
    zone.sync_threshold   = word_r[0][27:16];
    zone.sync_retry_limit = word_r[0][31:28];
    zone.postamble_len    = word_r[3][7:0];
    zone.dc_shift         = word_r[3][11:8];
    zone.agc_shift        = word_r[3][15:12];
    zone.agc_target       = word_r[3][16+:FE_W];
    for (int r = 0; r < NUM_READERS; r++) begin
      zone.delay_int[r]  = word_r[4][4*r+:4];
      zone.delay_frac[r] = word_r[4][16+4*r+:4];
    end
    zone.timing_kp_shift   = word_r[5][3:0];
    zone.timing_ki_shift   = word_r[5][7:4];
    zone.lms_shift         = word_r[5][11:8];
    zone.var_shift         = word_r[5][15:12];
    zone.agc_pre_target    = word_r[5][16+:FE_W];
    zone.lol_threshold     = word_r[6][11:0];
    zone.lol_count         = word_r[6][23:16];
    zone.ta_threshold      = word_r[7][11:0];
    zone.ta_adc_threshold  = word_r[7][31:26];
    zone.dropout_threshold = word_r[7][16+:FE_W];
    zone.dropout_len       = word_r[8][7:0];
    zone.erase_pre         = word_r[8][15:8];
    zone.erase_post        = word_r[8][23:16];
    zone.fail_len          = word_r[9][15:0];
    zone.retry.retries     = word_r[8][25:24];
    zone.retry.keep        = word_r[8][26];
    zone.retry.scale       = word_r[9][27:24];
    for (int n = 0; n < RETRY_MAX; n++) begin
      zone.retry.action[n] = retry_action_e'(word_r[9][16+2*n+:2]);
    end
    for (int t = 0; t < NUM_TRACKS; t++) begin
      for (int j = 0; j < OWN_TAPS; j++) zone.target_own[t][j] = word_r[10+t][TAP_W*j+:TAP_W];
      for (int j = 0; j < ITI_TAPS; j++) zone.target_iti[t][j] = word_r[13+t][TAP_W*j+:TAP_W];
      zone.var_floor[t] = word_r[13+t][31-:VAR_FLOOR_W];
    end
    for (int s = 0; s < NUM_SEED_SETS; s++) begin
      for (int t = 0; t < NUM_TRACKS; t++) begin
        for (int r = 0; r < NUM_READERS; r++) begin
          for (int k = 0; k < MAX_FIR_TAPS; k++) begin
            zone.seed[s][t][r][k] = word_r[SEED_BASE+4*(9*s+3*t+r)+k/2][16*(k%2)+:COEF_W];
          end
        end
      end
    end
    o_cmd_zone = zone;
  end

  // Outputs
  assign o_slot_take     = take;
  assign o_cmd_dequeue   = take;
  assign o_cmd_valid     = state_r == PREP_READY;
  assign o_cmd           = cmd_r;
  assign o_cmd_slot      = slot_r;
  assign o_fetch_valid   = fetch_pending_r;
  assign o_fetch_slot    = slot_r;
  assign o_fetch_addr    = cmd_r.nbr_addr;
  assign o_fetch_len     = cmd_r.data_len;
  assign o_zone_busy     = reading_r;
  assign o_zone_busy_nxt = reading_nxt;
  assign o_preparing     = state_r != PREP_IDLE;

  // Checks
`ifndef SYNTHESIS
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_take |-> i_slot_free_valid);

  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_pop |-> o_cmd_valid)
  else $error("sbr_regs_prep: command popped while none is offered");

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_cmd_valid && !i_cmd_pop |=> o_cmd_valid && $stable(
      o_cmd
  ) && $stable(
      o_cmd_slot
  ));

  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      o_fetch_addr
  ));

  a_zone_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_zone_read |-> !reading_nxt && !i_zone_write);

  // The registered request is the word the load counts, and a write is never
  // taken for a load read
  a_load_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load_read_r |-> ram_enable_r && !ram_write_r &&
                   ram_addr_r == {cmd_r.zone, read_index_r});

  a_load_only_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_read_r |-> reading_r);

  // Every used word is captured once and in order before the load is done
  logic [WORD_INDEX_W:0] captured_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || take) captured_r <= '0;
    else if (capture_r) captured_r <= captured_r + 1'b1;
  end

  a_capture_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   capture_r |-> (WORD_INDEX_W + 1)'(capture_index_r) == captured_r);

  a_load_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   load_done |-> captured_r == (WORD_INDEX_W + 1)'(ZONE_USED));

  // A forwarded word can only be the first of a load
  a_forward_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   capture_r && forward |-> capture_index_r == '0);

  a_fetch_before_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> !o_fetch_valid);
`endif

endmodule
