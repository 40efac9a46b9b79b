// One BMU lane in front of one engine. Each of the two contexts fetches its
// window's sample, neighbor or decision, and a-priori words through its own
// requesters, and a step goes into the metric pipeline once every word it
// needs is at the head of its response FIFO. Context 0 steps in even cycles
// and context 1 in odd ones, so the engine sees each context every second cycle.
module sbr_bmu_lane
  import sbr_pkg::*;
  import sbr_bmu_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_clear,
    input  logic                                           i_issue_valid,
    input  logic                                           i_issue_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    // Output tracks, iteration, retirement slot and last-window flag are the LLR unit's.
    input  win_desc_t                                      i_issue_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // A lane reads the targets, variances, data length and abort state only.
    input  sector_cfg_t [   NUM_SLOTS-1:0]                 i_sector_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [   NUM_SLOTS-1:0][    STEP_W-1:0] i_buf_written,
    input  logic        [   NUM_SLOTS-1:0][    STEP_W-1:0] i_nbr_written,
    output logic        [NUM_CONTEXTS-1:0]                 o_buf_rd_valid,
    output logic        [NUM_CONTEXTS-1:0][    SLOT_W-1:0] o_buf_rd_slot,
    output logic        [NUM_CONTEXTS-1:0][    WORD_W-1:0] o_buf_rd_word,
    input  logic        [NUM_CONTEXTS-1:0]                 i_buf_rd_ready,
    input  logic        [NUM_CONTEXTS-1:0]                 i_buf_rdata_valid,
    input  buf_word_t   [NUM_CONTEXTS-1:0]                 i_buf_rdata,
    output logic        [NUM_CONTEXTS-1:0]                 o_buf_rdata_pop,
    output logic        [NUM_CONTEXTS-1:0]                 o_nbr_rd_valid,
    output logic        [NUM_CONTEXTS-1:0][    SLOT_W-1:0] o_nbr_rd_slot,
    output logic        [NUM_CONTEXTS-1:0][    WORD_W-1:0] o_nbr_rd_word,
    input  logic        [NUM_CONTEXTS-1:0]                 i_nbr_rd_ready,
    input  logic        [NUM_CONTEXTS-1:0]                 i_nbr_rdata_valid,
    input  nbr_word_t   [NUM_CONTEXTS-1:0]                 i_nbr_rdata,
    output logic        [NUM_CONTEXTS-1:0]                 o_nbr_rdata_pop,
    output logic        [NUM_CONTEXTS-1:0]                 o_dec_rd_valid,
    output logic        [NUM_CONTEXTS-1:0][    SLOT_W-1:0] o_dec_rd_slot,
    output logic        [NUM_CONTEXTS-1:0][    WORD_W-1:0] o_dec_rd_word,
    input  logic        [NUM_CONTEXTS-1:0]                 i_dec_rd_ready,
    input  logic        [NUM_CONTEXTS-1:0]                 i_dec_rdata_valid,
    input  logic        [NUM_CONTEXTS-1:0][WORD_STEPS-1:0] i_dec_rdata,
    output logic        [NUM_CONTEXTS-1:0]                 o_dec_rdata_pop,
    output logic        [NUM_CONTEXTS-1:0]                 o_apr_rd_valid,
    output logic        [NUM_CONTEXTS-1:0][    SLOT_W-1:0] o_apr_rd_slot,
    output logic        [NUM_CONTEXTS-1:0][           1:0] o_apr_rd_track,
    output logic        [NUM_CONTEXTS-1:0][    WORD_W-1:0] o_apr_rd_word,
    input  logic        [NUM_CONTEXTS-1:0]                 i_apr_rd_ready,
    input  logic        [NUM_CONTEXTS-1:0]                 i_apr_rdata_valid,
    input  apr_word_t   [NUM_CONTEXTS-1:0]                 i_apr_rdata,
    output logic        [NUM_CONTEXTS-1:0]                 o_apr_rdata_pop,
    output eng_in_t                                        o_engine,
    output side_t                                          o_side
);

  localparam int LANE_W = $clog2(WORD_STEPS);
  localparam int SETUP_W = $clog2(SETUP_CYCLES + 1);
  localparam logic [WORD_W-1:0] DATA_FIRST_WORD = unsigned'(WORD_W'(STEP_BIAS / WORD_STEPS));

  typedef enum logic [1:0] {
    CTX_IDLE  = 2'd0,
    CTX_SETUP = 2'd1,
    CTX_PRIME = 2'd2,
    CTX_RUN   = 2'd3
  } ctx_state_e;

  // Context registers
  ctx_state_e [NUM_CONTEXTS-1:0] state_r;
  logic [NUM_CONTEXTS-1:0][SETUP_W-1:0] setup_r;
  logic [NUM_CONTEXTS-1:0][BUILD_W-1:0] build_count_r;
  logic [NUM_CONTEXTS-1:0][SLOT_W-1:0] slot_r;
  logic [NUM_CONTEXTS-1:0][1:0] track_low_r;
  logic [NUM_CONTEXTS-1:0] first_pass_r;
  logic [NUM_CONTEXTS-1:0] known_r;
  logic [NUM_CONTEXTS-1:0] decided_r;
  logic [NUM_CONTEXTS-1:0] apriori_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] step_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] first_step_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] core_first_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] core_last_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] last_step_r;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] data_end_r;
  logic [NUM_CONTEXTS-1:0][1:0] prev_bit_r;
  logic [NUM_CONTEXTS-1:0][1:0] prev_use_r;
  ctx_param_t [NUM_CONTEXTS-1:0] param_r;
  logic phase_r;

  // Issue
  logic [NUM_CONTEXTS-1:0] issue;
  logic [WORD_W-1:0] issue_first_word;
  logic [WORD_W-1:0] issue_last_word;
  logic [STEP_W-1:0] issue_data_end;
  logic [WORD_W-1:0] issue_data_last_word;

  assign issue_first_word = WORD_W'(i_issue_desc.first_step >> $clog2(WORD_STEPS));
  assign issue_last_word = WORD_W'(i_issue_desc.last_step >> $clog2(WORD_STEPS));
  assign issue_data_end = unsigned'(STEP_W'(STEP_BIAS)) + i_sector_cfg[i_issue_desc.slot].data_len;
  assign issue_data_last_word = WORD_W'(issue_data_end >> $clog2(WORD_STEPS)) - 1'b1;

  for (genvar ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin : g_issue
    localparam logic CTX_BIT = ctx == 1;

    assign issue[ctx] = i_issue_valid && i_issue_ctx == CTX_BIT;
  end

  // Fetchers, one per context and port
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] buf_word;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] buf_next;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] buf_stop;
  logic [NUM_CONTEXTS-1:0] buf_allowed;
  logic [NUM_CONTEXTS-1:0] buf_empty;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] nbr_word;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] nbr_next;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] nbr_stop;
  logic [NUM_CONTEXTS-1:0] nbr_allowed;
  logic [NUM_CONTEXTS-1:0] nbr_empty;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] dec_word;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] dec_next;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] dec_stop;
  logic [NUM_CONTEXTS-1:0] dec_empty;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] apr_word;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] apr_next;
  logic [NUM_CONTEXTS-1:0][WORD_W-1:0] apr_stop;
  logic [NUM_CONTEXTS-1:0] apr_empty;
  logic [NUM_CONTEXTS-1:0][3:0] skip;
  logic apr_enable;
  logic [WORD_W-1:0] apr_first_word;
  logic [WORD_W-1:0] apr_last_word;

  assign apr_first_word = (issue_first_word > DATA_FIRST_WORD) ? issue_first_word : DATA_FIRST_WORD;
  assign apr_last_word = (issue_last_word < issue_data_last_word) ? issue_last_word
      : issue_data_last_word;
  assign apr_enable = i_issue_desc.apriori && apr_first_word <= apr_last_word;

  logic [NUM_CONTEXTS-1:0] aborted;
  logic [NUM_CONTEXTS-1:0][STEP_W-1:0] end_step;

  for (genvar ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin : g_fetch
    assign aborted[ctx] = i_sector_cfg[slot_r[ctx]].aborted;
    assign end_step[ctx] = i_sector_cfg[slot_r[ctx]].end_step;

    // Words wholly past the end of an aborted sector are never fetched.
    assign skip[ctx][0] = aborted[ctx] && {buf_word[ctx], 4'b0} >= end_step[ctx];
    assign skip[ctx][1] = aborted[ctx] && {nbr_word[ctx], 4'b0} >= end_step[ctx];
    assign skip[ctx][2] = aborted[ctx] && {dec_word[ctx], 4'b0} >= end_step[ctx];
    assign skip[ctx][3] = aborted[ctx] && {apr_word[ctx], 4'b0} >= end_step[ctx];

    // The last word of an aborted sector may be partial, and it is still read.
    assign buf_allowed[ctx] = {buf_word[ctx] + 1'b1, 4'b0} <= i_buf_written[slot_r[ctx]]
        || (aborted[ctx] && {buf_word[ctx], 4'b0} < end_step[ctx]);
    assign nbr_allowed[ctx] = {nbr_word[ctx] + 1'b1, 4'b0} <= i_nbr_written[slot_r[ctx]]
        || {nbr_word[ctx], 4'b0} >= data_end_r[ctx];

    sbr_bmu_fetch u_buf_fetch (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (i_clear),
        .i_start     (issue[ctx]),
        .i_enable    (1'b1),
        .i_first_word(issue_first_word),
        .i_last_word (issue_last_word),
        .o_word      (buf_word[ctx]),
        .i_allowed   (buf_allowed[ctx]),
        .i_skip      (skip[ctx][0]),
        .o_req_valid (o_buf_rd_valid[ctx]),
        .i_req_ready (i_buf_rd_ready[ctx]),
        .i_pop       (o_buf_rdata_pop[ctx]),
        .o_next      (buf_next[ctx]),
        .o_stop      (buf_stop[ctx]),
        .o_empty     (buf_empty[ctx])
    );

    sbr_bmu_fetch u_nbr_fetch (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (i_clear),
        .i_start     (issue[ctx]),
        .i_enable    (i_issue_desc.iti == ITI_KNOWN),
        .i_first_word(issue_first_word - 1'b1),
        .i_last_word (issue_last_word),
        .o_word      (nbr_word[ctx]),
        .i_allowed   (nbr_allowed[ctx]),
        .i_skip      (skip[ctx][1]),
        .o_req_valid (o_nbr_rd_valid[ctx]),
        .i_req_ready (i_nbr_rd_ready[ctx]),
        .i_pop       (o_nbr_rdata_pop[ctx]),
        .o_next      (nbr_next[ctx]),
        .o_stop      (nbr_stop[ctx]),
        .o_empty     (nbr_empty[ctx])
    );

    sbr_bmu_fetch u_dec_fetch (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (i_clear),
        .i_start     (issue[ctx]),
        .i_enable    (i_issue_desc.iti == ITI_DECIDED),
        .i_first_word(issue_first_word - 1'b1),
        .i_last_word (issue_last_word),
        .o_word      (dec_word[ctx]),
        .i_allowed   (1'b1),
        .i_skip      (skip[ctx][2]),
        .o_req_valid (o_dec_rd_valid[ctx]),
        .i_req_ready (i_dec_rd_ready[ctx]),
        .i_pop       (o_dec_rdata_pop[ctx]),
        .o_next      (dec_next[ctx]),
        .o_stop      (dec_stop[ctx]),
        .o_empty     (dec_empty[ctx])
    );

    sbr_bmu_fetch u_apr_fetch (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (i_clear),
        .i_start     (issue[ctx]),
        .i_enable    (apr_enable),
        .i_first_word(apr_first_word),
        .i_last_word (apr_last_word),
        .o_word      (apr_word[ctx]),
        .i_allowed   (1'b1),
        .i_skip      (skip[ctx][3]),
        .o_req_valid (o_apr_rd_valid[ctx]),
        .i_req_ready (i_apr_rd_ready[ctx]),
        .i_pop       (o_apr_rdata_pop[ctx]),
        .o_next      (apr_next[ctx]),
        .o_stop      (apr_stop[ctx]),
        .o_empty     (apr_empty[ctx])
    );

    assign o_buf_rd_slot[ctx]  = slot_r[ctx];
    assign o_buf_rd_word[ctx]  = buf_word[ctx];
    assign o_nbr_rd_slot[ctx]  = slot_r[ctx];
    assign o_nbr_rd_word[ctx]  = nbr_word[ctx];
    assign o_dec_rd_slot[ctx]  = slot_r[ctx];
    assign o_dec_rd_word[ctx]  = dec_word[ctx];
    assign o_apr_rd_slot[ctx]  = slot_r[ctx];
    assign o_apr_rd_word[ctx]  = apr_word[ctx];
    assign o_apr_rd_track[ctx] = track_low_r[ctx];
  end

  // Stage 0: readiness of each context's next step
  logic [NUM_CONTEXTS-1:0] step_ready;
  logic [NUM_CONTEXTS-1:0] prime_ready;
  logic [NUM_CONTEXTS-1:0] go;
  logic [NUM_CONTEXTS-1:0] prime;
  logic [NUM_CONTEXTS-1:0] build;
  logic [NUM_CONTEXTS-1:0] word_end;
  logic [NUM_CONTEXTS-1:0] buf_have;
  logic [NUM_CONTEXTS-1:0] iti_have;
  logic [NUM_CONTEXTS-1:0] apr_have;
  logic [NUM_CONTEXTS-1:0] iti_on;
  logic [NUM_CONTEXTS-1:0] apr_range;
  logic [NUM_CONTEXTS-1:0] apr_need;
  logic [NUM_CONTEXTS-1:0] past_end;
  logic [NUM_CONTEXTS-1:0][WORD_STEPS-1:0] iti_bits;
  logic [NUM_CONTEXTS-1:0][WORD_STEPS-1:0] iti_error;
  logic [NUM_CONTEXTS-1:0] iti_head_valid;
  logic [NUM_CONTEXTS-1:0] iti_pop;

  for (genvar ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin : g_ready
    localparam logic CTX_BIT = ctx == 1;

    logic [WORD_W-1:0] word;
    logic [WORD_W-1:0] prime_word;
    logic [WORD_W-1:0] iti_next;
    logic [WORD_W-1:0] iti_stop;
    logic buf_ok;
    logic iti_ok;
    logic apr_ok;
    assign word = WORD_W'(step_r[ctx] >> LANE_W);
    assign prime_word = WORD_W'(first_step_r[ctx] >> LANE_W) - 1'b1;
    assign word_end[ctx] = step_r[ctx][LANE_W-1:0] == '1;
    assign past_end[ctx] = aborted[ctx] && step_r[ctx] >= end_step[ctx];

    assign iti_on[ctx] = known_r[ctx] || decided_r[ctx];
    assign iti_next = known_r[ctx] ? nbr_next[ctx] : dec_next[ctx];
    assign iti_stop = known_r[ctx] ? nbr_stop[ctx] : dec_stop[ctx];
    assign iti_head_valid[ctx] = known_r[ctx] ? i_nbr_rdata_valid[ctx] : i_dec_rdata_valid[ctx];
    assign iti_bits[ctx] = known_r[ctx] ? i_nbr_rdata[ctx].bits : i_dec_rdata[ctx];
    assign iti_error[ctx] = known_r[ctx] ? i_nbr_rdata[ctx].error : '0;

    // A word fetched before an abort is still popped, but past the end its
    // values are not used.
    assign apr_range[ctx] = apriori_r[ctx] && step_r[ctx] >= unsigned'(STEP_W'(STEP_BIAS))
        && step_r[ctx] < data_end_r[ctx];
    assign apr_need[ctx] = apr_range[ctx] && !past_end[ctx];

    assign buf_have[ctx] = word < buf_stop[ctx];
    assign iti_have[ctx] = word < iti_stop;
    assign apr_have[ctx] = word < apr_stop[ctx];

    assign buf_ok = buf_next[ctx] > word && (!buf_have[ctx] || i_buf_rdata_valid[ctx]);
    assign iti_ok = !iti_on[ctx] || (iti_next > word && (!iti_have[ctx] || iti_head_valid[ctx]));
    assign apr_ok = !apr_range[ctx]
        || (apr_next[ctx] > word && (!apr_have[ctx] || i_apr_rdata_valid[ctx]));

    assign step_ready[ctx] = buf_ok && iti_ok && apr_ok;
    assign prime_ready[ctx] = iti_next > prime_word
        && (prime_word >= iti_stop || iti_head_valid[ctx]);

    assign go[ctx] = phase_r == CTX_BIT && state_r[ctx] == CTX_RUN && step_ready[ctx];
    assign prime[ctx] = phase_r == CTX_BIT && state_r[ctx] == CTX_PRIME && prime_ready[ctx];
    assign build[ctx] = phase_r == CTX_BIT && state_r[ctx] == CTX_SETUP
        && setup_r[ctx] == unsigned'(SETUP_W'(SETUP_CYCLES));

    assign o_buf_rdata_pop[ctx] = go[ctx] && word_end[ctx] && buf_have[ctx];
    assign iti_pop[ctx] = (go[ctx] && word_end[ctx] && iti_on[ctx] && iti_have[ctx])
        || (prime[ctx] && iti_head_valid[ctx]);
    assign o_nbr_rdata_pop[ctx] = known_r[ctx] && iti_pop[ctx];
    assign o_dec_rdata_pop[ctx] = decided_r[ctx] && iti_pop[ctx];
    assign o_apr_rdata_pop[ctx] = go[ctx] && word_end[ctx] && apr_range[ctx] && apr_have[ctx];
  end

  // Stage 0: the step of the phase's context
  step_t step_nxt;
  step_t step_r0;

  always_comb begin
    logic ctx;
    logic [LANE_W-1:0] lane;
    logic [1:0] upper_track;
    ctx                  = phase_r;
    lane                 = step_r[ctx][LANE_W-1:0];
    upper_track          = (track_low_r[ctx] == 2'd0) ? 2'd1 : 2'd2;

    step_nxt.valid       = go[ctx];
    step_nxt.build       = build[ctx];
    step_nxt.build_index = build_count_r[ctx];
    step_nxt.ctx         = ctx;
    step_nxt.start       = step_r[ctx] == first_step_r[ctx];
    step_nxt.core        = step_r[ctx] >= core_first_r[ctx] && step_r[ctx] <= core_last_r[ctx];
    step_nxt.last        = step_r[ctx] == last_step_r[ctx];
    step_nxt.erase       = past_end[ctx] || !buf_have[ctx] || i_buf_rdata[ctx].erase[lane];
    step_nxt.sample[0]   = i_buf_rdata[ctx].sample[track_low_r[ctx]][lane];
    step_nxt.sample[1]   = i_buf_rdata[ctx].sample[upper_track][lane];

    // Bits of steps k, k-1 and k-2, the older ones from the previous word
    for (int j = 0; j < ITI_TAPS; j++) begin
      if (int'(lane) >= j) begin
        step_nxt.iti_bit[j] = iti_bits[ctx][int'(lane)-j];
        step_nxt.iti_use[j] = !iti_error[ctx][int'(lane)-j];
      end else begin
        step_nxt.iti_bit[j] = prev_bit_r[ctx][2+int'(lane)-j];
        step_nxt.iti_use[j] = prev_use_r[ctx][2+int'(lane)-j];
      end
      if (!iti_have[ctx]) step_nxt.iti_use[j] = 1'b0;
    end

    for (int j = 0; j < 2; j++) begin
      step_nxt.apriori[j] = (apr_need[ctx] && apr_have[ctx]) ? i_apr_rdata[ctx][j][lane] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      step_r0.valid <= 1'b0;
      step_r0.build <= 1'b0;
    end else begin
      step_r0.valid <= step_nxt.valid;
      step_r0.build <= step_nxt.build;
    end
  end

  always_ff @(posedge i_clk) step_r0[$bits(step_t)-3:0] <= step_nxt[$bits(step_t)-3:0];

  // Setup reads the sector through one shared slot multiplexer, because only
  // one context can be in its first setup cycle.
  logic [NUM_CONTEXTS-1:0] setup_first;
  logic setup_ctx;
  logic [1:0] setup_low;
  logic [1:0] setup_up;
  logic [NUM_TRACKS-1:0][OWN_TAPS-1:0][TAP_W-1:0] setup_own;
  logic [NUM_TRACKS-1:0][ITI_TAPS-1:0][TAP_W-1:0] setup_iti;
  logic [NUM_TRACKS-1:0][VAR_W-1:0] setup_var_sync;
  logic [NUM_TRACKS-1:0][VAR_W-1:0] setup_var_end;
  logic [1:0][VAR_W-1:0] variance_r;
  logic [1:0][SCALE_W-1:0] scale;

  for (genvar ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin : g_setup
    assign setup_first[ctx] = state_r[ctx] == CTX_SETUP && setup_r[ctx] == '0;
  end

  assign setup_ctx      = setup_first[1];
  assign setup_low      = track_low_r[setup_ctx];
  assign setup_up       = (setup_low == 2'd0) ? 2'd1 : 2'd2;
  assign setup_own      = i_sector_cfg[slot_r[setup_ctx]].target_own;
  assign setup_iti      = i_sector_cfg[slot_r[setup_ctx]].target_iti;
  assign setup_var_sync = i_sector_cfg[slot_r[setup_ctx]].var_sync;
  assign setup_var_end  = i_sector_cfg[slot_r[setup_ctx]].var_end;

  always_ff @(posedge i_clk) begin
    if (setup_first != '0) begin
      variance_r[0] <= first_pass_r[setup_ctx] ? setup_var_sync[setup_low]
          : setup_var_end[setup_low];
      variance_r[1] <= first_pass_r[setup_ctx] ? setup_var_sync[setup_up] : setup_var_end[setup_up];
    end
  end

  for (genvar j = 0; j < 2; j++) begin : g_weight
    sbr_bmu_weight u_weight (
        .i_clk     (i_clk),
        .i_variance(variance_r[j]),
        .o_scale   (scale[j])
    );
  end

  // Table taps: P and Q for the upper track of a pair or the single track (Q then
  // holds own delays 3 and 4), L for the lower track of a pair
  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      if (issue[ctx]) begin
        param_r[ctx].pair   <= i_issue_desc.sub != SUB_SINGLE;
        param_r[ctx].iti_on <= i_issue_desc.iti != ITI_NONE;
      end
      if (setup_first[ctx]) begin
        logic [1:0] track_a;
        track_a = param_r[ctx].pair ? setup_up : setup_low;
        for (int j = 0; j < ITI_TAPS; j++) begin
          param_r[ctx].iti_low[j] <= tap_t'(setup_iti[setup_low][j]);
        end
        param_r[ctx].table_tap[TABLE_P][0] <= tap_t'(1 << TAP_FRAC);
        param_r[ctx].table_tap[TABLE_P][1] <= tap_t'(setup_own[track_a][0]);
        param_r[ctx].table_tap[TABLE_P][2] <= tap_t'(setup_own[track_a][1]);
        if (param_r[ctx].pair) begin
          for (int j = 0; j < ITI_TAPS; j++) begin
            param_r[ctx].table_tap[TABLE_Q][j] <= tap_t'(setup_iti[setup_up][j]);
          end
        end else begin
          param_r[ctx].table_tap[TABLE_Q][0] <= '0;
          param_r[ctx].table_tap[TABLE_Q][1] <= tap_t'(setup_own[setup_low][2]);
          param_r[ctx].table_tap[TABLE_Q][2] <= tap_t'(setup_own[setup_low][3]);
        end
        param_r[ctx].table_tap[TABLE_L][0] <= tap_t'(1 << TAP_FRAC);
        param_r[ctx].table_tap[TABLE_L][1] <= tap_t'(setup_own[setup_low][0]);
        param_r[ctx].table_tap[TABLE_L][2] <= tap_t'(setup_own[setup_low][1]);
      end
      if (state_r[ctx] == CTX_SETUP && setup_r[ctx] == unsigned'(SETUP_W'(SETUP_CYCLES - 1))) begin
        param_r[ctx].scale_low <= scale[0];
        param_r[ctx].scale_a   <= param_r[ctx].pair ? scale[1] : scale[0];
      end
    end
  end

  // Context state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= '{default: CTX_IDLE};
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
      for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
        case (state_r[ctx])
          CTX_IDLE:  if (issue[ctx]) state_r[ctx] <= CTX_SETUP;
          CTX_SETUP: begin
            if (build[ctx] && build_count_r[ctx] == unsigned'(BUILD_W'(BUILD_SLOTS - 1))) begin
              state_r[ctx] <= iti_on[ctx] ? CTX_PRIME : CTX_RUN;
            end
          end
          CTX_PRIME: if (prime[ctx]) state_r[ctx] <= CTX_RUN;
          CTX_RUN:   if (go[ctx] && step_r[ctx] == last_step_r[ctx]) state_r[ctx] <= CTX_IDLE;
          default:   state_r[ctx] <= CTX_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      if (issue[ctx]) begin
        slot_r[ctx]        <= i_issue_desc.slot;
        track_low_r[ctx]   <= i_issue_desc.track_low;
        first_pass_r[ctx]  <= i_issue_desc.pass == PASS_FIRST;
        known_r[ctx]       <= i_issue_desc.iti == ITI_KNOWN;
        decided_r[ctx]     <= i_issue_desc.iti == ITI_DECIDED;
        apriori_r[ctx]     <= i_issue_desc.apriori;
        step_r[ctx]        <= i_issue_desc.first_step;
        first_step_r[ctx]  <= i_issue_desc.first_step;
        core_first_r[ctx]  <= i_issue_desc.core_first;
        core_last_r[ctx]   <= i_issue_desc.core_last;
        last_step_r[ctx]   <= i_issue_desc.last_step;
        data_end_r[ctx]    <= issue_data_end;
        setup_r[ctx]       <= '0;
        build_count_r[ctx] <= '0;
        prev_bit_r[ctx]    <= '0;
        prev_use_r[ctx]    <= '0;
      end else begin
        if (state_r[ctx] == CTX_SETUP && setup_r[ctx] != unsigned'(SETUP_W'(SETUP_CYCLES))) begin
          setup_r[ctx] <= setup_r[ctx] + 1'b1;
        end
        if (build[ctx]) build_count_r[ctx] <= build_count_r[ctx] + 1'b1;
        if (go[ctx]) step_r[ctx] <= step_r[ctx] + 1'b1;
        if ((prime[ctx] && iti_head_valid[ctx]) || (go[ctx] && word_end[ctx] && iti_have[ctx])) begin
          prev_bit_r[ctx] <= iti_bits[ctx][WORD_STEPS-1-:2];
          prev_use_r[ctx] <= ~iti_error[ctx][WORD_STEPS-1-:2];
        end
      end
    end
  end

  sbr_bmu_metric u_metric (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_step  (step_r0),
      .i_param (param_r),
      .o_engine(o_engine),
      .o_side  (o_side)
  );

`ifndef SYNTHESIS
  // Checks
  for (genvar ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin : g_check
    a_issue_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue[ctx] |-> state_r[ctx] == CTX_IDLE)
    else $error("window issued to busy context %0d", ctx);

    a_window_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue[ctx] |-> i_issue_desc.first_step[LANE_W-1:0] == '0 && i_issue_desc.last_step[LANE_W-1:0] == '1)
    else $error("window on context %0d is not word aligned", ctx);

    a_buf_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_buf_rdata_pop[ctx] |-> i_buf_rdata_valid[ctx])
    else $error("sample word popped before it arrived");

    a_nbr_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_nbr_rdata_pop[ctx] |-> i_nbr_rdata_valid[ctx])
    else $error("neighbor word popped before it arrived");

    a_dec_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_dec_rdata_pop[ctx] |-> i_dec_rdata_valid[ctx])
    else $error("decision word popped before it arrived");

    a_apr_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_apr_rdata_pop[ctx] |-> i_apr_rdata_valid[ctx])
    else $error("a-priori word popped before it arrived");

    a_window_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $fell(
        state_r[ctx] == CTX_RUN
    ) |-> buf_empty[ctx] && nbr_empty[ctx] && dec_empty[ctx] && apr_empty[ctx])
    else $error("context %0d finished with words outstanding", ctx);
  end

  a_setup_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(setup_first))
  else $error("both contexts in their first setup cycle");

  a_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_engine.valid ##1 o_engine.valid |-> o_engine.ctx != $past(
      o_engine.ctx
  ))
  else $error("one context stepped in two consecutive cycles");
`endif

endmodule
