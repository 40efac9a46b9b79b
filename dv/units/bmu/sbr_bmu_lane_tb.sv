// Stimulus-file harness for one BMU lane with behavioral stores
//
// Run with +stim=<file> +out=<file> +seed=<n>. The stimulus holds, in any
// order, whitespace-separated records:
//
//   cfg SLOT DATA_LEN VS0 VS1 VS2 VE0 VE1 VE2 OWN[t][j] (12) ITI[t][j] (9)
//   mem SLOT STEP S0 S1 S2 ERASE KBIT KERR DEC APR0 APR1 APR2
//   win CYCLE CTX SLOT PASS SUB TRACK_LOW ITI APRIORI FIRST CORE_FIRST CORE_LAST LAST
//   bound CYCLE SLOT BUF NBR DEC
//   abort CYCLE SLOT END_STEP
//   clear CYCLE
//   run CYCLES
//
// Samples and LLRs are signed decimal. The stores accept requests at random,
// answer after 2 to 9 cycles, and the decision store answers a word only once
// DEC covers it. A sample or neighbor word requested before BUF or NBR covers
// it comes back corrupted. CLEAR pulses i_clear for one cycle and empties every
// store queue, as the providers do. The output file gets one line per engine
// step and per side entry:
//
//   step CTX PAIR START CORE LAST BM[0][0] BM[0][1] .. BM[15][3]
//   side CTX ERASE APR0 APR1
//   rate CTX STEPS CYCLES     at the last step of a window, cycles from its first step
module sbr_bmu_lane_tb;

  import sbr_pkg::*;

  localparam int MAX_STEPS = 1024;
  localparam int RESET_CYCLES = 4;
  localparam int PORTS = 4;
  localparam int PORT_BUF = 0;
  localparam int PORT_NBR = 1;
  localparam int PORT_DEC = 2;
  localparam int PORT_APR = 3;

  typedef struct {
    int slot;
    int word;
    int track;
    int due;
    bit stale;
  } request_t;

  typedef struct {
    int        cycle;
    int        ctx;
    win_desc_t desc;
  } window_t;

  typedef struct {
    int cycle;
    int slot;
    int buf_bound;
    int nbr_bound;
    int dec_bound;
  } bound_t;

  typedef struct {
    int cycle;
    int slot;
    int end_step;
  } abort_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic issue_valid;
  logic issue_ctx;
  win_desc_t issue_desc;
  sector_cfg_t [NUM_SLOTS-1:0] sector_cfg;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] buf_written;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] nbr_written;
  int dec_written[NUM_SLOTS];

  logic [NUM_CONTEXTS-1:0][PORTS-1:0] rd_valid;
  logic [NUM_CONTEXTS-1:0][PORTS-1:0] rd_ready;
  logic [NUM_CONTEXTS-1:0][PORTS-1:0] rdata_valid;
  logic [NUM_CONTEXTS-1:0][PORTS-1:0] rdata_pop;
  logic [NUM_CONTEXTS-1:0][PORTS-1:0][SLOT_W-1:0] rd_slot;
  logic [NUM_CONTEXTS-1:0][PORTS-1:0][WORD_W-1:0] rd_word;
  logic [NUM_CONTEXTS-1:0][1:0] apr_track;
  buf_word_t [NUM_CONTEXTS-1:0] buf_rdata;
  nbr_word_t [NUM_CONTEXTS-1:0] nbr_rdata;
  logic [NUM_CONTEXTS-1:0][WORD_STEPS-1:0] dec_rdata;
  apr_word_t [NUM_CONTEXTS-1:0] apr_rdata;
  eng_in_t engine;
  side_t side;

  int sample[NUM_SLOTS][NUM_TRACKS][MAX_STEPS];
  bit erase[NUM_SLOTS][MAX_STEPS];
  bit kbit[NUM_SLOTS][MAX_STEPS];
  bit kerr[NUM_SLOTS][MAX_STEPS];
  bit dec[NUM_SLOTS][MAX_STEPS];
  int apr[NUM_SLOTS][NUM_TRACKS][MAX_STEPS];

  request_t queue[NUM_CONTEXTS][PORTS][$];
  window_t windows[$];
  bound_t bounds[$];
  abort_t aborts[$];
  int clears[$];
  int run_cycles;
  int cycle;
  int out_fd;
  logic signed [APR_W:0] apr_low;
  logic signed [APR_W:0] apr_up;

  sbr_bmu_lane u_lane (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_clear          (clear),
      .i_issue_valid    (issue_valid),
      .i_issue_ctx      (issue_ctx),
      .i_issue_desc     (issue_desc),
      .i_sector_cfg     (sector_cfg),
      .i_buf_written    (buf_written),
      .i_nbr_written    (nbr_written),
      .o_buf_rd_valid   ({rd_valid[1][PORT_BUF], rd_valid[0][PORT_BUF]}),
      .o_buf_rd_slot    ({rd_slot[1][PORT_BUF], rd_slot[0][PORT_BUF]}),
      .o_buf_rd_word    ({rd_word[1][PORT_BUF], rd_word[0][PORT_BUF]}),
      .i_buf_rd_ready   ({rd_ready[1][PORT_BUF], rd_ready[0][PORT_BUF]}),
      .i_buf_rdata_valid({rdata_valid[1][PORT_BUF], rdata_valid[0][PORT_BUF]}),
      .i_buf_rdata      (buf_rdata),
      .o_buf_rdata_pop  ({rdata_pop[1][PORT_BUF], rdata_pop[0][PORT_BUF]}),
      .o_nbr_rd_valid   ({rd_valid[1][PORT_NBR], rd_valid[0][PORT_NBR]}),
      .o_nbr_rd_slot    ({rd_slot[1][PORT_NBR], rd_slot[0][PORT_NBR]}),
      .o_nbr_rd_word    ({rd_word[1][PORT_NBR], rd_word[0][PORT_NBR]}),
      .i_nbr_rd_ready   ({rd_ready[1][PORT_NBR], rd_ready[0][PORT_NBR]}),
      .i_nbr_rdata_valid({rdata_valid[1][PORT_NBR], rdata_valid[0][PORT_NBR]}),
      .i_nbr_rdata      (nbr_rdata),
      .o_nbr_rdata_pop  ({rdata_pop[1][PORT_NBR], rdata_pop[0][PORT_NBR]}),
      .o_dec_rd_valid   ({rd_valid[1][PORT_DEC], rd_valid[0][PORT_DEC]}),
      .o_dec_rd_slot    ({rd_slot[1][PORT_DEC], rd_slot[0][PORT_DEC]}),
      .o_dec_rd_word    ({rd_word[1][PORT_DEC], rd_word[0][PORT_DEC]}),
      .i_dec_rd_ready   ({rd_ready[1][PORT_DEC], rd_ready[0][PORT_DEC]}),
      .i_dec_rdata_valid({rdata_valid[1][PORT_DEC], rdata_valid[0][PORT_DEC]}),
      .i_dec_rdata      (dec_rdata),
      .o_dec_rdata_pop  ({rdata_pop[1][PORT_DEC], rdata_pop[0][PORT_DEC]}),
      .o_apr_rd_valid   ({rd_valid[1][PORT_APR], rd_valid[0][PORT_APR]}),
      .o_apr_rd_slot    ({rd_slot[1][PORT_APR], rd_slot[0][PORT_APR]}),
      .o_apr_rd_track   (apr_track),
      .o_apr_rd_word    ({rd_word[1][PORT_APR], rd_word[0][PORT_APR]}),
      .i_apr_rd_ready   ({rd_ready[1][PORT_APR], rd_ready[0][PORT_APR]}),
      .i_apr_rdata_valid({rdata_valid[1][PORT_APR], rdata_valid[0][PORT_APR]}),
      .i_apr_rdata      (apr_rdata),
      .o_apr_rdata_pop  ({rdata_pop[1][PORT_APR], rdata_pop[0][PORT_APR]}),
      .o_engine         (engine),
      .o_side           (side)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Stores: take requests and pops at the clock edge
  always @(posedge clk) begin
    if (rst_n && clear) begin
      for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
        for (int port = 0; port < PORTS; port++) queue[ctx][port].delete();
      end
    end else if (rst_n) begin
      for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
        for (int port = 0; port < PORTS; port++) begin
          if (rdata_pop[ctx][port]) void'(queue[ctx][port].pop_front());
          if (rd_valid[ctx][port] && rd_ready[ctx][port]) begin
            request_t request;
            request.slot  = int'(rd_slot[ctx][port]);
            request.word  = int'(rd_word[ctx][port]);
            request.track = int'(apr_track[ctx]);
            request.due   = cycle + 2 + $urandom_range(7, 0);
            request.stale = stale_request(port, request.slot, request.word);
            queue[ctx][port].push_back(request);
          end
        end
      end
    end
  end

  // A word requested before its store covers it is answered with wrong data,
  // so a lane that reads early fails the comparison.
  function automatic bit stale_request(input int port, input int slot, input int word);
    case (port)
      PORT_BUF: begin
        return 16 * (word + 1) > int'(buf_written[slot])
            && !(sector_cfg[slot].aborted && 16 * word < int'(sector_cfg[slot].end_step));
      end
      PORT_NBR: begin
        return 16 * (word + 1) > int'(nbr_written[slot])
            && 16 * word < STEP_BIAS + int'(sector_cfg[slot].data_len);
      end
      default: return 1'b0;
    endcase
  endfunction

  // Stores: present heads between edges
  always @(negedge clk) begin
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      for (int port = 0; port < PORTS; port++) begin
        rd_ready[ctx][port]    <= $urandom_range(9, 0) < 7;
        rdata_valid[ctx][port] <= 1'b0;
        if (queue[ctx][port].size() > 0) begin
          request_t head;
          head = queue[ctx][port][0];
          if (head.due <= cycle
              && (port != PORT_DEC || 16 * (head.word + 1) <= dec_written[head.slot])) begin
            rdata_valid[ctx][port] <= 1'b1;
          end
          for (int lane = 0; lane < WORD_STEPS; lane++) begin
            int step;
            step = 16 * head.word + lane;
            case (port)
              PORT_BUF: begin
                buf_rdata[ctx].erase[lane] <= erase[head.slot][step] ^ head.stale;
                for (int track = 0; track < NUM_TRACKS; track++) begin
                  buf_rdata[ctx].sample[track][lane] <= EQ_W'(sample[head.slot][track][step])
                      ^ {EQ_W{head.stale}};
                end
              end
              PORT_NBR: begin
                nbr_rdata[ctx].bits[lane]  <= kbit[head.slot][step] ^ head.stale;
                nbr_rdata[ctx].error[lane] <= kerr[head.slot][step];
              end
              PORT_DEC: dec_rdata[ctx][lane] <= dec[head.slot][step];
              default: begin
                apr_rdata[ctx][0][lane] <= LLR_W'(apr[head.slot][head.track][step]);
                apr_rdata[ctx][1][lane] <= (head.track < 2) ? LLR_W'(apr[head.slot][head.track+1][step]) : '0;
              end
            endcase
          end
        end
      end
    end
  end

  // Log
  int window_steps[NUM_CONTEXTS];
  int window_start[NUM_CONTEXTS];

  always @(negedge clk) begin
    if (rst_n && engine.valid) begin
      if (engine.start) begin
        window_steps[engine.ctx] = 0;
        window_start[engine.ctx] = cycle;
      end
      window_steps[engine.ctx]++;
      if (engine.last) begin
        $fdisplay(out_fd, "rate %0d %0d %0d", engine.ctx, window_steps[engine.ctx],
                  cycle - window_start[engine.ctx]);
      end
      $fwrite(out_fd, "step %0d %0d %0d %0d %0d", engine.ctx, engine.pair, engine.start,
              engine.core, engine.last);
      for (int s = 0; s < NUM_STATES; s++)
      for (int m = 0; m < MAX_BRANCHES; m++) $fwrite(out_fd, " %0d", engine.bm[s][m]);
      $fwrite(out_fd, "\n");
    end
    if (rst_n && side.valid) begin
      apr_low = side.apriori[0];
      apr_up  = side.apriori[1];
      $fdisplay(out_fd, "side %0d %0d %0d %0d", side.ctx, side.erase, apr_low, apr_up);
    end
  end

  task automatic read_stimulus(input string name);
    int fd;
    int count;
    string kind;
    int v[32];
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "cfg") begin
        for (int index = 0; index < 30; index++) count = $fscanf(fd, "%d", v[index]);
        sector_cfg[v[0]].valid    = 1'b1;
        sector_cfg[v[0]].data_len = STEP_W'(v[1]);
        for (int track = 0; track < NUM_TRACKS; track++) begin
          sector_cfg[v[0]].var_sync[track] = VAR_W'(v[2+track]);
          sector_cfg[v[0]].var_end[track]  = VAR_W'(v[5+track]);
          for (int j = 0; j < OWN_TAPS; j++)
          sector_cfg[v[0]].target_own[track][j] = TAP_W'(v[8+4*track+j]);
          for (int j = 0; j < ITI_TAPS; j++)
          sector_cfg[v[0]].target_iti[track][j] = TAP_W'(v[20+3*track+j]);
        end
      end else if (kind == "mem") begin
        for (int index = 0; index < 12; index++) count = $fscanf(fd, "%d", v[index]);
        for (int track = 0; track < NUM_TRACKS; track++) begin
          sample[v[0]][track][v[1]] = v[2+track];
          apr[v[0]][track][v[1]]    = v[9+track];
        end
        erase[v[0]][v[1]] = v[5][0];
        kbit[v[0]][v[1]]  = v[6][0];
        kerr[v[0]][v[1]]  = v[7][0];
        dec[v[0]][v[1]]   = v[8][0];
      end else if (kind == "win") begin
        window_t window;
        for (int index = 0; index < 12; index++) count = $fscanf(fd, "%d", v[index]);
        window.cycle           = v[0];
        window.ctx             = v[1];
        window.desc            = '0;
        window.desc.slot       = SLOT_W'(v[2]);
        window.desc.pass       = pass_e'(v[3]);
        window.desc.sub        = sub_e'(v[4]);
        window.desc.track_low  = 2'(v[5]);
        window.desc.iti        = iti_e'(v[6]);
        window.desc.apriori    = v[7][0];
        window.desc.first_step = STEP_W'(v[8]);
        window.desc.core_first = STEP_W'(v[9]);
        window.desc.core_last  = STEP_W'(v[10]);
        window.desc.last_step  = STEP_W'(v[11]);
        windows.push_back(window);
      end else if (kind == "bound") begin
        for (int index = 0; index < 5; index++) count = $fscanf(fd, "%d", v[index]);
        bounds.push_back('{cycle: v[0], slot: v[1], buf_bound: v[2], nbr_bound: v[3],
                         dec_bound: v[4]});
      end else if (kind == "abort") begin
        for (int index = 0; index < 3; index++) count = $fscanf(fd, "%d", v[index]);
        aborts.push_back('{cycle: v[0], slot: v[1], end_step: v[2]});
      end else if (kind == "clear") begin
        count = $fscanf(fd, "%d", v[0]);
        clears.push_back(v[0]);
      end else if (kind == "run") begin
        count = $fscanf(fd, "%d", run_cycles);
      end else begin
        $fatal(1, "unknown record %s", kind);
      end
    end
    $fclose(fd);
  endtask

  initial begin
    string stim_name;
    string out_name;
    int seed;

    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sector_cfg  = '0;
    buf_written = '0;
    nbr_written = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) dec_written[slot] = 0;
    run_cycles = 1000;
    read_stimulus(stim_name);
    out_fd      = $fopen(out_name, "w");

    rst_n       = 1'b0;
    clear       = 1'b0;
    issue_valid = 1'b0;
    issue_ctx   = 1'b0;
    issue_desc  = '0;
    cycle       = 0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < run_cycles) begin
      issue_valid = 1'b0;
      clear       = 1'b0;
      foreach (clears[index]) if (clears[index] == cycle) clear = 1'b1;
      foreach (windows[index]) begin
        if (windows[index].cycle == cycle) begin
          issue_valid = 1'b1;
          issue_ctx   = windows[index].ctx[0];
          issue_desc  = windows[index].desc;
        end
      end
      foreach (bounds[index]) begin
        if (bounds[index].cycle == cycle) begin
          buf_written[bounds[index].slot] = STEP_W'(bounds[index].buf_bound);
          nbr_written[bounds[index].slot] = STEP_W'(bounds[index].nbr_bound);
          dec_written[bounds[index].slot] = bounds[index].dec_bound;
        end
      end
      foreach (aborts[index]) begin
        if (aborts[index].cycle == cycle) begin
          sector_cfg[aborts[index].slot].aborted  = 1'b1;
          sector_cfg[aborts[index].slot].end_step = STEP_W'(aborts[index].end_step);
        end
      end
      @(negedge clk);
      cycle++;
    end
    $fclose(out_fd);
    $finish;
  end

endmodule
