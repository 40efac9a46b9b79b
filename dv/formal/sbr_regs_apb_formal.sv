// Proof harness for the APB4 register port
module sbr_regs_apb_formal
  import sbr_pkg::*;
  import sbr_capture_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic            [  APB_ADDR_W-1:0] i_paddr,
    input logic                               i_psel,
    input logic                               i_penable,
    input logic                               i_pwrite,
    input logic            [  APB_DATA_W-1:0] i_pwdata,
    input logic            [APB_DATA_W/8-1:0] i_pstrb,
    input logic            [             2:0] i_pprot,
    input logic            [   NUM_DRAIN-1:0] i_drained,
    input capture_status_t                    i_capture_status,
    input logic                               i_slot_free_valid,
    input logic            [      SLOT_W-1:0] i_slot_free,
    input logic                               i_cmd_pop,
    input logic                               i_fetch_ready,
    input logic                               i_retry_ready,
    input logic                               i_status_valid,
    input status_t                            i_status,
    input logic            [  NUM_EVENTS-1:0] i_events,
    input logic            [ NUM_READERS-1:0] i_reader_failed,
    input logic                               i_copy_rst_n,
    input logic            [  APB_ADDR_W-1:0] i_copy_paddr,
    input logic                               i_copy_psel,
    input logic                               i_copy_penable,
    input logic                               i_copy_pwrite,
    input logic            [  APB_DATA_W-1:0] i_copy_pwdata,
    input logic            [APB_DATA_W/8-1:0] i_copy_pstrb,
    input logic            [             2:0] i_copy_pprot,
    input logic            [   NUM_DRAIN-1:0] i_copy_drained,
    input capture_status_t                    i_copy_capture_status,
    input logic                               i_copy_slot_free_valid,
    input logic            [      SLOT_W-1:0] i_copy_slot_free,
    input logic                               i_copy_cmd_pop,
    input logic                               i_copy_fetch_ready,
    input logic                               i_copy_retry_ready,
    input logic                               i_copy_status_valid,
    input status_t                            i_copy_status,
    input logic            [  NUM_EVENTS-1:0] i_copy_events,
    input logic            [ NUM_READERS-1:0] i_copy_reader_failed
);

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  ctrl_t ctrl;
  logic drain;
  logic clear;
  capture_cfg_t capture_cfg;
  logic slot_take;
  logic cmd_valid;
  cmd_t cmd;
  zone_cfg_t cmd_zone;
  logic [SLOT_W-1:0] cmd_slot;
  logic fetch_valid;
  logic [SLOT_W-1:0] fetch_slot;
  logic [AXI_ADDR_W-1:0] fetch_addr;
  logic [STEP_W-1:0] fetch_len;
  logic retry_valid;
  retry_t retry;
  logic status_ready;
  logic irq;

  sbr_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_paddr          (i_paddr),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_ctrl           (ctrl),
      .o_drain          (drain),
      .i_drained        (i_drained),
      .o_clear          (clear),
      .o_capture_cfg    (capture_cfg),
      .i_capture_status (i_capture_status),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .o_slot_take      (slot_take),
      .o_cmd_valid      (cmd_valid),
      .o_cmd            (cmd),
      .o_cmd_zone       (cmd_zone),
      .o_cmd_slot       (cmd_slot),
      .i_cmd_pop        (i_cmd_pop),
      .o_fetch_valid    (fetch_valid),
      .o_fetch_slot     (fetch_slot),
      .o_fetch_addr     (fetch_addr),
      .o_fetch_len      (fetch_len),
      .i_fetch_ready    (i_fetch_ready),
      .o_retry_valid    (retry_valid),
      .o_retry          (retry),
      .i_retry_ready    (i_retry_ready),
      .i_status_valid   (i_status_valid),
      .i_status         (i_status),
      .o_status_ready   (status_ready),
      .i_events         (i_events),
      .i_reader_failed  (i_reader_failed),
      .o_irq            (irq)
  );

  sbr_regs_apb_check u_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_paddr  (i_paddr),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

