// Top-level testbench of sbr_top, run from a command script (+script=FILE)
module tb_top;
  import sbr_pkg::*;
  import tb_pkg::*;

  logic                                             clk = 1'b0;
  logic                                             rst_n = 1'b0;
  logic    [ NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] adc_sample;
  logic                                             read_gate;
  logic                                             servo_gate;
  logic    [     PHASE_W-1:0]                       afe_phase;
  logic    [      FREQ_W-1:0]                       afe_freq;
  logic    [  APB_ADDR_W-1:0]                       paddr;
  logic                                             psel;
  logic                                             penable;
  logic                                             pwrite;
  logic    [  APB_DATA_W-1:0]                       pwdata;
  logic    [APB_DATA_W/8-1:0]                       pstrb;
  logic    [             2:0]                       pprot;
  logic    [  APB_DATA_W-1:0]                       prdata;
  logic                                             pready;
  logic                                             pslverr;
  logic                                             llr_tvalid;
  logic                                             llr_tready;
  logic    [    STREAM_W-1:0]                       llr_tdata;
  logic                                             llr_tlast;
  logic    [  LLR_USER_W-1:0]                       llr_tuser;
  logic                                             apr_tvalid;
  logic                                             apr_tready;
  logic    [    STREAM_W-1:0]                       apr_tdata;
  logic                                             apr_tlast;
  logic    [  APR_USER_W-1:0]                       apr_tuser;
  logic    [    AXI_ID_W-1:0]                       awid;
  logic    [  AXI_ADDR_W-1:0]                       awaddr;
  logic    [             7:0]                       awlen;
  logic    [             2:0]                       awsize;
  logic    [             1:0]                       awburst;
  logic                                             awlock;
  logic    [             3:0]                       awcache;
  logic    [             2:0]                       awprot;
  logic                                             awvalid;
  logic                                             awready;
  logic    [  AXI_DATA_W-1:0]                       wdata;
  logic    [AXI_DATA_W/8-1:0]                       wstrb;
  logic                                             wlast;
  logic                                             wvalid;
  logic                                             wready;
  logic    [    AXI_ID_W-1:0]                       bid;
  logic    [             1:0]                       bresp;
  logic                                             bvalid;
  logic                                             bready;
  logic    [    AXI_ID_W-1:0]                       arid;
  logic    [  AXI_ADDR_W-1:0]                       araddr;
  logic    [             7:0]                       arlen;
  logic    [             2:0]                       arsize;
  logic    [             1:0]                       arburst;
  logic                                             arlock;
  logic    [             3:0]                       arcache;
  logic    [             2:0]                       arprot;
  logic                                             arvalid;
  logic                                             arready;
  logic    [    AXI_ID_W-1:0]                       rid;
  logic    [  AXI_DATA_W-1:0]                       rdata;
  logic    [             1:0]                       rresp;
  logic                                             rlast;
  logic                                             rvalid;
  logic                                             rready;
  logic                                             irq;

  tb_media                                          media;
  longint                                           cycle = 0;
  longint                                           max_cycles = 2_000_000;
  int                                               errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $fatal(1, "TB FAIL watchdog");
    end
  end

  sbr_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_adc_sample (adc_sample),
      .i_read_gate  (read_gate),
      .i_servo_gate (servo_gate),
      .o_afe_phase  (afe_phase),
      .o_afe_freq   (afe_freq),
      .i_apb_paddr  (paddr),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_llr_tvalid (llr_tvalid),
      .i_llr_tready (llr_tready),
      .o_llr_tdata  (llr_tdata),
      .o_llr_tlast  (llr_tlast),
      .o_llr_tuser  (llr_tuser),
      .i_apr_tvalid (apr_tvalid),
      .o_apr_tready (apr_tready),
      .i_apr_tdata  (apr_tdata),
      .i_apr_tlast  (apr_tlast),
      .i_apr_tuser  (apr_tuser),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock (awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock (arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .o_irq        (irq)
  );

  tb_afe u_afe (
      .i_clk       (clk),
      .i_phase     (afe_phase),
      .i_freq      (afe_freq),
      .o_sample    (adc_sample),
      .o_read_gate (read_gate),
      .o_servo_gate(servo_gate)
  );

  tb_apb_host u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_paddr  (paddr),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .o_rvalid (rvalid),
      .i_rready (rready)
  );

  tb_decoder u_decoder (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_llr_tvalid(llr_tvalid),
      .o_llr_tready(llr_tready),
      .i_llr_tlast (llr_tlast),
      .i_llr_tuser (llr_tuser),
      .o_apr_tvalid(apr_tvalid),
      .i_apr_tready(apr_tready),
      .o_apr_tdata (apr_tdata),
      .o_apr_tlast (apr_tlast),
      .o_apr_tuser (apr_tuser)
  );

  tb_monitor u_monitor (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_adc_sample(adc_sample),
      .i_read_gate (read_gate),
      .i_servo_gate(servo_gate),
      .i_afe_phase (afe_phase),
      .i_afe_freq  (afe_freq),
      .i_paddr     (paddr),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_prdata    (prdata),
      .i_pready    (pready),
      .i_pslverr   (pslverr),
      .i_llr_tvalid(llr_tvalid),
      .i_llr_tready(llr_tready),
      .i_llr_tdata (llr_tdata),
      .i_llr_tlast (llr_tlast),
      .i_llr_tuser (llr_tuser),
      .i_apr_tvalid(apr_tvalid),
      .i_apr_tready(apr_tready),
      .i_apr_tdata (apr_tdata),
      .i_apr_tlast (apr_tlast),
      .i_apr_tuser (apr_tuser),
      .i_awid      (awid),
      .i_awaddr    (awaddr),
      .i_awlen     (awlen),
      .i_awsize    (awsize),
      .i_awburst   (awburst),
      .i_awcache   (awcache),
      .i_awprot    (awprot),
      .i_awvalid   (awvalid),
      .i_awready   (awready),
      .i_wdata     (wdata),
      .i_wstrb     (wstrb),
      .i_wlast     (wlast),
      .i_wvalid    (wvalid),
      .i_wready    (wready),
      .i_bid       (bid),
      .i_bresp     (bresp),
      .i_bvalid    (bvalid),
      .i_bready    (bready),
      .i_arid      (arid),
      .i_araddr    (araddr),
      .i_arlen     (arlen),
      .i_arsize    (arsize),
      .i_arburst   (arburst),
      .i_arcache   (arcache),
      .i_arprot    (arprot),
      .i_arvalid   (arvalid),
      .i_arready   (arready),
      .i_rid       (rid),
      .i_rdata     (rdata),
      .i_rresp     (rresp),
      .i_rlast     (rlast),
      .i_rvalid    (rvalid),
      .i_rready    (rready)
  );

  tb_checks u_checks (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_paddr     (paddr),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pready    (pready),
      .i_llr_tvalid(llr_tvalid),
      .i_llr_tready(llr_tready),
      .i_llr_tdata (llr_tdata),
      .i_llr_tlast (llr_tlast),
      .i_llr_tuser (llr_tuser),
      .i_apr_tvalid(apr_tvalid),
      .i_apr_tready(apr_tready),
      .i_apr_tdata (apr_tdata),
      .i_apr_tlast (apr_tlast),
      .i_apr_tuser (apr_tuser),
      .i_awid      (awid),
      .i_awaddr    (awaddr),
      .i_awlen     (awlen),
      .i_awsize    (awsize),
      .i_awburst   (awburst),
      .i_awvalid   (awvalid),
      .i_awready   (awready),
      .i_wdata     (wdata),
      .i_wstrb     (wstrb),
      .i_wlast     (wlast),
      .i_wvalid    (wvalid),
      .i_wready    (wready),
      .i_bvalid    (bvalid),
      .i_bready    (bready),
      .i_arid      (arid),
      .i_araddr    (araddr),
      .i_arlen     (arlen),
      .i_arsize    (arsize),
      .i_arburst   (arburst),
      .i_arvalid   (arvalid),
      .i_arready   (arready),
      .i_rvalid    (rvalid),
      .i_rready    (rready)
  );

  // A netlist keeps none of the internal signals that the trace reads
`ifndef SBR_GATE
  tb_trace u_trace (.i_clk(clk));
`endif

  tb_script u_script (.i_clk(clk));

endmodule
