// Unit testbench of sbr_regs: APB rules, queues, preparer, counters, interrupts and soft reset
module sbr_regs_tb
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
;

  localparam int ZONE_USED = 160;
  localparam int ERROR_LIMIT = 20;
  localparam longint CYCLE_LIMIT = 200_000;

  // Register map of the interface document
  localparam logic [15:0] CTRL = 16'h0000;
  localparam logic [15:0] AXI_CFG = 16'h0004;
  localparam logic [15:0] CAPTURE_ADDR_LO = 16'h0008;
  localparam logic [15:0] CAPTURE_ADDR_HI = 16'h000C;
  localparam logic [15:0] CAPTURE_BEATS = 16'h0010;
  localparam logic [15:0] READER_FAIL = 16'h0014;
  localparam logic [15:0] BLOCK_STATUS = 16'h0018;
  localparam logic [15:0] IRQ_STATUS = 16'h0020;
  localparam logic [15:0] IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] IRQ_CLEAR = 16'h0028;
  localparam logic [15:0] CAPTURE_CFG = 16'h0030;
  localparam logic [15:0] CAPTURE_STATUS = 16'h0034;
  localparam logic [15:0] CAPTURE_WRITTEN = 16'h0038;
  localparam logic [15:0] CMD_WORD0 = 16'h0040;
  localparam logic [15:0] CMD_PUSH = 16'h0050;
  localparam logic [15:0] CMD_DROPPED = 16'h0054;
  localparam logic [15:0] RETRY = 16'h0060;
  localparam logic [15:0] STATUS_WORD0 = 16'h0080;
  localparam logic [15:0] STATUS_POP = 16'h0098;
  localparam logic [15:0] ERR_COUNT0 = 16'h00C0;
  localparam logic [15:0] ZONE = 16'h2000;

  `include "dv/units/sbr_unit_checks.svh"

  int unsigned seed = 1;

  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  ctrl_t ctrl;
  logic drain;
  logic [NUM_DRAIN-1:0] drained = '0;
  logic clear;
  logic slot_free_valid = 1'b0;
  logic [SLOT_W-1:0] slot_free = '0;
  logic slot_take;
  logic cmd_valid;
  cmd_t cmd;
  zone_cfg_t cmd_zone;
  logic [SLOT_W-1:0] cmd_slot;
  logic cmd_pop = 1'b0;
  logic fetch_valid;
  logic [SLOT_W-1:0] fetch_slot;
  logic [AXI_ADDR_W-1:0] fetch_addr;
  logic [STEP_W-1:0] fetch_len;
  logic fetch_ready = 1'b0;
  logic retry_valid;
  retry_t retry;
  logic retry_ready = 1'b0;
  logic status_valid = 1'b0;
  status_t status = '0;
  logic status_ready;
  logic [NUM_EVENTS-1:0] events = '0;
  logic [NUM_READERS-1:0] reader_failed = '0;
  logic irq;
  capture_cfg_t capture_cfg;
  capture_status_t capture_status = '0;

  sbr_regs u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_paddr          (paddr),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (3'b000),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_ctrl           (ctrl),
      .o_drain          (drain),
      .i_drained        (drained),
      .o_clear          (clear),
      .o_capture_cfg    (capture_cfg),
      .i_capture_status (capture_status),
      .i_slot_free_valid(slot_free_valid),
      .i_slot_free      (slot_free),
      .o_slot_take      (slot_take),
      .o_cmd_valid      (cmd_valid),
      .o_cmd            (cmd),
      .o_cmd_zone       (cmd_zone),
      .o_cmd_slot       (cmd_slot),
      .i_cmd_pop        (cmd_pop),
      .o_fetch_valid    (fetch_valid),
      .o_fetch_slot     (fetch_slot),
      .o_fetch_addr     (fetch_addr),
      .o_fetch_len      (fetch_len),
      .i_fetch_ready    (fetch_ready),
      .o_retry_valid    (retry_valid),
      .o_retry          (retry),
      .i_retry_ready    (retry_ready),
      .i_status_valid   (status_valid),
      .i_status         (status),
      .o_status_ready   (status_ready),
      .i_events         (events),
      .i_reader_failed  (reader_failed),
      .o_irq            (irq)
  );

  // APB setup phase, one cycle
  task automatic setup_phase(input bit write, input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? data : '0;
    pstrb   = write ? strb : '0;
    step();
  endtask

  // APB access; returns the wait states seen
  int last_waits;

  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    setup_phase(write, addr, data, strb);
    penable    = 1'b1;
    last_waits = 0;
    while (!pready) begin
      step();
      last_waits++;
      if (last_waits > 400) begin
        fail($sformatf("no PREADY for %h", addr));
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = '0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    access (1'b1, addr, data, strb, unused, error);
    if (error != expect_error) fail($sformatf("write %h: PSLVERR %0d", addr, error));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want,
                             input logic [31:0] mask = '1, input bit expect_error = 1'b0);
    logic [31:0] data;
    bit error;
    access (1'b0, addr, '0, '0, data, error);
    if (error != expect_error) fail($sformatf("read %h: PSLVERR %0d", addr, error));
    if ((data & mask) != (want & mask)) begin
      fail($sformatf("read %h: %h, expected %h under %h", addr, data, want, mask));
    end
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    access (1'b0, addr, '0, '0, data, error);
  endtask

  // Transfers back to back, PSEL held high from one access phase into the
  // next setup phase. Each transfer takes exactly three cycles.
  task automatic check_back_to_back();
    logic [15:0] addrs [5] = '{CAPTURE_BEATS, CAPTURE_ADDR_LO, CAPTURE_CFG, IRQ_ENABLE, 16'h001C};
    logic [31:0] masks [5] = '{32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_0033, 32'h0000_0FFF, 32'h0};
    logic [31:0] values[5];
    for (int i = 0; i < 5; i++) values[i] = $urandom;
    psel = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 5; i++) begin
        bit write;
        write   = round == 0;
        penable = 1'b0;
        paddr   = addrs[i];
        pwrite  = write;
        pwdata  = write ? values[i] : '0;
        pstrb   = write ? 4'hF : 4'h0;
        step();
        if (pready) fail($sformatf("back to back %h: PREADY in the setup phase", addrs[i]));
        penable = 1'b1;
        step();
        if (!pready) fail($sformatf("back to back %h: no PREADY with one wait state", addrs[i]));
        if (pslverr != (i == 4)) fail($sformatf("back to back %h: PSLVERR %0d", addrs[i], pslverr));
        if (!write && prdata != (values[i] & masks[i])) begin
          fail($sformatf(
               "back to back %h: read %h, expected %h", addrs[i], prdata, values[i] & masks[i]));
        end
        step();
        if (pready) fail($sformatf("back to back %h: PREADY after the transfer", addrs[i]));
      end
    end
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = '0;
    write(IRQ_ENABLE, 0);
    write(CAPTURE_CFG, 0);
    write(CAPTURE_BEATS, 0);
    write(CAPTURE_ADDR_LO, 0);
  endtask

  // Reset values, read and write masks, strobes and errors
  task automatic check_registers();
    expect_read(CTRL, 0);
    if (last_waits != 1) fail($sformatf("%0d wait states, expected 1", last_waits));
    expect_read(AXI_CFG, 32'h403);
    expect_read(CAPTURE_ADDR_LO, 0);
    expect_read(BLOCK_STATUS, 0);
    expect_read(IRQ_STATUS, 0);
    for (int e = 0; e < NUM_EVENTS; e++) expect_read(ERR_COUNT0 + 16'(4 * e), 0);

    write(AXI_CFG, 32'hFFFF_FFFF);
    expect_read(AXI_CFG, 32'hF7F);
    if (ctrl.axi_cache != 4'hF || ctrl.axi_prot != 3'h7 || ctrl.nbr_outstanding != 4'hF) begin
      fail("AXI_CFG fields in ctrl_t");
    end
    write(AXI_CFG, 32'h0000_0912, 4'b0010);
    expect_read(AXI_CFG, 32'h97F);
    write(CAPTURE_ADDR_LO, 32'hA5A5_1234, 4'b0101);
    expect_read(CAPTURE_ADDR_LO, 32'h00A5_0034);
    write(CAPTURE_ADDR_HI, 32'hFFFF_FF7E);
    expect_read(CAPTURE_ADDR_HI, 32'h7E);
    write(CAPTURE_BEATS, 32'h1234_5678);
    expect_read(CAPTURE_BEATS, 32'h5678);
    if (ctrl.capture_addr != 40'h7E_00A5_0034 || ctrl.capture_beats != 16'h5678) begin
      fail("capture fields in ctrl_t");
    end
    write(CMD_WORD0, 32'hFFFF_FFFF);
    expect_read(CMD_WORD0, 32'h0F73_37FF);
    write(CMD_WORD0 + 4, 32'hFFFF_FFFF);
    expect_read(CMD_WORD0 + 4, 32'h0000_FFFF);
    write(CMD_WORD0 + 12, 32'hFFFF_FFFF);
    expect_read(CMD_WORD0 + 12, 32'h0000_00FF);

    // Capture set-up and status
    expect_read(CAPTURE_CFG, 0);
    write(CAPTURE_CFG, 32'hFFFF_FFFF);
    expect_read(CAPTURE_CFG, 32'hFFFF_0033);
    write(CAPTURE_CFG, 32'h1234_5678, 4'b1001);
    expect_read(CAPTURE_CFG, 32'h12FF_0030);
    if (capture_cfg.source != CAPTURE_ADC || capture_cfg.track != 2'd3
        || capture_cfg.start != 16'h12FF) begin
      fail("capture_cfg_t fields");
    end
    write(CAPTURE_CFG, 32'hFF9C_0022);
    if (capture_cfg.source != CAPTURE_EQ || capture_cfg.track != 2'd2
        || capture_cfg.start != 16'hFF9C) begin
      fail("capture_cfg_t fields");
    end
    capture_status.busy    = 1'b1;
    capture_status.overrun = 1'b1;
    capture_status.valid   = 1'b1;
    capture_status.errors  = 8'hC3;
    capture_status.tag     = 8'h9A;
    capture_status.epoch   = 2'd2;
    capture_status.beats   = 16'hBEEF;
    expect_read(CAPTURE_STATUS, 32'h029A_C315);
    expect_read(CAPTURE_WRITTEN, 32'h0000_BEEF);
    capture_status         = '0;
    capture_status.done    = 1'b1;
    capture_status.aborted = 1'b1;
    expect_read(CAPTURE_STATUS, 32'h0000_000A);
    write(CAPTURE_STATUS, 1, 4'hF, 1'b1);
    write(CAPTURE_WRITTEN, 1, 4'hF, 1'b1);
    capture_status = '0;

    // Errors
    write(BLOCK_STATUS, 1, 4'hF, 1'b1);
    write(IRQ_STATUS, 1, 4'hF, 1'b1);
    write(STATUS_WORD0 + 8, 1, 4'hF, 1'b1);
    write(STATUS_POP, 1, 4'hF, 1'b1);
    expect_read(16'h001C, 0, '1, 1'b1);
    expect_read(16'h00E0, 0, '1, 1'b1);
    expect_read(16'h1FFC, 0, '1, 1'b1);
    expect_read(16'h4000, 0, '1, 1'b1);
    write(16'h0100, 1, 4'hF, 1'b1);
    expect_read(CMD_PUSH, 0);
    expect_read(RETRY, 0);
    expect_read(IRQ_CLEAR, 0);
    expect_read(CTRL + 2, 0);
  endtask

  // Zone words and the snapshot the sequencer sees
  logic [31:0] zone_words[NUM_ZONES][ZONE_USED];

  function automatic zone_cfg_t expected_zone(input int zone);
    zone_cfg_t value;
    value                   = '0;
    value.preamble_len      = zone_words[zone][0][11:0];
    value.sync_pattern      = zone_words[zone][1];
    value.sync_len          = zone_words[zone][2][5:0];
    value.sync_tolerance    = zone_words[zone][2][11:8];
    value.sync_window       = zone_words[zone][2][27:16];
    value.postamble_len     = zone_words[zone][3][7:0];
    value.dc_shift          = zone_words[zone][3][11:8];
    value.agc_shift         = zone_words[zone][3][15:12];
    value.agc_target        = zone_words[zone][3][25:16];
    value.delay_int[0]      = zone_words[zone][4][3:0];
    value.delay_int[1]      = zone_words[zone][4][7:4];
    value.delay_int[2]      = zone_words[zone][4][11:8];
    value.delay_frac[0]     = zone_words[zone][4][19:16];
    value.delay_frac[1]     = zone_words[zone][4][23:20];
    value.delay_frac[2]     = zone_words[zone][4][27:24];
    value.timing_kp_shift   = zone_words[zone][5][3:0];
    value.timing_ki_shift   = zone_words[zone][5][7:4];
    value.lms_shift         = zone_words[zone][5][11:8];
    value.var_shift         = zone_words[zone][5][15:12];
    value.agc_pre_target    = zone_words[zone][5][25:16];
    value.lol_threshold     = zone_words[zone][6][11:0];
    value.lol_count         = zone_words[zone][6][23:16];
    value.ta_threshold      = zone_words[zone][7][11:0];
    value.ta_adc_threshold  = zone_words[zone][7][31:26];
    value.dropout_threshold = zone_words[zone][7][25:16];
    value.dropout_len       = zone_words[zone][8][7:0];
    value.erase_pre         = zone_words[zone][8][15:8];
    value.erase_post        = zone_words[zone][8][23:16];
    value.fail_len          = zone_words[zone][9][15:0];
    value.sync_threshold    = zone_words[zone][0][27:16];
    value.sync_retry_limit  = zone_words[zone][0][31:28];
    value.retry.retries     = zone_words[zone][8][25:24];
    value.retry.keep        = zone_words[zone][8][26];
    value.retry.action[0]   = retry_action_e'(zone_words[zone][9][17:16]);
    value.retry.action[1]   = retry_action_e'(zone_words[zone][9][19:18]);
    value.retry.action[2]   = retry_action_e'(zone_words[zone][9][21:20]);
    value.retry.scale       = zone_words[zone][9][27:24];
    for (int t = 0; t < 3; t++) begin
      value.target_own[t] = zone_words[zone][10+t];
      value.target_iti[t] = zone_words[zone][13+t][23:0];
      value.var_floor[t]  = zone_words[zone][13+t][31:24];
    end
    for (int s = 0; s < 4; s++) begin
      for (int t = 0; t < 3; t++) begin
        for (int r = 0; r < 3; r++) begin
          for (int k = 0; k < 7; k++) begin
            logic [31:0] word;
            word                   = zone_words[zone][16+4*(9*s+3*t+r)+k/2];
            value.seed[s][t][r][k] = (k % 2 == 0) ? word[11:0] : word[27:16];
          end
        end
      end
    end
    return value;
  endfunction

  task automatic fill_zone(input int zone);
    for (int w = 0; w < ZONE_USED; w++) begin
      zone_words[zone][w] = $urandom;
      write(ZONE + 16'(1024 * zone + 4 * w), zone_words[zone][w]);
    end
  endtask

  task automatic check_zone_strobes();
    logic [31:0] old;
    logic [31:0] value;
    for (int trial = 0; trial < 20; trial++) begin
      int zone;
      int word;
      logic [3:0] strb;
      zone  = $urandom_range(NUM_ZONES - 1);
      word  = $urandom_range(255);
      strb  = 4'($urandom);
      value = $urandom;
      read(ZONE + 16'(1024 * zone + 4 * word), old);
      write(ZONE + 16'(1024 * zone + 4 * word), value, strb);
      for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = value[8*b+:8];
      expect_read(ZONE + 16'(1024 * zone + 4 * word), old);
      if (word < ZONE_USED) zone_words[zone][word] = old;
    end
  endtask

  // Commands through the preparer. A directed case can fix the snapshot it
  // expects when the command is taken.
  typedef struct {
    cmd_t      cmd;
    int        zone;
    bit        fixed;
    zone_cfg_t snapshot;
  } pending_t;

  pending_t pending[$];
  int prepared = 0;
  int directed = 0;
  int fetches = 0;
  logic [SLOT_W-1:0] offered_slot;
  bit expect_fetch;
  logic [SLOT_W-1:0] taken_slot;
  bit slots_on = 1'b0;
  bit slot_now = 1'b0;
  int cycle = 0;
  int take_cycle = 0;
  int valid_cycle = 0;
  bit valid_seen = 1'b0;

  // Scheduler, AXI and sequencer stand-ins
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (slot_free_valid && slot_take) begin
      taken_slot <= slot_free;
      take_cycle <= cycle;
      valid_seen <= 1'b0;
    end else if (cmd_valid && !valid_seen) begin
      valid_cycle <= cycle;
      valid_seen  <= 1'b1;
    end
    slot_free_valid <= (slots_on && ($urandom_range(3) == 0)) || slot_now;
    slot_free       <= SLOT_W'($urandom);
    fetch_ready     <= $urandom_range(1);
    if (fetch_valid && fetch_ready) begin
      fetches++;
      if (pending.size() == 0 || !pending[0].cmd.nbr_enable) fail("unexpected fetch");
      else if (fetch_addr != pending[0].cmd.nbr_addr || fetch_len != pending[0].cmd.data_len
               || fetch_slot != taken_slot) begin
        fail("fetch fields");
      end
    end
    cmd_pop <= 1'b0;
    if (cmd_pop) begin
      if (pending.size() == 0) begin
        fail("command without a push");
      end else begin
        pending_t want;
        want = pending.pop_front();
        prepared++;
        if (cmd != want.cmd) fail($sformatf("command %h, expected %h", cmd, want.cmd));
        if (cmd_slot != taken_slot) fail("command slot");
        if (cmd_zone != (want.fixed ? want.snapshot : expected_zone(want.zone))) begin
          fail("zone snapshot");
        end
      end
    end else if (cmd_valid && $urandom_range(7) == 0) begin
      cmd_pop <= 1'b1;
    end
  end

  function automatic cmd_t command_of(input logic [31:0] words[4]);
    cmd_t value;
    value            = '0;
    value.tag        = words[0][7:0];
    value.zone       = words[0][10:8];
    value.mode       = mode_e'(words[0][13:12]);
    value.iterations = words[0][17:16];
    value.hold       = words[0][20];
    value.nbr_enable = words[0][21];
    value.capture    = words[0][22];
    value.llr_scale  = words[0][27:24];
    value.data_len   = words[1][15:0];
    value.nbr_addr   = {words[3][7:0], words[2]};
    return value;
  endfunction

  // A random command with every field in range
  function automatic cmd_t random_command(output logic [31:0] words[4]);
    words[0]        = $urandom & 32'h0F73_37FF;
    words[0][13:12] = 2'($urandom_range(2));
    words[1]        = 32'(WORD_STEPS * $urandom_range(1, MAX_DATA_STEPS / WORD_STEPS));
    words[2]        = $urandom & 32'hFFFF_FFF0;
    words[3]        = $urandom & 32'hFF;
    return command_of(words);
  endfunction

  task automatic check_commands();
    logic [31:0] words[4];
    pending_t entry;
    logic [31:0] level;

    // Fill the queue while disabled, then one more push is refused
    entry.fixed = 1'b0;
    for (int n = 0; n < CMD_DEPTH; n++) begin
      entry.cmd  = random_command(words);
      entry.zone = int'(entry.cmd.zone);
      for (int w = 0; w < 4; w++) write(CMD_WORD0 + 16'(4 * w), words[w]);
      write(CMD_PUSH, 0);
      pending.push_back(entry);
    end
    expect_read(BLOCK_STATUS, 32'(CMD_DEPTH) << 4, 32'hF0);
    write(CMD_PUSH, 0, 4'hF, 1'b1);
    expect_read(CMD_DROPPED, 1);
    write(CMD_DROPPED, 0);
    expect_read(CMD_DROPPED, 0);

    // Enable and let the stand-ins drain the queue, with zone traffic meanwhile
    slots_on = 1'b1;
    write(CTRL, 1);
    for (int n = 0; n < 3 * CMD_DEPTH; n++) begin
      int zone;
      int word;
      logic [31:0] value;
      zone  = $urandom_range(NUM_ZONES - 1);
      word  = $urandom_range(ZONE_USED - 1);
      value = $urandom;
      if ($urandom_range(1)) begin
        // A write to a zone that no queued command names
        bit used;
        used = 1'b0;
        foreach (pending[p]) used |= pending[p].zone == zone;
        if (!used) begin
          write(ZONE + 16'(1024 * zone + 4 * word), value);
          zone_words[zone][word] = value;
        end
      end else begin
        expect_read(ZONE + 16'(1024 * zone + 4 * word), zone_words[zone][word]);
        if (last_waits > 162) fail($sformatf("%0d wait states on a zone access", last_waits));
      end
    end
    for (int guard = 0; guard < 20000 && pending.size() != 0; guard++) step();
    if (pending.size() != 0) fail($sformatf("%0d commands never prepared", pending.size()));
    expect_read(BLOCK_STATUS, 0, 32'h30F0);
    write(CTRL, 0);
    slots_on = 1'b0;
  endtask

  // One transfer with PSEL left high for the next setup phase
  task automatic held_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, output logic [31:0] rdata);
    setup_phase(write, addr, data, strb);
    penable = 1'b1;
    step();
    if (!pready) fail($sformatf("held access %h: no PREADY with one wait state", addr));
    rdata = prdata;
    step();
  endtask

  // Zone accesses back to back on one word. Each access must see the word as
  // the transfer before it left it, also when that was a byte-masked write.
  task automatic check_zone_back_to_back();
    for (int trial = 0; trial < 12; trial++) begin
      int zone;
      int word;
      logic [15:0] addr;
      logic [31:0] model;
      logic [31:0] value;
      logic [31:0] rdata;
      logic [3:0] strb;
      zone  = $urandom_range(NUM_ZONES - 1);
      word  = $urandom_range(255);
      addr  = ZONE + 16'(1024 * zone + 4 * word);
      model = $urandom;
      held_access(1'b1, addr, model, 4'hF, rdata);
      for (int n = 0; n < 4; n++) begin
        if ($urandom_range(2) == 0) begin
          held_access(1'b0, addr, '0, '0, rdata);
          if (rdata != model) begin
            fail($sformatf("zone %h read back to back: %h, expected %h", addr, rdata, model));
          end
        end else begin
          value = $urandom;
          strb  = (trial % 2 == 0) ? 4'($urandom) : 4'hF;
          held_access(1'b1, addr, value, strb, rdata);
          for (int b = 0; b < 4; b++) if (strb[b]) model[8*b+:8] = value[8*b+:8];
        end
      end
      held_access(1'b0, addr, '0, '0, rdata);
      if (rdata != model)
        fail($sformatf("zone %h after writes: %h, expected %h", addr, rdata, model));
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      pstrb   = '0;
      step();
      if (word < ZONE_USED) zone_words[zone][word] = model;
    end
  endtask

  // A zone write whose transfer meets the take of a command for the same zone.
  // The slot is offered in cycle offer of the transfer (0 setup, 1 and 2 the
  // access cycles, 3 the cycle after). A write completed before the load
  // starts is in the snapshot, and one that waited for the load is not. A
  // zone write that reaches the RAM while the load reads delays the load by
  // one cycle.
  task automatic zone_write_at_take(input int offer, input bit full_word, input int word);
    logic [31:0] words[4];
    pending_t entry;
    logic [31:0] value;
    logic [31:0] merged;
    logic [3:0] strb;
    logic [15:0] addr;
    int zone;
    int latency;
    int expected_latency;

    entry.cmd            = random_command(words);
    words[0][21]         = 1'b0;
    entry.cmd.nbr_enable = 1'b0;
    zone                 = int'(entry.cmd.zone);
    entry.zone           = zone;
    entry.fixed          = 1'b1;
    addr                 = ZONE + 16'(1024 * zone + 4 * word);
    value                = $urandom;
    strb                 = full_word ? 4'hF : 4'b0110;
    merged               = zone_words[zone][word];
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = value[8*b+:8];
    if (offer != 0) zone_words[zone][word] = merged;
    entry.snapshot         = expected_zone(zone);
    zone_words[zone][word] = merged;
    for (int w = 0; w < 4; w++) write(CMD_WORD0 + 16'(4 * w), words[w]);
    write(CMD_PUSH, 0);
    pending.push_back(entry);
    directed++;
    write(CTRL, 1);

    slot_now = offer == 0;
    step();
    psel     = 1'b1;
    penable  = 1'b0;
    paddr    = addr;
    pwrite   = 1'b1;
    pwdata   = value;
    pstrb    = strb;
    slot_now = offer == 1;
    step();
    penable  = 1'b1;
    slot_now = offer == 2;
    step();
    slot_now = offer == 3;
    for (int guard = 0; guard < 200 && !pready; guard++) begin
      step();
      slot_now = 1'b0;
    end
    if (!pready) fail("zone write never completed");
    step();
    slot_now = 1'b0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    pstrb    = '0;

    for (int guard = 0; guard < 1000 && pending.size() != 0; guard++) step();
    if (pending.size() != 0) fail("directed command never prepared");
    latency          = valid_cycle - take_cycle;
    expected_latency = 163;
    if (offer == 1 || (offer == 2 && !full_word)) expected_latency = 164;
    if (latency != expected_latency) begin
      fail($sformatf(
           "offer %0d, %s write: command after %0d cycles, expected %0d",
           offer,
           full_word ? "whole-word" : "byte-masked",
           latency,
           expected_latency
           ));
    end
    expect_read(addr, merged);
    write(CTRL, 0);
  endtask

  task automatic check_zone_takes();
    for (int offer = 0; offer < 4; offer++) begin
      for (int full_word = 0; full_word < 2; full_word++) begin
        zone_write_at_take(offer, full_word[0], 0);
        zone_write_at_take(offer, full_word[0], 1);
        zone_write_at_take(offer, full_word[0], $urandom_range(2, ZONE_USED - 1));
      end
    end
  endtask

  // Commands out of range
  localparam int NUM_BAD_COMMANDS = 10;
  localparam logic [31:0] IRQ_CMD_RANGE = 32'h400;
  localparam logic [31:0] IRQ_RETRY_RANGE = 32'h800;

  // Command words of bad case n, from a command in range
  task automatic make_bad_command(input int n, output logic [31:0] words[4]);
    void'(random_command(words));
    case (n)
      0: words[1] = 0;
      1: words[1] = 8;
      2: words[1] = MAX_DATA_STEPS + WORD_STEPS;
      3: words[1] = 32'hFF81;
      4: words[1] = 32'hFFF0;
      5: words[1] = 32'(MAX_DATA_STEPS - 1);
      6: words[0][13:12] = 2'd3;
      7: begin
        words[0][21]  = 1'b1;
        words[2][3:0] = 4'h8;
      end
      8: begin
        words[0][21] = 1'b1;
        words[2][0]  = 1'b1;
      end
      default: begin
        words[0][13:12] = 2'd3;
        words[1]        = 0;
      end
    endcase
  endtask

  task automatic push_good(input logic [31:0] words[4]);
    pending_t entry;
    entry.cmd   = command_of(words);
    entry.zone  = int'(entry.cmd.zone);
    entry.fixed = 1'b0;
    for (int w = 0; w < 4; w++) write(CMD_WORD0 + 16'(4 * w), words[w]);
    write(CMD_PUSH, 0);
    pending.push_back(entry);
    directed++;
  endtask

  // A refused push keeps the queue and the staging words, counts in
  // CMD_DROPPED and sets IRQ_STATUS bit 10
  task automatic push_bad(input int n, input int level, input int dropped);
    logic [31:0] words[4];
    make_bad_command(n, words);
    for (int w = 0; w < 4; w++) write(CMD_WORD0 + 16'(4 * w), words[w]);
    expect_read(IRQ_STATUS, 0, IRQ_CMD_RANGE);
    write(CMD_PUSH, 0, 4'hF, 1'b1);
    expect_read(IRQ_STATUS, IRQ_CMD_RANGE, IRQ_CMD_RANGE | IRQ_RETRY_RANGE);
    expect_read(BLOCK_STATUS, 32'(level) << 4, 32'hF0);
    expect_read(CMD_DROPPED, dropped);
    for (int w = 0; w < 4; w++) expect_read(CMD_WORD0 + 16'(4 * w), words[w]);
    if (!irq) fail($sformatf("bad command %0d: no interrupt", n));
    write(IRQ_CLEAR, IRQ_CMD_RANGE);
    expect_read(IRQ_STATUS, 0, IRQ_CMD_RANGE);
    if (irq) fail($sformatf("bad command %0d: interrupt after clear", n));
  endtask

  task automatic check_command_ranges();
    logic [31:0] words[4];
    int dropped;
    int level;
    write(CTRL, 0);
    write(CMD_DROPPED, 0);
    write(IRQ_CLEAR, 32'hFFF);
    write(IRQ_ENABLE, IRQ_CMD_RANGE);
    dropped = 0;
    level   = 0;

    // Bad commands between good ones, the queue half full at the end
    for (int n = 0; n < NUM_BAD_COMMANDS; n++) begin
      if (n % 2 == 0 && level < CMD_DEPTH - 4) begin
        void'(random_command(words));
        push_good(words);
        level++;
      end
      dropped++;
      push_bad(n, level, dropped);
    end

    // The edges of each range are accepted, and an unaligned neighbor
    // address without a fetch is not checked
    void'(random_command(words));
    words[1] = WORD_STEPS;
    push_good(words);
    words[1]        = MAX_DATA_STEPS;
    words[0][13:12] = 2'd2;
    push_good(words);
    words[0][21]  = 1'b0;
    words[2][3:0] = 4'hB;
    push_good(words);
    words[0][21]  = 1'b1;
    words[2][3:0] = 4'h0;
    words[3]      = 32'hFF;
    push_good(words);
    level += 4;
    expect_read(BLOCK_STATUS, 32'(CMD_DEPTH) << 4, 32'hF0);
    expect_read(IRQ_STATUS, 0, IRQ_CMD_RANGE);

    // A full queue refuses any push, and a bad one also sets the bit
    write(CMD_PUSH, 0, 4'hF, 1'b1);
    dropped++;
    expect_read(IRQ_STATUS, 0, IRQ_CMD_RANGE);
    dropped++;
    push_bad(0, level, dropped);

    // Only the good commands come out, with a fetch where they ask for one
    slots_on = 1'b1;
    write(CTRL, 1);
    for (int guard = 0; guard < 20000 && pending.size() != 0; guard++) step();
    if (pending.size() != 0) fail($sformatf("%0d commands never prepared", pending.size()));
    write(CTRL, 0);
    slots_on = 1'b0;
    write(CMD_DROPPED, 0);

    // A retry with mode 3 is refused, also with release_hold, and sets bit 11
    expect_read(IRQ_STATUS, 0, IRQ_RETRY_RANGE);
    write(RETRY, 32'h0000_0312, 4'hF, 1'b1);
    if (retry_valid) fail("retry with mode 3 sent");
    expect_read(BLOCK_STATUS, 0, 1 << 14);
    expect_read(IRQ_STATUS, IRQ_RETRY_RANGE, IRQ_CMD_RANGE | IRQ_RETRY_RANGE);
    write(IRQ_CLEAR, IRQ_RETRY_RANGE);
    write(RETRY, 32'h0001_F334, 4'hF, 1'b1);
    if (retry_valid) fail("release with mode 3 sent");
    expect_read(IRQ_STATUS, IRQ_RETRY_RANGE, IRQ_RETRY_RANGE);
    write(IRQ_CLEAR, IRQ_RETRY_RANGE);
    expect_read(IRQ_STATUS, 0, IRQ_RETRY_RANGE);
    expect_read(CMD_DROPPED, 0);
    write(RETRY, 32'h0000_8256);
    if (!retry_valid || retry.tag != 8'h56 || retry.mode != MODE_THREE || retry.llr_scale != 4'h8)
      fail("retry in range");
    retry_ready = 1'b1;
    step();
    retry_ready = 1'b0;
    expect_read(IRQ_STATUS, 0, IRQ_CMD_RANGE | IRQ_RETRY_RANGE);
    write(IRQ_ENABLE, 0);

    // Leave a command in range staged for the soft reset check
    void'(random_command(words));
    for (int w = 0; w < 4; w++) write(CMD_WORD0 + 16'(4 * w), words[w]);
  endtask

  // Status records
  task automatic push_status(input status_t record);
    status       = record;
    status_valid = 1'b1;
    while (!status_ready) step();
    step();
    status_valid = 1'b0;
  endtask

  function automatic logic [31:0] status_word(input status_t record, input int index,
                                              input capture_status_t capture);
    logic [31:0] word;
    bit noted;
    noted = capture.valid && capture.tag == record.tag && capture.epoch == record.epoch;
    word  = '0;
    case (index)
      0: begin
        word[7:0] = record.tag;
        word[9:8] = record.epoch;
        word[11:10] = record.pass;
        word[13:12] = record.iteration;
        word[21:16] = {
          record.nbr_in_time,
          record.abort_read_gate,
          record.abort_overflow,
          record.abort_servo,
          record.abort_lock,
          record.sync_fail
        };
        word[26:24] = record.sync_miss;
        word[30:28] = record.reader_failed;
        word[22] = noted && capture.done;
        word[23] = noted && capture.errors != 0;
        word[27] = noted && capture.overrun;
      end
      1:       word = {4'b0, record.sync_offset, record.end_step};
      2:       word = {record.sync_retries, record.defect_events, record.erased_steps};
      3:       word = {record.quality, record.nbr_error_bits};
      4:       word = {record.mse[1], record.mse[0]};
      default: word = {8'b0, noted ? capture.errors : 8'h00, record.mse[2]};
    endcase
    return word;
  endfunction

  // Half of the records belong to the capture shown at their push, which
  // changes after every record
  task automatic check_status();
    status_t records[$];
    capture_status_t captures[$];
    for (int n = 0; n < STATUS_DEPTH; n++) begin
      status_t record;
      capture_status_t capture;
      record      = {$urandom, $urandom, $urandom, $urandom, $urandom};
      record.pass = pass_e'($urandom_range(2));
      capture     = capture_status_t'($bits(capture_status_t)'({$urandom, $urandom}));
      if (n % 2 == 0) begin
        capture.tag   = record.tag;
        capture.epoch = record.epoch;
      end else if (n % 4 == 1) begin
        capture.tag = record.tag + 1'b1;
      end
      if (n % 4 == 0) capture.errors = '0;
      records.push_back(record);
      captures.push_back(capture);
      capture_status = capture;
      push_status(record);
      capture_status = capture_status_t'($bits(capture_status_t)'({$urandom, $urandom}));
    end
    capture_status = '0;
    step();
    if (status_ready) fail("status queue full but ready");
    expect_read(BLOCK_STATUS, 32'(STATUS_DEPTH) << 8, 32'hF00);
    expect_read(IRQ_STATUS, 1, 1);
    foreach (records[n]) begin
      for (int w = 0; w < 6; w++)
      expect_read(STATUS_WORD0 + 16'(4 * w), status_word(records[n], w, captures[n]));
      write(STATUS_POP, 0);
    end
    expect_read(STATUS_WORD0, 0);
    expect_read(IRQ_STATUS, 0, 1);
    write(STATUS_POP, 0, 4'hF, 1'b1);
  endtask

  // Counters and interrupts
  task automatic check_events();
    write(IRQ_ENABLE, 32'h3FF);
    for (int e = 0; e < NUM_EVENTS; e++) begin
      int pulses;
      pulses = $urandom_range(1, 5);
      repeat (pulses) begin
        events[e] = 1'b1;
        step();
        events[e] = 1'b0;
        step();
      end
      expect_read(ERR_COUNT0 + 16'(4 * e), pulses);
      expect_read(IRQ_STATUS, 1 << (e + 1), 32'h3FF);
      if (!irq) fail("no interrupt");
      write(IRQ_CLEAR, 1 << (e + 1));
      expect_read(IRQ_STATUS, 0, 32'h3FF);
      if (irq) fail("interrupt after clear");
      write(ERR_COUNT0 + 16'(4 * e), 0);
      expect_read(ERR_COUNT0 + 16'(4 * e), 0);
    end

    // An event in the cycle of the clearing write wins
    psel    = 1'b1;
    paddr   = ERR_COUNT0;
    pwrite  = 1'b1;
    pwdata  = 0;
    pstrb   = 4'hF;
    penable = 1'b0;
    step();
    penable = 1'b1;
    while (!pready) step();
    events[0] = 1'b1;
    step();
    events[0] = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    expect_read(ERR_COUNT0, 1);
    write(IRQ_CLEAR, 32'h3FF);

    // Enable masks the interrupt
    write(IRQ_ENABLE, 32'h3FD);
    events[0] = 1'b1;
    step();
    events[0] = 1'b0;
    step();
    if (irq) fail("masked interrupt");
    write(IRQ_ENABLE, 32'h3FF);
    if (!irq) fail("interrupt after enable");
    write(IRQ_CLEAR, 32'h3FF);
    write(ERR_COUNT0, 0);

    // Counter saturation, a few cycles past the wrap
    events[2] = 1'b1;
    repeat (65536 + 4) step();
    events[2] = 1'b0;
    step();
    expect_read(ERR_COUNT0 + 16'(4 * 2), 32'hFFFF);
    write(IRQ_CLEAR, 32'h3FF);
    write(ERR_COUNT0 + 16'(4 * 2), 0);
    expect_read(ERR_COUNT0 + 16'(4 * 2), 0);

    // Reader failure readback and clear pulse
    reader_failed = 3'b101;
    expect_read(READER_FAIL, 5);
    fork
      write(READER_FAIL, 4);
      begin
        int seen;
        seen = 0;
        repeat (6) begin
          step();
          if (ctrl.reader_fail_clear == 3'b100) seen++;
          else if (ctrl.reader_fail_clear != 0) fail("reader_fail_clear value");
        end
        if (seen != 1) fail($sformatf("reader_fail_clear high for %0d cycles", seen));
      end
    join
    reader_failed = '0;
  endtask

  // Retry
  task automatic check_retry();
    write(RETRY, 32'h0001_A25C);
    if (!retry_valid || retry.tag != 8'h5C || retry.mode != MODE_THREE || retry.llr_scale != 4'hA
        || !retry.release_hold || retry.apriori) begin
      fail("retry fields");
    end
    retry_ready = 1'b1;
    step();
    retry_ready = 1'b0;
    write(RETRY, 32'h0002_3107);
    if (!retry_valid || retry.tag != 8'h07 || retry.mode != MODE_TWO || retry.llr_scale != 4'h3
        || retry.release_hold || !retry.apriori) begin
      fail("retry apriori fields");
    end
    retry_ready = 1'b1;
    step();
    retry_ready = 1'b0;
    write(RETRY, 32'h0001_A25C);
    expect_read(BLOCK_STATUS, 1 << 14, 1 << 14);
    write(RETRY, 32'h0000_0001, 4'hF, 1'b1);
    retry_ready = 1'b1;
    step();
    retry_ready = 1'b0;
    if (retry_valid) fail("retry still pending");
    if (retry.tag != 8'h5C) fail("retry replaced by a refused write");
  endtask

  // Soft reset
  task automatic check_soft_reset();
    int clear_cycles;
    logic [31:0] value;
    status_t record;
    record = '0;
    push_status(record);
    write(CMD_WORD0, 32'h55);
    write(CMD_PUSH, 0);
    write(IRQ_ENABLE, 32'h200);

    write(CTRL, 32'h2);
    if (!drain) fail("no drain after the soft reset write");
    expect_read(CTRL, 2, 2);
    write(CMD_PUSH, 0, 4'hF, 1'b1);
    expect_read(CMD_DROPPED, 1);
    write(RETRY, 0, 4'hF, 1'b1);
    repeat (20) begin
      step();
      if (clear) fail("clear before drained");
    end
    drained      = '1;
    clear_cycles = 0;
    repeat (5) begin
      step();
      if (clear) clear_cycles++;
    end
    drained = '0;
    if (clear_cycles != 1) fail($sformatf("clear high for %0d cycles", clear_cycles));
    if (drain) fail("drain after clear");
    if (ctrl.epoch != 1) fail("epoch after soft reset");
    expect_read(BLOCK_STATUS, 32'h4, 32'hFFD);
    expect_read(IRQ_STATUS, 32'h200, 32'h3FF);
    if (!irq) fail("no reset-done interrupt");
    expect_read(CMD_WORD0, 32'h55);
    read(ZONE + 4, value);
    if (value != zone_words[0][1]) fail("zone table lost in soft reset");
    write(IRQ_CLEAR, 32'h200);
    write(CMD_DROPPED, 0);
  endtask

  // Transfers that meet the soft reset's clear cycle
  //
  // A soft reset is started through CTRL and i_drained is raised for one
  // cycle only, so o_clear is high in the cycle after it. A write is placed
  // so that its first access cycle is offset cycles from the clear cycle (-1
  // before it, 0 at it, 1 after it). The bench checks from o_clear and its
  // own APB phases that the placement happened as meant. Every decision of
  // the write is taken on the block's state in the first access cycle, and
  // the queues are emptied at the end of the clear cycle.
  localparam int CLEAR_AT = 4;
  localparam logic [31:0] IRQ_RESET_DONE = 32'h200;

  int race_epoch = 0;
  int race_runs = 0;

  function automatic status_t random_status();
    status_t record;
    record =
        status_t'($bits(status_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    record.pass = pass_e'($urandom_range(2));
    return record;
  endfunction

  // One soft reset with a write around its clear cycle. With push_after set,
  // the record is offered to the status queue in the first cycle after the
  // clear cycle. Returns the PSLVERR of the write.
  task automatic write_around_clear(input string what, input logic [15:0] addr,
                                    input logic [31:0] data, input int offset, input bit push_after,
                                    input status_t record, output bit error);
    int first;
    int first_seen;
    int clear_seen;
    int ready_seen;
    write(CTRL, 32'h2);
    if (!drain) fail($sformatf("%s: no drain after the soft reset write", what));
    $display("TB INFO: %s", what);
    race_runs++;
    first      = CLEAR_AT + offset;
    first_seen = -1;
    clear_seen = -1;
    ready_seen = 0;
    error      = 1'b0;
    for (int k = 0; k <= CLEAR_AT + 4; k++) begin
      drained      = (k == CLEAR_AT - 1) ? '1 : '0;
      status_valid = push_after && k == CLEAR_AT + 1;
      if (status_valid) status = record;
      if (k == first - 1) begin
        psel    = 1'b1;
        penable = 1'b0;
        paddr   = addr;
        pwrite  = 1'b1;
        pwdata  = data;
        pstrb   = 4'hF;
      end else if (k == first) begin
        penable = 1'b1;
      end else if (k == first + 2) begin
        psel    = 1'b0;
        penable = 1'b0;
        pwrite  = 1'b0;
        pstrb   = '0;
      end
      if (psel && penable && !pready) begin
        if (first_seen >= 0) fail($sformatf("%s: more than one wait state", what));
        first_seen = k;
      end
      if (psel && penable && pready) begin
        ready_seen++;
        error = pslverr;
      end
      if (clear) begin
        if (clear_seen >= 0) fail($sformatf("%s: clear high for more than one cycle", what));
        clear_seen = k;
      end
      if (status_valid && !status_ready)
        fail($sformatf("%s: record after the clear refused", what));
      step();
    end
    drained      = '0;
    status_valid = 1'b0;
    if (clear_seen != CLEAR_AT) begin
      fail($sformatf("%s: clear in cycle %0d, expected %0d", what, clear_seen, CLEAR_AT));
    end
    if (first_seen < 0 || clear_seen < 0 || first_seen - clear_seen != offset) begin
      fail($sformatf(
           "%s: first access cycle %0d, clear cycle %0d, not %0d apart",
           what,
           first_seen,
           clear_seen,
           offset
           ));
    end
    if (ready_seen != 1) fail($sformatf("%s: %0d PREADY cycles", what, ready_seen));

    // The soft reset has finished: the next epoch and bit 9 set
    race_epoch = (race_epoch + 1) % 4;
    expect_read(IRQ_STATUS, IRQ_RESET_DONE, IRQ_RESET_DONE);
    write(IRQ_CLEAR, IRQ_RESET_DONE);
  endtask

  // No soft reset in progress, and the epoch of the soft resets so far
  task automatic expect_idle(input string what);
    if (drain || clear) fail($sformatf("%s: drain or clear after the soft reset", what));
    expect_read(BLOCK_STATUS, 32'(race_epoch) << 2, 32'h0000_000D);
  endtask

  // Records are read with their contents and popped once each, in order
  task automatic pop_records(input string what, input status_t records[$]);
    foreach (records[n]) begin
      expect_read(BLOCK_STATUS, 32'(records.size() - n) << 8, 32'hF00);
      for (int w = 0; w < 6; w++) begin
        logic [31:0] data;
        logic [31:0] want;
        read(STATUS_WORD0 + 16'(4 * w), data);
        want = status_word(records[n], w, '0);
        if (data != want) begin
          fail($sformatf("%s: record %0d word %0d %h, expected %h", what, n, w, data, want));
        end
      end
      write(STATUS_POP, 0);
    end
    expect_read(BLOCK_STATUS, 0, 32'hF00);
    expect_read(STATUS_WORD0, 0);
    expect_read(IRQ_STATUS, 0, 1);
    write(STATUS_POP, 0, 4'hF, 1'b1);
  endtask

  task automatic check_clear_race();
    logic [31:0] words[4];
    logic [31:0] value;
    int dropped;
    bit error;
    pending_t entry;

    capture_status = '0;
    write(CTRL, 0);
    write(CMD_DROPPED, 0);
    write(IRQ_CLEAR, 32'hFFF);
    read(BLOCK_STATUS, value);
    race_epoch = int'(value[3:2]);

    // STATUS_POP with 1, 2 and 3 records queued. It is refused only when its
    // first access cycle sees the emptied queue, after the clear cycle.
    for (int records = 1; records <= 3; records++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        for (int push_after = 0; push_after < 2; push_after++) begin
          string   what;
          status_t after;
          status_t fresh [$];
          what = $sformatf("STATUS_POP, %0d records, offset %0d", records, offset);
          if (push_after) what = {what, ", record after the clear"};
          for (int n = 0; n < records; n++) push_status(random_status());
          expect_read(BLOCK_STATUS, 32'(records) << 8, 32'hF00);
          after = random_status();
          write_around_clear(what, STATUS_POP, 0, offset, push_after[0], after, error);
          expect_idle(what);
          if (error != (offset > 0)) fail($sformatf("%s: PSLVERR %0d", what, error));
          fresh = {};
          if (push_after) begin
            // The record offered in the first cycle after the clear is in the
            // queue, whatever the pop did
            fresh.push_back(after);
          end else begin
            // The clear emptied the queue
            expect_read(BLOCK_STATUS, 0, 32'hF00);
            expect_read(STATUS_WORD0, 0);
            expect_read(IRQ_STATUS, 0, 1);
            write(STATUS_POP, 0, 4'hF, 1'b1);
          end
          // Records pushed after the soft reset
          repeat (2) begin
            status_t record;
            record = random_status();
            push_status(record);
            fresh.push_back(record);
          end
          pop_records(what, fresh);
        end
      end
    end

    // CMD_PUSH is refused while the soft reset is busy, the clear cycle
    // included, and the refused pushes are counted in CMD_DROPPED
    void'(random_command(words));
    words[0][21] = 1'b0;
    for (int w = 0; w < 4; w++) write(CMD_WORD0 + 16'(4 * w), words[w]);
    dropped = 0;
    for (int offset = -1; offset <= 1; offset++) begin
      string what;
      what = $sformatf("CMD_PUSH, offset %0d", offset);
      write_around_clear(what, CMD_PUSH, $urandom, offset, 1'b0, '0, error);
      expect_idle(what);
      if (error != (offset <= 0)) fail($sformatf("%s: PSLVERR %0d", what, error));
      if (offset <= 0) dropped++;
      expect_read(CMD_DROPPED, dropped);
      expect_read(BLOCK_STATUS, (offset > 0) ? 32'h10 : 32'h0, 32'hF0);
      expect_read(IRQ_STATUS, 0, IRQ_CMD_RANGE);
      for (int w = 0; w < 4; w++) expect_read(CMD_WORD0 + 16'(4 * w), words[w]);
    end

    // The accepted command reaches the sequencer as staged
    fill_zone(int'(words[0][10:8]));
    entry.cmd   = command_of(words);
    entry.zone  = int'(entry.cmd.zone);
    entry.fixed = 1'b0;
    pending.push_back(entry);
    slots_on = 1'b1;
    write(CTRL, 1);
    for (int guard = 0; guard < 2000 && pending.size() != 0; guard++) step();
    if (pending.size() != 0) fail("CMD_PUSH after the clear: command never prepared");
    write(CTRL, 0);
    slots_on = 1'b0;
    expect_read(BLOCK_STATUS, 0, 32'h70F0);

    // RETRY likewise, and a refused retry is not counted
    for (int offset = -1; offset <= 1; offset++) begin
      string what;
      logic [31:0] data;
      what = $sformatf("RETRY, offset %0d", offset);
      data = ($urandom & 32'h0003_F0FF) | (32'($urandom_range(2)) << 8);
      write_around_clear(what, RETRY, data, offset, 1'b0, '0, error);
      expect_idle(what);
      if (error != (offset <= 0)) fail($sformatf("%s: PSLVERR %0d", what, error));
      expect_read(BLOCK_STATUS, (offset > 0) ? 32'h4000 : 32'h0, 32'h4000);
      expect_read(CMD_DROPPED, dropped);
      expect_read(IRQ_STATUS, 0, IRQ_RETRY_RANGE);
      if (retry_valid != (offset > 0)) fail($sformatf("%s: retry_valid %0d", what, retry_valid));
      if (retry_valid && (retry.tag != data[7:0] || 2'(retry.mode) != data[9:8]
          || retry.llr_scale != data[15:12] || retry.release_hold != data[16]
          || retry.apriori != data[17])) begin
        fail($sformatf("%s: retry fields", what));
      end
      retry_ready = 1'b1;
      step();
      retry_ready = 1'b0;
    end
    $display("TB INFO: %0d soft resets with a write around the clear cycle", race_runs);
  endtask

  // A CTRL write with soft_reset set around the clear cycle. While a soft
  // reset is in progress, the clear cycle included, writing 1 has no effect,
  // and that is decided in the first access cycle; from the first cycle after
  // the clear it starts a new soft reset. The other CTRL bits are written.
  task automatic check_clear_race_ctrl();
    logic [31:0] value;
    bit error;
    capture_status = '0;
    write(CTRL, 0);
    write(IRQ_CLEAR, 32'hFFF);
    read(BLOCK_STATUS, value);
    race_epoch = int'(value[3:2]);
    for (int offset = -1; offset <= 1; offset++) begin
      string what;
      bit again;
      what = $sformatf("CTRL soft_reset, offset %0d", offset);
      write_around_clear(what, CTRL, 32'h6, offset, 1'b0, '0, error);
      if (error) fail($sformatf("%s: PSLVERR", what));
      again = offset > 0;
      step();
      if (drain != again) begin
        fail($sformatf("%s: %s soft reset started", what, again ? "no" : "a second"));
      end
      expect_read(CTRL, again ? 32'h6 : 32'h4, 32'h7);
      if (drain) begin
        // Finish the soft reset that runs, whether expected or not
        drained = '1;
        step();
        drained = '0;
        step();
        if (drain) fail($sformatf("%s: no end of the second soft reset", what));
        race_epoch = (race_epoch + 1) % 4;
        write(IRQ_CLEAR, IRQ_RESET_DONE);
      end
      write(CTRL, 0);
      expect_idle(what);
    end
  endtask

  // A zone write with a hardware reset that starts in its first access cycle
  // (RESET_IN_ACCESS), in its PREADY cycle (RESET_IN_READY) or in the cycle
  // after it (RESET_AFTER_READY), held low for a number of cycles. The write
  // completes unless the reset starts before PREADY, and the RAM keeps what it
  // holds across the reset.
  localparam int RESET_IN_ACCESS = 0;
  localparam int RESET_IN_READY = 1;
  localparam int RESET_AFTER_READY = 2;

  int zone_resets = 0;

  task automatic zone_write_into_reset(input int zone, input int word, input logic [31:0] old,
                                       input logic [31:0] value, input logic [3:0] strb,
                                       input int start, input int cycles);
    logic [15:0] addr;
    logic [31:0] want;
    logic [31:0] data;
    string what;
    string from;
    int waits;
    addr = ZONE + 16'(1024 * zone + 4 * word);
    case (start)
      RESET_IN_ACCESS: from = "the first access cycle";
      RESET_IN_READY:  from = "the PREADY cycle";
      default:         from = "the cycle after PREADY";
    endcase
    what = $sformatf("zone %0d word %0d, PSTRB %h, %0d reset cycles from %s", zone, word, strb,
                     cycles, from);
    write(addr, old);
    want = old;
    if (start != RESET_IN_ACCESS) begin
      for (int b = 0; b < 4; b++) if (strb[b]) want[8*b+:8] = value[8*b+:8];
    end

    // The transfer, cut by the reset
    setup_phase(1'b1, addr, value, strb);
    penable = 1'b1;
    if (start == RESET_IN_ACCESS) begin
      // No wait state: the read of the merge was requested in the setup phase
      if (pready || !u_dut.zone_read_due_r || u_dut.zone_busy) begin
        fail($sformatf("%s: not the first access cycle", what));
      end
      rst_n = 1'b0;
    end else begin
      for (waits = 0; !pready && waits < 50; waits++) step();
      if (!pready || pslverr) begin
        fail($sformatf("%s: PREADY %0d PSLVERR %0d", what, pready, pslverr));
      end
      if (start == RESET_IN_READY) rst_n = 1'b0;
    end
    step();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = '0;
    if (start == RESET_AFTER_READY) begin
      rst_n = 1'b0;
      step();
    end

    // The rest of the reset
    for (int n = 1; n < cycles; n++) begin
      if (pready) fail($sformatf("%s: PREADY in reset", what));
      step();
    end
    if (pready) fail($sformatf("%s: PREADY in reset", what));
    rst_n = 1'b1;

    read(addr, data);
    if (data != want) fail($sformatf("%s: read %h, expected %h", what, data, want));
    zone_resets++;
  endtask

  task automatic check_zone_reset_race();
    // A word above the used ones first
    zone_write_into_reset(3, 180, 32'h8C6B_8966, 32'hD0BA_CA5B, 4'hC, RESET_IN_READY, 1);
    for (int strb = 0; strb < 16; strb++) begin
      for (int start = RESET_IN_ACCESS; start <= RESET_AFTER_READY; start++) begin
        for (int cycles = 1; cycles <= 6; cycles++) begin
          zone_write_into_reset($urandom_range(NUM_ZONES - 1), $urandom_range(ZONE_WORDS - 1),
                                $urandom, $urandom, 4'(strb), start, cycles);
        end
      end
    end
    $display("TB INFO: %0d zone writes cut by a reset", zone_resets);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    repeat (3) begin
      step();
      if (pready || status_ready) fail("ready in reset");
    end
    rst_n = 1'b1;

    if ($test$plusargs("back_to_back")) begin
      check_back_to_back();
      $display("TB INFO: back-to-back transfers only");
      finish_run();
    end

    if ($test$plusargs("ctrl_clear_race")) begin
      check_clear_race_ctrl();
      finish_run();
    end

    if ($test$plusargs("clear_race")) begin
      check_clear_race();
      finish_run();
    end

    if ($test$plusargs("zone_reset_race")) begin
      check_zone_reset_race();
      finish_run();
    end

    check_registers();
    check_back_to_back();
    for (int zone = 0; zone < NUM_ZONES; zone++) fill_zone(zone);
    check_zone_strobes();
    check_zone_back_to_back();
    check_commands();
    check_zone_takes();
    check_command_ranges();
    check_status();
    check_events();
    check_retry();
    check_soft_reset();

    // Reset in the middle of a transfer, then an access right after
    psel    = 1'b1;
    paddr   = CTRL;
    pwrite  = 1'b0;
    penable = 1'b0;
    step();
    penable = 1'b1;
    rst_n   = 1'b0;
    step();
    if (pready) fail("PREADY in reset");
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
    expect_read(AXI_CFG, 32'h403);
    expect_read(BLOCK_STATUS, 0);

    // Zone read whose setup phase falls in the last cycle of reset. The zone
    // RAM keeps its contents across reset, so the word is the one written.
    begin
      logic [31:0] data;
      int waits;
      rst_n   = 1'b0;
      psel    = 1'b0;
      penable = 1'b0;
      step();
      psel   = 1'b1;
      paddr  = ZONE + 16'(1024 * 1 + 4 * 2);
      pwrite = 1'b0;
      step();
      rst_n   = 1'b1;
      penable = 1'b1;
      waits   = 0;
      while (!pready && waits < 50) begin
        step();
        waits++;
      end
      data = prdata;
      step();
      psel    = 1'b0;
      penable = 1'b0;
      if (waits >= 50) fail("no PREADY for a zone read set up in reset");
      else if (data != zone_words[1][2]) begin
        fail($sformatf("zone read set up in reset: %h, expected %h", data, zone_words[1][2]));
      end
    end

    $display("TB INFO: %0d commands prepared, %0d fetches", prepared, fetches);
    if (prepared != CMD_DEPTH + directed) fail("not every command was prepared");
    finish_run();
  end

endmodule