`ifdef SBR_APB_READ_DEFINED
  // Second copy on the same inputs
  // Its registers start from their own free values, so after a reset the two
  // copies can only disagree on a value that depends on state left unset. The
  // copy's inputs are separate ports held equal by assumption, because with
  // shared inputs Yosys merges the two copies into one.

  always_comb begin
    assume (i_copy_rst_n == i_rst_n);
    assume (i_copy_paddr == i_paddr);
    assume (i_copy_psel == i_psel);
    assume (i_copy_penable == i_penable);
    assume (i_copy_pwrite == i_pwrite);
    assume (i_copy_pwdata == i_pwdata);
    assume (i_copy_pstrb == i_pstrb);
    assume (i_copy_pprot == i_pprot);
    assume (i_copy_drained == i_drained);
    assume (i_copy_capture_status == i_capture_status);
    assume (i_copy_slot_free_valid == i_slot_free_valid);
    assume (i_copy_slot_free == i_slot_free);
    assume (i_copy_cmd_pop == i_cmd_pop);
    assume (i_copy_fetch_ready == i_fetch_ready);
    assume (i_copy_retry_ready == i_retry_ready);
    assume (i_copy_status_valid == i_status_valid);
    assume (i_copy_status == i_status);
    assume (i_copy_events == i_events);
    assume (i_copy_reader_failed == i_reader_failed);
  end

  logic [APB_DATA_W-1:0] prdata_copy;
  logic pready_copy;
  logic pslverr_copy;
  ctrl_t ctrl_copy;
  logic drain_copy;
  logic clear_copy;
  capture_cfg_t capture_cfg_copy;
  logic slot_take_copy;
  logic cmd_valid_copy;
  cmd_t cmd_copy;
  zone_cfg_t cmd_zone_copy;
  logic [SLOT_W-1:0] cmd_slot_copy;
  logic fetch_valid_copy;
  logic [SLOT_W-1:0] fetch_slot_copy;
  logic [AXI_ADDR_W-1:0] fetch_addr_copy;
  logic [STEP_W-1:0] fetch_len_copy;
  logic retry_valid_copy;
  retry_t retry_copy;
  logic status_ready_copy;
  logic irq_copy;

  sbr_regs u_copy (
      .i_clk            (i_clk),
      .i_rst_n          (i_copy_rst_n),
      .i_paddr          (i_copy_paddr),
      .i_psel           (i_copy_psel),
      .i_penable        (i_copy_penable),
      .i_pwrite         (i_copy_pwrite),
      .i_pwdata         (i_copy_pwdata),
      .i_pstrb          (i_copy_pstrb),
      .i_pprot          (i_copy_pprot),
      .o_prdata         (prdata_copy),
      .o_pready         (pready_copy),
      .o_pslverr        (pslverr_copy),
      .o_ctrl           (ctrl_copy),
      .o_drain          (drain_copy),
      .i_drained        (i_copy_drained),
      .o_clear          (clear_copy),
      .o_capture_cfg    (capture_cfg_copy),
      .i_capture_status (i_copy_capture_status),
      .i_slot_free_valid(i_copy_slot_free_valid),
      .i_slot_free      (i_copy_slot_free),
      .o_slot_take      (slot_take_copy),
      .o_cmd_valid      (cmd_valid_copy),
      .o_cmd            (cmd_copy),
      .o_cmd_zone       (cmd_zone_copy),
      .o_cmd_slot       (cmd_slot_copy),
      .i_cmd_pop        (i_copy_cmd_pop),
      .o_fetch_valid    (fetch_valid_copy),
      .o_fetch_slot     (fetch_slot_copy),
      .o_fetch_addr     (fetch_addr_copy),
      .o_fetch_len      (fetch_len_copy),
      .i_fetch_ready    (i_copy_fetch_ready),
      .o_retry_valid    (retry_valid_copy),
      .o_retry          (retry_copy),
      .i_retry_ready    (i_copy_retry_ready),
      .i_status_valid   (i_copy_status_valid),
      .i_status         (i_copy_status),
      .o_status_ready   (status_ready_copy),
      .i_events         (i_copy_events),
      .i_reader_failed  (i_copy_reader_failed),
      .o_irq            (irq_copy)
  );

  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // The zone table is a RAM that keeps what it held, so its words are left out
  logic zone;

  assign zone = i_paddr >= 16'h2000 && i_paddr <= 16'h3FFF;

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      assert (pready == pready_copy && pslverr == pslverr_copy);
      if (i_psel && i_penable && pready && !i_pwrite && !zone) assert (prdata == prdata_copy);
    end
  end
`endif

endmodule
