// Protocol rules on every port of the block
module tb_checks
  import sbr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [  APB_ADDR_W-1:0] i_paddr,
    input logic                    i_psel,
    input logic                    i_penable,
    input logic                    i_pwrite,
    input logic [  APB_DATA_W-1:0] i_pwdata,
    input logic [APB_DATA_W/8-1:0] i_pstrb,
    input logic                    i_pready,
    input logic                    i_llr_tvalid,
    input logic                    i_llr_tready,
    input logic [    STREAM_W-1:0] i_llr_tdata,
    input logic                    i_llr_tlast,
    input logic [  LLR_USER_W-1:0] i_llr_tuser,
    input logic                    i_apr_tvalid,
    input logic                    i_apr_tready,
    input logic [    STREAM_W-1:0] i_apr_tdata,
    input logic                    i_apr_tlast,
    input logic [  APR_USER_W-1:0] i_apr_tuser,
    input logic [    AXI_ID_W-1:0] i_awid,
    input logic [  AXI_ADDR_W-1:0] i_awaddr,
    input logic [             7:0] i_awlen,
    input logic [             2:0] i_awsize,
    input logic [             1:0] i_awburst,
    input logic                    i_awvalid,
    input logic                    i_awready,
    input logic [  AXI_DATA_W-1:0] i_wdata,
    input logic [AXI_DATA_W/8-1:0] i_wstrb,
    input logic                    i_wlast,
    input logic                    i_wvalid,
    input logic                    i_wready,
    input logic                    i_bvalid,
    input logic                    i_bready,
    input logic [    AXI_ID_W-1:0] i_arid,
    input logic [  AXI_ADDR_W-1:0] i_araddr,
    input logic [             7:0] i_arlen,
    input logic [             2:0] i_arsize,
    input logic [             1:0] i_arburst,
    input logic                    i_arvalid,
    input logic                    i_arready,
    input logic                    i_rvalid,
    input logic                    i_rready
);

  // The first edge of a reset loads the flops, so the reset rules start one
  // edge after the simulation does. In a reset in mid-traffic the stream and
  // AXI rules hold from the first cycle with i_rst_n low, which a ready or
  // valid straight from a flop can only meet if it is gated with i_rst_n.
  logic started = 1'b0;
  always @(posedge i_clk) started <= 1'b1;

  // No port accepts or offers a transfer in reset. PREADY is low from the
  // first edge with i_rst_n low through the cycle after the last one, so a
  // transfer whose PREADY cycle is the first cycle of a reset completes.
  a_reset_apb_pready :
  assert property (@(posedge i_clk) started && !$past(i_rst_n) |-> !i_pready);
  a_reset_llr_tvalid :
  assert property (@(posedge i_clk) started && !i_rst_n |-> !i_llr_tvalid);
  a_reset_apr_tready :
  assert property (@(posedge i_clk) started && !i_rst_n |-> !i_apr_tready);
  a_reset_axi_arvalid :
  assert property (@(posedge i_clk) started && !i_rst_n |-> !i_arvalid);
  a_reset_axi_awvalid :
  assert property (@(posedge i_clk) started && !i_rst_n |-> !i_awvalid);
  a_reset_axi_wvalid :
  assert property (@(posedge i_clk) started && !i_rst_n |-> !i_wvalid);
  a_reset_axi_rready :
  assert property (@(posedge i_clk) started && !i_rst_n |-> !i_rready);
  a_reset_axi_bready :
  assert property (@(posedge i_clk) started && !i_rst_n |-> !i_bready);

  // APB completer
  a_apb_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pready |-> i_psel && i_penable);

  // LLR stream: a beat once offered stays, unchanged, until taken
  a_llr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_tvalid && !i_llr_tready |=> i_llr_tvalid);
  a_llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_tvalid && !i_llr_tready |=>
      $stable(
      i_llr_tdata
  ) && $stable(
      i_llr_tlast
  ) && $stable(
      i_llr_tuser
  ));

  // LLRs stay in -127 to 127 and a beat starts on a 16-step boundary
  llr_user_t llr_user;
  assign llr_user = llr_user_t'(i_llr_tuser);

  function automatic bit llr_in_range(logic [STREAM_W-1:0] data);
    for (int i = 0; i < BEAT_LLRS; i++) if (data[LLR_W*i+:LLR_W] == 8'h80) return 1'b0;
    return 1'b1;
  endfunction

  a_llr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_tvalid |-> llr_in_range(
      i_llr_tdata
  ));
  a_llr_step_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_tvalid |-> llr_user.step[3:0] == 4'd0);

  // A-priori stream, as driven by the testbench
  a_apr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apr_tvalid && !i_apr_tready |=> i_apr_tvalid &&
      $stable(
      i_apr_tdata
  ) && $stable(
      i_apr_tlast
  ) && $stable(
      i_apr_tuser
  ));

  // AXI manager channels
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid && !i_arready |=> i_arvalid && $stable(
      i_arid
  ) && $stable(
      i_araddr
  ) && $stable(
      i_arlen
  ) && $stable(
      i_arsize
  ) && $stable(
      i_arburst
  ));
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid && !i_awready |=> i_awvalid && $stable(
      i_awid
  ) && $stable(
      i_awaddr
  ) && $stable(
      i_awlen
  ) && $stable(
      i_awsize
  ) && $stable(
      i_awburst
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && !i_wready |=> i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ) && $stable(
      i_wlast
  ));
  a_ar_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid |-> i_arburst == AXI_BURST_INCR && i_arsize == 3'd4);
  a_aw_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid |-> i_awburst == AXI_BURST_INCR && i_awsize == 3'd4);
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid |-> ({1'b0, i_araddr[11:0]} + {i_arlen, 4'hf}) < 13'h1000);
  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid |-> ({1'b0, i_awaddr[11:0]} + {i_awlen, 4'hf}) < 13'h1000);

endmodule
