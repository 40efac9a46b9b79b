// Proof harness for the AXI4 manager's bus protocol
module sbr_axi_bus_formal
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input logic                                                   i_clk,
    input logic                                                   i_rst_n,
    input logic                                                   i_clear,
    input logic                                                   i_drain,
    input ctrl_t                                                  i_ctrl,
    input logic                                                   i_fetch_valid,
    input logic          [     SLOT_W-1:0]                        i_fetch_slot,
    input logic          [ AXI_ADDR_W-1:0]                        i_fetch_addr,
    input logic          [     STEP_W-1:0]                        i_fetch_len,
    input logic                                                   i_sector_start_valid,
    input sector_start_t                                          i_sector_start,
    input logic          [    NUM_REQ-1:0]                        i_rd_valid,
    input logic          [    NUM_REQ-1:0][SLOT_W-1:0]            i_rd_slot,
    input logic          [    NUM_REQ-1:0][WORD_W-1:0]            i_rd_word,
    input logic          [    NUM_REQ-1:0]                        i_rdata_pop,
    input logic                                                   i_stream_start,
    input logic          [     SLOT_W-1:0]                        i_stream_slot,
    input logic          [     STEP_W-1:0]                        i_stream_step,
    input capture_cfg_t                                           i_capture_cfg,
    input seq_t                                                   i_seq,
    input logic          [NUM_READERS-1:0][ LANES-1:0][ADC_W-1:0] i_adc_sample,
    input logic          [NUM_READERS-1:0][ LANES-1:0][ FE_W-1:0] i_fe_sample,
    input logic          [ NUM_TRACKS-1:0][ LANES-1:0][ EQ_W-1:0] i_eq_sample,
    input logic                                                   i_axi_awready,
    input logic                                                   i_axi_wready,
    input logic          [   AXI_ID_W-1:0]                        i_axi_bid,
    input logic          [            1:0]                        i_axi_bresp,
    input logic                                                   i_axi_bvalid,
    input logic                                                   i_axi_arready,
    input logic          [   AXI_ID_W-1:0]                        i_axi_rid,
    input logic          [ AXI_DATA_W-1:0]                        i_axi_rdata,
    input logic          [            1:0]                        i_axi_rresp,
    input logic                                                   i_axi_rlast,
    input logic                                                   i_axi_rvalid
);

  logic                                           drained;
  logic                                           fetch_ready;
  logic            [   NUM_SLOTS-1:0]             nbr_complete;
  logic            [   NUM_SLOTS-1:0][STEP_W-1:0] nbr_written;
  logic            [   NUM_SLOTS-1:0][STEP_W-1:0] nbr_error_bits;
  logic            [     NUM_REQ-1:0]             rd_ready;
  logic            [     NUM_REQ-1:0]             rdata_valid;
  nbr_word_t       [     NUM_REQ-1:0]             rdata;
  logic            [       LANES-1:0]             stream_bits;
  logic                                           ev_nbr_error;
  capture_status_t                                capture_status;
  logic            [    AXI_ID_W-1:0]             awid;
  logic            [  AXI_ADDR_W-1:0]             awaddr;
  logic            [             7:0]             awlen;
  logic            [             2:0]             awsize;
  logic            [             1:0]             awburst;
  logic                                           awlock;
  logic            [             3:0]             awcache;
  logic            [             2:0]             awprot;
  logic                                           awvalid;
  logic            [  AXI_DATA_W-1:0]             wdata;
  logic            [AXI_DATA_W/8-1:0]             wstrb;
  logic                                           wlast;
  logic                                           wvalid;
  logic                                           bready;
  logic            [    AXI_ID_W-1:0]             arid;
  logic            [  AXI_ADDR_W-1:0]             araddr;
  logic            [             7:0]             arlen;
  logic            [             2:0]             arsize;
  logic            [             1:0]             arburst;
  logic                                           arlock;
  logic            [             3:0]             arcache;
  logic            [             2:0]             arprot;
  logic                                           arvalid;
  logic                                           rready;

  sbr_axi u_axi (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_drain             (i_drain),
      .o_drained           (drained),
      .i_ctrl              (i_ctrl),
      .i_fetch_valid       (i_fetch_valid),
      .i_fetch_slot        (i_fetch_slot),
      .i_fetch_addr        (i_fetch_addr),
      .i_fetch_len         (i_fetch_len),
      .o_fetch_ready       (fetch_ready),
      .i_sector_start_valid(i_sector_start_valid),
      .i_sector_start      (i_sector_start),
      .o_nbr_complete      (nbr_complete),
      .o_nbr_written       (nbr_written),
      .o_nbr_error_bits    (nbr_error_bits),
      .i_rd_valid          (i_rd_valid),
      .i_rd_slot           (i_rd_slot),
      .i_rd_word           (i_rd_word),
      .o_rd_ready          (rd_ready),
      .o_rdata_valid       (rdata_valid),
      .o_rdata             (rdata),
      .i_rdata_pop         (i_rdata_pop),
      .i_stream_start      (i_stream_start),
      .i_stream_slot       (i_stream_slot),
      .i_stream_step       (i_stream_step),
      .o_stream_bits       (stream_bits),
      .o_ev_nbr_error      (ev_nbr_error),
      .i_capture_cfg       (i_capture_cfg),
      .o_capture_status    (capture_status),
      .i_seq               (i_seq),
      .i_adc_sample        (i_adc_sample),
      .i_fe_sample         (i_fe_sample),
      .i_eq_sample         (i_eq_sample),
      .o_axi_awid          (awid),
      .o_axi_awaddr        (awaddr),
      .o_axi_awlen         (awlen),
      .o_axi_awsize        (awsize),
      .o_axi_awburst       (awburst),
      .o_axi_awlock        (awlock),
      .o_axi_awcache       (awcache),
      .o_axi_awprot        (awprot),
      .o_axi_awvalid       (awvalid),
      .i_axi_awready       (i_axi_awready),
      .o_axi_wdata         (wdata),
      .o_axi_wstrb         (wstrb),
      .o_axi_wlast         (wlast),
      .o_axi_wvalid        (wvalid),
      .i_axi_wready        (i_axi_wready),
      .i_axi_bid           (i_axi_bid),
      .i_axi_bresp         (i_axi_bresp),
      .i_axi_bvalid        (i_axi_bvalid),
      .o_axi_bready        (bready),
      .o_axi_arid          (arid),
      .o_axi_araddr        (araddr),
      .o_axi_arlen         (arlen),
      .o_axi_arsize        (arsize),
      .o_axi_arburst       (arburst),
      .o_axi_arlock        (arlock),
      .o_axi_arcache       (arcache),
      .o_axi_arprot        (arprot),
      .o_axi_arvalid       (arvalid),
      .i_axi_arready       (i_axi_arready),
      .i_axi_rid           (i_axi_rid),
      .i_axi_rdata         (i_axi_rdata),
      .i_axi_rresp         (i_axi_rresp),
      .i_axi_rlast         (i_axi_rlast),
      .i_axi_rvalid        (i_axi_rvalid),
      .o_axi_rready        (rready)
  );

  sbr_axi_bus_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_drain      (i_drain),
      .i_drained    (drained),
      .i_cache      (i_ctrl.axi_cache),
      .i_prot       (i_ctrl.axi_prot),
      .i_outstanding(i_ctrl.nbr_outstanding),
      .i_awid       (awid),
      .i_awaddr     (awaddr),
      .i_awlen      (awlen),
      .i_awsize     (awsize),
      .i_awburst    (awburst),
      .i_awlock     (awlock),
      .i_awcache    (awcache),
      .i_awprot     (awprot),
      .i_awvalid    (awvalid),
      .i_awready    (i_axi_awready),
      .i_wdata      (wdata),
      .i_wstrb      (wstrb),
      .i_wlast      (wlast),
      .i_wvalid     (wvalid),
      .i_wready     (i_axi_wready),
      .i_bid        (i_axi_bid),
      .i_bresp      (i_axi_bresp),
      .i_bvalid     (i_axi_bvalid),
      .i_bready     (bready),
      .i_arid       (arid),
      .i_araddr     (araddr),
      .i_arlen      (arlen),
      .i_arsize     (arsize),
      .i_arburst    (arburst),
      .i_arlock     (arlock),
      .i_arcache    (arcache),
      .i_arprot     (arprot),
      .i_arvalid    (arvalid),
      .i_arready    (i_axi_arready),
      .i_rid        (i_axi_rid),
      .i_rdata      (i_axi_rdata),
      .i_rresp      (i_axi_rresp),
      .i_rlast      (i_axi_rlast),
      .i_rvalid     (i_axi_rvalid),
      .i_rready     (rready)
  );

  // Fetch lengths as the register block takes them from a command, whole
  // 16-bit words up to the longest sector. Address bits 3:0 stay free,
  // because the unit ignores them.
  always_comb begin
    assume (i_fetch_len[3:0] == '0 && 32'(i_fetch_len) <= MAX_DATA_STEPS);
  end

  // Soft-reset sequence of the register block
  // The drain holds until the clear, which comes only after drained was seen
  // and lasts one cycle. Both are low after a reset.
  logic past_rst_n_r;
  logic past_drain_r;
  logic past_clear_r;
  logic past_drained_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r   <= i_rst_n;
    past_drain_r   <= i_drain;
    past_clear_r   <= i_clear;
    past_drained_r <= drained;
  end

  always_comb begin
    if (!past_rst_n_r) assume (!i_drain && !i_clear);
    if (i_clear) assume (i_drain && past_drain_r && past_drained_r);
    if (past_rst_n_r && past_drain_r && !past_clear_r) assume (i_drain);
    if (past_clear_r) assume (!i_drain && !i_clear);
  end

endmodule
