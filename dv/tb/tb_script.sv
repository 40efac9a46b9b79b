// Command script runner. Every command starts and ends just after a rising
// edge, so a command that follows a reset starts in the first cycle after it.
module tb_script
  import sbr_pkg::*;
  import tb_pkg::*;
(
    input logic i_clk
);

  int media_file;
  longint unsigned seed = 1;
  int errors = 0;

  // Settings for the next sector, positions relative to its first data bit
  longint nbr_addr = -1;
  int ta_reader_mask = 0;
  real ta_at;
  real ta_len = 32.0;
  real ta_height = 64.0;
  int dropout_reader_mask = 0;
  real dropout_at;
  real dropout_len = 64.0;
  real dropout_gain = 0.1;
  int dead_reader = -1;
  real dead_at;
  real servo_at = -1.0;
  real servo_len = 0.0;

  // A-priori answers that wait for the next APB write to complete
  typedef struct {
    int index;
    int tag;
    int epoch;
    int tracks;
    int delay;
    int mode;
    int magnitude;
    int retry;
  } apr_write_answer_t;
  apr_write_answer_t write_answers[$];

  function automatic void fail(string message);
    $display("TB ERROR at cycle %0d: %s", tb_top.cycle, message);
    errors++;
  endfunction

  function automatic string hex_bits(tb_sector sector, int track);
    string text = "";
    for (int i = 0; i < sector.data_len; i += 4) begin
      logic [3:0] digit = '0;
      for (int j = 0; j < 4 && i + j < sector.data_len; j++) begin
        digit[j] = tb_top.media.data_bit(sector, track, i + j);
      end
      text = {text, $sformatf("%h", digit)};
    end
    return text;
  endfunction

  function automatic void apply(string key, string value);
    case (key)
      "seed": begin
        seed                   = value.atoi();
        tb_top.media           = new(seed);
        tb_top.u_afe.media     = tb_top.media;
        tb_top.u_decoder.media = tb_top.media;
      end
      "max_cycles":     tb_top.max_cycles = value.atoi();
      "snr":            tb_top.media.snr_db = value.atoreal();
      "adc_peak":       tb_top.media.adc_peak = value.atoreal();
      "gap":            tb_top.media.gap_bits = value.atoi();
      "preamble":       tb_top.media.preamble_len = value.atoi();
      "sync_pattern":   tb_top.media.sync_pattern = value.atohex();
      "sync_len":       tb_top.media.sync_len = value.atoi();
      "data_len":       tb_top.media.data_len = value.atoi();
      "postamble":      tb_top.media.postamble_len = value.atoi();
      "reader_offset0": tb_top.media.reader_offset[0] = value.atoreal();
      "reader_offset1": tb_top.media.reader_offset[1] = value.atoreal();
      "reader_offset2": tb_top.media.reader_offset[2] = value.atoreal();
      "offset_ppm":     tb_top.u_afe.offset_ppm = value.atoreal();
      "afe_latency":    tb_top.u_afe.latency = value.atoi();
      "nbr_addr":       set_nbr_addr(value);
      "ta_reader":      ta_reader_mask = value.atoi();
      "ta_at":          ta_at = value.atoreal();
      "ta_len":         ta_len = value.atoreal();
      "ta_height":      ta_height = value.atoreal();
      "dropout_reader": dropout_reader_mask = value.atoi();
      "dropout_at":     dropout_at = value.atoreal();
      "dropout_len":    dropout_len = value.atoreal();
      "dropout_gain":   dropout_gain = value.atoreal();
      "dead_reader":    dead_reader = value.atoi();
      "dead_at":        dead_at = value.atoreal();
      "dead_stuck":     tb_top.media.dead_stuck = value.atoi();
      "dead_value":     tb_top.media.dead_value = value.atoi();
      "servo_at":       servo_at = value.atoreal();
      "servo_len":      servo_len = value.atoreal();
      "axi_lat_min":    tb_top.u_mem.latency_min = value.atoi();
      "axi_lat_max":    tb_top.u_mem.latency_max = value.atoi();
      "axi_ready":      tb_top.u_mem.ready_percent = value.atoi();
      "apr_gap":        tb_top.u_decoder.apr_gap_percent = value.atoi();
      "apr_period":     tb_top.u_decoder.apr_period = value.atoi();
      "apr_deadline":   tb_top.u_decoder.apr_deadline = value.atoi();
      "axi_wr_ready":   tb_top.u_mem.write_ready_percent = value.atoi();
      "axi_b_delay":    tb_top.u_mem.response_delay = value.atoi();
      "apb_gap":        tb_top.u_apb.gap = value.atoi();
      default:          fail($sformatf("unknown setting %s", key));
    endcase
  endfunction

  // A 40-bit address does not fit atohex, which returns 32 bits
  function automatic void set_nbr_addr(string value);
    if (value == "-1") nbr_addr = -1;
    else void'($sscanf(value, "%h", nbr_addr));
  endfunction

  // Lay the next sector on the media, place its defects and put K's data
  // bits in memory, bit i at byte i/8, bit i%8
  function automatic void start_sector();
    tb_sector sector = tb_top.media.add_sector(tb_top.u_afe.now_bits() + 8.0);
    if (servo_at >= 0.0) begin
      sector.servo_start = real'(sector.data_start) + servo_at;
      sector.servo_len   = servo_len;
    end
    tb_top.u_afe.gated.push_back(sector);
    if (ta_reader_mask != 0) begin
      tb_top.media.ta_reader_mask = ta_reader_mask;
      tb_top.media.ta_start       = real'(sector.data_start) + ta_at;
      tb_top.media.ta_len         = ta_len;
      tb_top.media.ta_height      = ta_height;
    end
    if (dropout_reader_mask != 0) begin
      tb_top.media.dropout_reader_mask = dropout_reader_mask;
      tb_top.media.dropout_start       = real'(sector.data_start) + dropout_at;
      tb_top.media.dropout_len         = dropout_len;
      tb_top.media.dropout_gain        = dropout_gain;
    end
    if (dead_reader >= 0) begin
      tb_top.media.dead_reader = dead_reader;
      tb_top.media.dead_start  = real'(sector.data_start) + dead_at;
    end
    ta_reader_mask      = 0;
    dropout_reader_mask = 0;
    dead_reader         = -1;
    servo_at            = -1.0;
    if (nbr_addr >= 0) begin
      for (int i = 0; i < sector.data_len; i += 8) begin
        logic [7:0] value = '0;
        for (int j = 0; j < 8 && i + j < sector.data_len; j++) begin
          value[j] = tb_top.media.data_bit(sector, 0, i + j);
        end
        tb_top.u_mem.write_byte(nbr_addr + longint'(i / 8), value);
      end
    end
    for (int track = 0; track < MEDIA_TRACKS; track++) begin
      $fdisplay(media_file, "%0d %0d %0d %0d %0d %s", sector.index, track, sector.first_bit,
                sector.data_start, sector.data_len, hex_bits(sector, track));
    end
    $fflush(media_file);
  endfunction

  // PREADY of the completing write is seen at the falling edge before the
  // edge that takes it, so an answer with delay 1 is offered in the next cycle.
  always @(negedge i_clk) begin
    if (tb_top.psel && tb_top.penable && tb_top.pready && tb_top.pwrite) begin
      foreach (write_answers[i]) begin
        tb_top.u_decoder.queue_apriori(
            write_answers[i].index, write_answers[i].tag, write_answers[i].epoch,
            write_answers[i].tracks, tb_top.cycle + longint'(write_answers[i].delay),
            write_answers[i].mode, write_answers[i].magnitude, write_answers[i].retry);
      end
      write_answers.delete();
    end
  end

  task automatic apb(bit write, string address, string data, string strobe, bit check, string mask,
                     bit expect_error);
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] wanted;
    logic [APB_DATA_W-1:0] care;
    bit slverr;
    bit timeout;
    bit dropped;
    wanted = data.atohex();
    care   = (mask == "") ? '1 : mask.atohex();
    tb_top.u_apb.access(write, address.atohex(), wanted, (strobe == "") ? 4'hf : strobe.atohex(),
                        rdata, slverr, timeout, dropped);
    if (timeout) fail($sformatf("APB %s %s: no PREADY", write ? "write" : "read", address));
    if (check) begin
      if (slverr != expect_error)
        fail($sformatf(
             "APB %s %s: PSLVERR %0d, expected %0d",
             write ? "write" : "read",
             address,
             slverr,
             expect_error
             ));
      if (!write && ((rdata ^ wanted) & care) != 0)
        fail($sformatf("APB read %s: %h, expected %h under mask %h", address, rdata, wanted, care));
    end
  endtask

  task automatic poll(string address, string mask, string value, int reads);
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    bit timeout;
    bit dropped;
    for (int i = 0; i < reads; i++) begin
      tb_top.u_apb.access(1'b0, address.atohex(), '0, '0, rdata, slverr, timeout, dropped);
      if ((rdata & mask.atohex()) == value.atohex()) return;
    end
    fail($sformatf("APB poll %s: %h after %0d reads", address, rdata, reads));
  endtask

  task automatic wait_until(string what, int limit);
    for (int i = 0; i < limit; i++) begin
      case (what)
        "gate":  if (tb_top.u_afe.gated.size() == 0 && !tb_top.read_gate) return;
        "irq":   if (tb_top.irq) return;
        default: ;
      endcase
      @(posedge i_clk);
    end
    fail($sformatf("wait for %s: not seen in %0d cycles", what, limit));
  endtask

  // Returns in the first cycle in which the datapath soft reset has ended,
  // seen at the falling edge so that the next access starts in that cycle
  task automatic wait_soft_reset(int limit);
`ifdef SBR_GATE
    fail("soft reset: the netlist has no drain signal to wait on");
`else
    bit seen = 1'b0;
    for (int i = 0; i < limit; i++) begin
      @(negedge i_clk);
      if (tb_top.u_dut.drain) seen = 1'b1;
      else if (seen) return;
    end
    fail($sformatf("soft reset: no end of drain in %0d cycles", limit));
`endif
  endtask

  // Waits until every track in the mask has closed its final packet of a pass
  // (0 the first pass, i > 0 iteration i) and returns just after edge T + 1,
  // T being the edge that took the last of those beats, so that the next
  // command starts in cycle T + 2. The decoder notes each beat in its block at
  // edge T, so we look at the falling edges, where that is done. A pass that
  // closed before the command leaves cycle T + 2 behind, which fails the run.
  task automatic wait_pass(int tag, int epoch, int tracks, int iteration, int limit);
    for (int i = 0; i < limit; i++) begin
      longint closed;
      @(negedge i_clk);
      closed = tb_top.u_decoder.pass_closed(tag, epoch, tracks, iteration);
      if (closed >= 0) begin
        if (closed != tb_top.cycle - 1)
          fail($sformatf(
               "wait_pass tag %0d epoch %0d pass %0d: closed at edge %0d, before the command",
               tag,
               epoch,
               iteration,
               closed
               ));
        tb_top.u_decoder.forget_pass(tag, epoch, tracks, iteration);
        @(posedge i_clk);
        return;
      end
    end
    fail($sformatf(
         "wait_pass tag %0d epoch %0d pass %0d: tracks %0d not closed in %0d cycles",
         tag,
         epoch,
         iteration,
         tracks,
         limit
         ));
    @(posedge i_clk);
  endtask

  // Waits for a number of LLR beats in all, or of one tag when tag >= 0
  task automatic wait_llr(longint beats, int limit, int tag);
    longint seen = 0;
    for (int i = 0; i < limit; i++) begin
      if (tag < 0) seen = tb_top.u_decoder.llr_beats;
      else if (tb_top.u_decoder.tag_beats.exists(tag)) seen = tb_top.u_decoder.tag_beats[tag];
      if (seen >= beats) return;
      @(posedge i_clk);
    end
    fail($sformatf("LLR beats: %0d of %0d in %0d cycles", seen, beats, limit));
  endtask

  task automatic hardware_reset(int cycles);
    tb_top.u_apb.abandon();
    tb_top.rst_n <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    tb_top.rst_n <= 1'b1;
  endtask

  // A write with a hardware reset placed against it. i_rst_n falls at the
  // start of the cycle offset cycles after the first access cycle and stays
  // low for the given number of cycles. The write ends at PREADY if that comes
  // before the reset takes hold and is dropped otherwise, and the command
  // returns once both the reset and the transfer are over.
  task automatic write_with_reset(string address, string data, string strobe, int offset,
                                  int cycles);
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    bit timeout;
    bit dropped;
    bit released = 1'b0;
    fork
      begin
        repeat (offset + 1) @(posedge i_clk);
        tb_top.rst_n <= 1'b0;
        repeat (cycles) @(posedge i_clk);
        tb_top.rst_n <= 1'b1;
        released = 1'b1;
      end
    join_none
    tb_top.u_apb.access(1'b1, address.atohex(), data.atohex(), strobe.atohex(), rdata, slverr,
                        timeout, dropped);
    if (timeout) fail($sformatf("APB write %s: no PREADY", address));
    wait (released);
  endtask

  initial begin
    string path;
    string folder;
    string line;
    string word[9];
    int script;
    int line_number = 0;

    if (!$value$plusargs("script=%s", path)) $fatal(1, "TB FAIL no +script");
    if (!$value$plusargs("outdir=%s", folder)) folder = ".";
    script = $fopen(path, "r");
    if (script == 0) $fatal(1, "TB FAIL cannot open %s", path);
    media_file = $fopen({folder, "/media.txt"}, "w");
    $fdisplay(media_file, "# sector track first_bit data_start data_len bits");
    tb_top.media           = new(seed);
    tb_top.u_afe.media     = tb_top.media;
    tb_top.u_decoder.media = tb_top.media;

    @(posedge i_clk);
    hardware_reset(8);

    while ($fgets(
        line, script
    ) > 0) begin
      line_number++;
      foreach (word[i]) word[i] = "";
      void'($sscanf(
          line,
          "%s %s %s %s %s %s %s %s %s",
          word[0],
          word[1],
          word[2],
          word[3],
          word[4],
          word[5],
          word[6],
          word[7],
          word[8]
      ));
      if (word[0] == "" || word[0].substr(0, 0) == "#") continue;
      case (word[0])
        "set": apply(word[1], word[2]);
        "apb_write": apb(1'b1, word[1], word[2], word[3], 1'b0, "", 1'b0);
        "apb_read": apb(1'b0, word[1], "0", "", 1'b0, "", 1'b0);
        "apb_write_expect": apb(1'b1, word[1], word[2], word[3], 1'b1, "", word[4] == "1");
        "apb_expect": apb(1'b0, word[1], word[2], "", 1'b1, word[3], word[4] == "1");
        "apb_poll": poll(word[1], word[2], word[3], word[4].atoi());
        "idle": repeat (word[1].atoi()) @(posedge i_clk);
        "reset": hardware_reset(word[1].atoi());
        "apb_write_reset":
        write_with_reset(word[1], word[2], word[3], word[4].atoi(), word[5].atoi());
        "sector": start_sector();
        "wait_gate": wait_until("gate", word[1].atoi());
        "wait_irq": wait_until("irq", word[1].atoi());
        "wait_soft_reset": wait_soft_reset(word[1].atoi());
        "wait_pass":
        wait_pass(word[1].atoi(), word[2].atoi(), word[3].atoi(), word[4].atoi(), word[5].atoi());
        "wait_llr": wait_llr(word[1].atoi(), word[2].atoi(), (word[3] == "") ? -1 : word[3].atoi());
        "irq_expect": begin
          @(negedge i_clk);
          if (tb_top.irq != (word[1] == "1")) fail($sformatf("o_irq %0d", tb_top.irq));
          @(posedge i_clk);
        end
        "apr":
        tb_top.u_decoder.queue_apriori(word[1].atoi(), word[2].atoi(), word[3].atoi(),
                                       word[4].atoi(), tb_top.cycle + longint'(word[5].atoi()),
                                       word[6].atoi(), word[7].atoi(), word[8].atoi());
        "apr_answer":
        tb_top.u_decoder.answer_after(word[1].atoi(), word[2].atoi(), word[3].atoi(),
                                      word[4].atoi(), 0, word[5].atoi(), word[6].atoi(),
                                      word[7].atoi());
        "apr_answer_iteration":
        tb_top.u_decoder.answer_after(word[1].atoi(), word[2].atoi(), word[3].atoi(),
                                      word[4].atoi(), word[5].atoi(), word[6].atoi(),
                                      word[7].atoi(), word[8].atoi());
        "apr_after_write":
        write_answers.push_back('{word[1].atoi(), word[2].atoi(), word[3].atoi(), word[4].atoi(),
                                word[5].atoi(), word[6].atoi(), word[7].atoi(), word[8].atoi()});
        "llr_ready":
        tb_top.u_decoder.set_ready(ready_mode_e'(word[1].atoi()), word[2].atoi(), word[3].atoi());
        "llr_hold": tb_top.u_decoder.hold_after(word[1].atoi(), word[2].atoi(), word[3].atoi());
        "axi_error": tb_top.u_mem.error_beats[word[1].atoi()] = 1'b1;
        "axi_write_error": tb_top.u_mem.error_responses[word[1].atoi()] = 1'b1;
        "axi_ar_hold": tb_top.u_mem.ar_hold_until = tb_top.u_mem.cycle + word[1].atoi() + 1;
        "axi_aw_hold": tb_top.u_mem.aw_hold_until = tb_top.u_mem.cycle + word[1].atoi() + 1;
        "axi_w_hold": tb_top.u_mem.w_hold_until = tb_top.u_mem.cycle + word[1].atoi() + 1;
        "axi_write_hold": begin
          tb_top.u_mem.aw_hold_until = tb_top.u_mem.cycle + word[1].atoi() + 1;
          tb_top.u_mem.w_hold_until  = tb_top.u_mem.aw_hold_until;
        end
        "finish": break;
        default: fail($sformatf("script line %0d: unknown command %s", line_number, word[0]));
      endcase
    end

    // Let the monitors write the last handshakes
    repeat (4) @(posedge i_clk);
    errors += tb_top.u_mem.errors;
    $fclose(media_file);
    $fflush;
    if (errors == 0) $display("TB PASS after %0d cycles", tb_top.cycle);
    else $fatal(1, "TB FAIL %0d errors after %0d cycles", errors, tb_top.cycle);
    $finish;
  end

endmodule
