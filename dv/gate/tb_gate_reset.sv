// Reset of the synthesized top from X, run in Icarus on the ASAP7 cell models
`timescale 1ps / 1ps

module tb_gate_reset;
  import sbr_pkg::*;

  localparam int CLOCK_PERIOD = 1876;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;

  logic clk;
  logic rst_n;

  // Inputs held at zero, outputs left to the netlist
  logic [NUM_READERS*LANES*ADC_W-1:0] adc_sample = '0;
  logic read_gate = 1'b0;
  logic servo_gate = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [APB_DATA_W/8-1:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic llr_tready = 1'b0;
  logic apr_tvalid = 1'b0;
  logic [STREAM_W-1:0] apr_tdata = '0;
  logic apr_tlast = 1'b0;
  logic [APR_USER_W-1:0] apr_tuser = '0;
  logic axi_awready = 1'b0;
  logic axi_wready = 1'b0;
  logic [AXI_ID_W-1:0] axi_bid = '0;
  logic [1:0] axi_bresp = '0;
  logic axi_bvalid = 1'b0;
  logic axi_arready = 1'b0;
  logic [AXI_ID_W-1:0] axi_rid = '0;
  logic [AXI_DATA_W-1:0] axi_rdata = '0;
  logic [1:0] axi_rresp = '0;
  logic axi_rlast = 1'b0;
  logic axi_rvalid = 1'b0;

  wire [PHASE_W-1:0] afe_phase;
  wire [FREQ_W-1:0] afe_freq;
  wire [APB_DATA_W-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire llr_tvalid;
  wire [STREAM_W-1:0] llr_tdata;
  wire llr_tlast;
  wire [LLR_USER_W-1:0] llr_tuser;
  wire apr_tready;
  wire [AXI_ID_W-1:0] axi_awid;
  wire [AXI_ADDR_W-1:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_awlock;
  wire [3:0] axi_awcache;
  wire [2:0] axi_awprot;
  wire axi_awvalid;
  wire [AXI_DATA_W-1:0] axi_wdata;
  wire [AXI_DATA_W/8-1:0] axi_wstrb;
  wire axi_wlast;
  wire axi_wvalid;
  wire axi_bready;
  wire [AXI_ID_W-1:0] axi_arid;
  wire [AXI_ADDR_W-1:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arlock;
  wire [3:0] axi_arcache;
  wire [2:0] axi_arprot;
  wire axi_arvalid;
  wire axi_rready;
  wire irq;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  sbr_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_adc_sample (adc_sample),
      .i_read_gate  (read_gate),
      .i_servo_gate (servo_gate),
      .o_afe_phase  (afe_phase),
      .o_afe_freq   (afe_freq),
      .i_apb_paddr  (apb_paddr),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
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
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awlock (axi_awlock),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot (axi_awprot),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arlock (axi_arlock),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot (axi_arprot),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .o_irq        (irq)
  );

  // Control outputs
  // The AFE codes steer the analog front end, so they count as control.
  wire [10+PHASE_W+FREQ_W-1:0] control = {
    apb_pready,
    apb_pslverr,
    llr_tvalid,
    apr_tready,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    irq,
    afe_phase,
    afe_freq
  };

  // Outputs that must be low while the reset is asserted
  wire [7:0] handshake = {
    apb_pready, llr_tvalid, apr_tready, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready
  };

  // Data outputs, reported but not required
  wire [APB_DATA_W+STREAM_W+1+LLR_USER_W-1:0] data_out = {
    apb_prdata, llr_tdata, llr_tlast, llr_tuser
  };

  integer cycle;
  integer failures = 0;
  integer unknown_data = 0;

  task automatic show_control(input string when);
    $display("%s: pready %b pslverr %b llr_tvalid %b apr_tready %b awvalid %b wvalid %b", when,
             apb_pready, apb_pslverr, llr_tvalid, apr_tready, axi_awvalid, axi_wvalid);
    $display("%s: bready %b arvalid %b rready %b irq %b afe_phase %h afe_freq %h", when,
             axi_bready, axi_arvalid, axi_rready, irq, afe_phase, afe_freq);
  endtask

  initial begin
    rst_n = 1'b0;

    // The reset is synchronous, so the outputs are checked from the second
    // edge under reset on
    @(posedge clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #(CLOCK_PERIOD / 4);
      if (handshake !== '0) begin
        if (failures < 10) show_control($sformatf("reset cycle %0d, handshake not low", cycle));
        failures++;
      end
    end
    rst_n = 1'b1;

    // Check each cycle from the first edge after reset on
    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(CLOCK_PERIOD / 4);
      if ($isunknown(control)) begin
        if (failures < 10) show_control($sformatf("cycle %0d, control output unknown", cycle));
        failures++;
      end
      if ($isunknown(data_out)) unknown_data++;
    end

    $display("data outputs unknown in %0d of %0d cycles", unknown_data, CHECK_CYCLES);
    if (failures == 0)
      $display("GATE RESET PASS: control outputs known in %0d cycles", CHECK_CYCLES);
    else $display("GATE RESET FAIL: %0d failed checks", failures);
    $finish;
  end

endmodule
