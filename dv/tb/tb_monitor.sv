// Port recorder: one text file per port group, one line per cycle or handshake
module tb_monitor
  import sbr_pkg::*;
(
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic [ NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_sample,
    input logic                                          i_read_gate,
    input logic                                          i_servo_gate,
    input logic [     PHASE_W-1:0]                       i_afe_phase,
    input logic [      FREQ_W-1:0]                       i_afe_freq,
    input logic [  APB_ADDR_W-1:0]                       i_paddr,
    input logic                                          i_psel,
    input logic                                          i_penable,
    input logic                                          i_pwrite,
    input logic [  APB_DATA_W-1:0]                       i_pwdata,
    input logic [APB_DATA_W/8-1:0]                       i_pstrb,
    input logic [  APB_DATA_W-1:0]                       i_prdata,
    input logic                                          i_pready,
    input logic                                          i_pslverr,
    input logic                                          i_llr_tvalid,
    input logic                                          i_llr_tready,
    input logic [    STREAM_W-1:0]                       i_llr_tdata,
    input logic                                          i_llr_tlast,
    input logic [  LLR_USER_W-1:0]                       i_llr_tuser,
    input logic                                          i_apr_tvalid,
    input logic                                          i_apr_tready,
    input logic [    STREAM_W-1:0]                       i_apr_tdata,
    input logic                                          i_apr_tlast,
    input logic [  APR_USER_W-1:0]                       i_apr_tuser,
    input logic [    AXI_ID_W-1:0]                       i_awid,
    input logic [  AXI_ADDR_W-1:0]                       i_awaddr,
    input logic [             7:0]                       i_awlen,
    input logic [             2:0]                       i_awsize,
    input logic [             1:0]                       i_awburst,
    input logic [             3:0]                       i_awcache,
    input logic [             2:0]                       i_awprot,
    input logic                                          i_awvalid,
    input logic                                          i_awready,
    input logic [  AXI_DATA_W-1:0]                       i_wdata,
    input logic [AXI_DATA_W/8-1:0]                       i_wstrb,
    input logic                                          i_wlast,
    input logic                                          i_wvalid,
    input logic                                          i_wready,
    input logic [    AXI_ID_W-1:0]                       i_bid,
    input logic [             1:0]                       i_bresp,
    input logic                                          i_bvalid,
    input logic                                          i_bready,
    input logic [    AXI_ID_W-1:0]                       i_arid,
    input logic [  AXI_ADDR_W-1:0]                       i_araddr,
    input logic [             7:0]                       i_arlen,
    input logic [             2:0]                       i_arsize,
    input logic [             1:0]                       i_arburst,
    input logic                                          i_arvalid,
    input logic                                          i_arready,
    input logic [    AXI_ID_W-1:0]                       i_rid,
    input logic [  AXI_DATA_W-1:0]                       i_rdata,
    input logic [             1:0]                       i_rresp,
    input logic                                          i_rlast,
    input logic                                          i_rvalid,
    input logic                                          i_rready
);

  int adc_file;
  int afe_file;
  int apb_file;
  int llr_file;
  int apr_file;
  int ar_file;
  int r_file;
  int aw_file;
  int w_file;
  int b_file;
  int wait_file;
  int apr_wait_file;
  longint cycle = 0;
  longint aw_since = -1;
  longint llr_wait_from = -1;
  int llr_wait_tag;
  int llr_wait_pass;
  longint apr_wait_from = -1;
  int apr_wait_tag;
  int apr_wait_retry;

  function automatic int open_record(string folder, string name, string header);
    int handle = $fopen({folder, "/", name}, "w");
    if (handle == 0) $fatal(1, "cannot open %s/%s", folder, name);
    $fdisplay(handle, "# %s", header);
    return handle;
  endfunction

  initial begin
    string folder;
    if (!$value$plusargs("outdir=%s", folder)) folder = ".";
    adc_file = open_record(folder, "adc.txt", "cycle rst_n read_gate servo_gate s0..s11");
    afe_file = open_record(folder, "afe.txt", "cycle phase freq");
    apb_file = open_record(folder, "apb.txt", "cycle W/R addr data strb slverr");
    llr_file =
        open_record(folder, "llr.txt",
                    "cycle tag epoch track pass iteration step first abort final tlast data");
    apr_file = open_record(folder, "apr.txt", "cycle tag epoch track step tlast data retry");
    ar_file = open_record(folder, "axi_ar.txt", "cycle id addr len size burst");
    r_file = open_record(folder, "axi_r.txt", "cycle id data resp last");
    aw_file =
        open_record(folder, "axi_aw.txt", "cycle id addr len size burst cache prot valid_from");
    w_file = open_record(folder, "axi_w.txt", "cycle data strb last");
    b_file = open_record(folder, "axi_b.txt", "cycle id resp");
    wait_file = open_record(folder, "llr_wait.txt", "first last tag pass");
    apr_wait_file = open_record(folder, "apr_wait.txt", "first last tag retry");
  end

  final begin
    if (llr_wait_from >= 0) begin
      $fdisplay(wait_file, "%0d %0d %0d %0d", llr_wait_from, cycle - 1, llr_wait_tag,
                llr_wait_pass);
    end
    if (apr_wait_from >= 0) begin
      $fdisplay(apr_wait_file, "%0d %0d %0d %0d", apr_wait_from, cycle - 1, apr_wait_tag,
                apr_wait_retry);
    end
    $fclose(adc_file);
    $fclose(afe_file);
    $fclose(apb_file);
    $fclose(llr_file);
    $fclose(apr_file);
    $fclose(ar_file);
    $fclose(r_file);
    $fclose(aw_file);
    $fclose(w_file);
    $fclose(b_file);
    $fclose(wait_file);
    $fclose(apr_wait_file);
  end

  always @(posedge i_clk) begin
    llr_user_t llr_user;
    apr_user_t apr_user;
    logic signed [ADC_W-1:0] code;

    // Sample path, every cycle
    $fwrite(adc_file, "%0d %0d %0d %0d", cycle, i_rst_n, i_read_gate, i_servo_gate);
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        code = i_adc_sample[reader][lane];
        $fwrite(adc_file, " %0d", code);
      end
    end
    $fwrite(adc_file, "\n");
    $fdisplay(afe_file, "%0d %0d %0d", cycle, i_afe_phase, $signed(i_afe_freq));

    // APB
    if (i_psel && i_penable && i_pready) begin
      $fdisplay(apb_file, "%0d %s %h %h %h %0d", cycle, i_pwrite ? "W" : "R", i_paddr,
                i_pwrite ? i_pwdata : i_prdata, i_pwrite ? i_pstrb : 4'h0, i_pslverr);
    end

    // Streams
    if (i_llr_tvalid && i_llr_tready) begin
      llr_user = llr_user_t'(i_llr_tuser);
      $fdisplay(llr_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h", cycle, llr_user.tag,
                llr_user.epoch, llr_user.track, llr_user.pass, llr_user.iteration, llr_user.step,
                llr_user.first, llr_user.abort, llr_user.final_packet, i_llr_tlast, i_llr_tdata);
    end

    // LLR beats left waiting by TREADY, one line a stretch
    if (i_llr_tvalid && !i_llr_tready) begin
      if (llr_wait_from < 0) begin
        llr_user      = llr_user_t'(i_llr_tuser);
        llr_wait_from = cycle;
        llr_wait_tag  = int'(llr_user.tag);
        llr_wait_pass = int'(llr_user.pass);
      end
    end else if (llr_wait_from >= 0) begin
      $fdisplay(wait_file, "%0d %0d %0d %0d", llr_wait_from, cycle - 1, llr_wait_tag,
                llr_wait_pass);
      llr_wait_from = -1;
    end
    if (i_apr_tvalid && i_apr_tready) begin
      apr_user = apr_user_t'(i_apr_tuser);
      $fdisplay(apr_file, "%0d %0d %0d %0d %0d %0d %h %0d", cycle, apr_user.tag, apr_user.epoch,
                apr_user.track, apr_user.step, i_apr_tlast, i_apr_tdata, apr_user.retry);
    end

    // A-priori beats left waiting by TREADY, one line a stretch
    if (i_apr_tvalid && !i_apr_tready) begin
      if (apr_wait_from < 0) begin
        apr_user       = apr_user_t'(i_apr_tuser);
        apr_wait_from  = cycle;
        apr_wait_tag   = int'(apr_user.tag);
        apr_wait_retry = int'(apr_user.retry);
      end
    end else if (apr_wait_from >= 0) begin
      $fdisplay(apr_wait_file, "%0d %0d %0d %0d", apr_wait_from, cycle - 1, apr_wait_tag,
                apr_wait_retry);
      apr_wait_from = -1;
    end

    // AXI
    if (i_arvalid && i_arready) begin
      $fdisplay(ar_file, "%0d %0d %h %0d %0d %0d", cycle, i_arid, i_araddr, i_arlen, i_arsize,
                i_arburst);
    end
    if (i_rvalid && i_rready) begin
      $fdisplay(r_file, "%0d %0d %h %0d %0d", cycle, i_rid, i_rdata, i_rresp, i_rlast);
    end
    if (i_awvalid && aw_since < 0) aw_since = cycle;
    if (i_awvalid && i_awready) begin
      $fdisplay(aw_file, "%0d %0d %h %0d %0d %0d %0d %0d %0d", cycle, i_awid, i_awaddr, i_awlen,
                i_awsize, i_awburst, i_awcache, i_awprot, aw_since);
      aw_since = -1;
    end
    if (i_wvalid && i_wready) begin
      $fdisplay(w_file, "%0d %h %h %0d", cycle, i_wdata, i_wstrb, i_wlast);
    end
    if (i_bvalid && i_bready) begin
      $fdisplay(b_file, "%0d %0d %0d", cycle, i_bid, i_bresp);
    end

    if (cycle % tb_pkg::FLUSH_CYCLES == 0) begin
      $fflush(adc_file);
      $fflush(afe_file);
      $fflush(apb_file);
      $fflush(llr_file);
      $fflush(apr_file);
      $fflush(ar_file);
      $fflush(r_file);
      $fflush(aw_file);
      $fflush(w_file);
      $fflush(b_file);
      $fflush(wait_file);
      $fflush(apr_wait_file);
    end

    cycle <= cycle + 1;
  end

endmodule
