// APB4 requester driven by the test script
module tb_apb_host
  import sbr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic [  APB_ADDR_W-1:0] o_paddr,
    output logic                    o_psel,
    output logic                    o_penable,
    output logic                    o_pwrite,
    output logic [  APB_DATA_W-1:0] o_pwdata,
    output logic [APB_DATA_W/8-1:0] o_pstrb,
    output logic [             2:0] o_pprot,
    input  logic [  APB_DATA_W-1:0] i_prdata,
    input  logic                    i_pready,
    input  logic                    i_pslverr
);

  localparam int MAX_WAIT = 64;

  // Idle cycles between transfers, 0 for back-to-back setup phases
  int gap = 0;
  int transfers = 0;

  initial begin
    o_paddr   = '0;
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // Called just after a rising edge, returns just after the edge that
  // completes the transfer. The setup phase is the cycle of the call.
  // Inputs are sampled at the falling edge, where they have settled.
  // The host shares the block's reset, so a transfer still waiting for
  // PREADY when a reset takes hold is dropped at that edge.
  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] data, input logic [APB_DATA_W/8-1:0] strb,
                         output logic [APB_DATA_W-1:0] rdata, output bit slverr,
                         output bit timeout, output bit dropped);
    int waited = 0;
    bit done = 1'b0;
    int ending;

    transfers++;
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_paddr   <= addr;
    o_pwrite  <= write;
    o_pwdata  <= write ? data : '0;
    o_pstrb   <= write ? strb : '0;
    o_pprot   <= 3'b010;
    @(posedge i_clk);

    o_penable <= 1'b1;
    timeout = 1'b0;
    dropped = 1'b0;
    rdata   = '0;
    slverr  = 1'b0;
    while (!done) begin
      @(negedge i_clk);
      if (i_pready) begin
        rdata  = i_prdata;
        slverr = i_pslverr;
        done   = 1'b1;
      end else if (!i_rst_n) begin
        dropped = 1'b1;
        done    = 1'b1;
      end else if (waited == MAX_WAIT) begin
        timeout = 1'b1;
        done    = 1'b1;
      end
      waited++;
      @(posedge i_clk);
    end

    // Idle values wait for the falling edge and are skipped if the next
    // transfer has started. Driving PSEL low here loses to the next setup
    // phase's PSEL in the same time step in the top-level build. A dropped
    // transfer ends the same way, without the gap, because the reset holds
    // the host.
    o_penable <= 1'b0;
    ending = transfers;
    fork
      idle_after(ending);
    join_none
    if (!dropped) repeat (gap) @(posedge i_clk);
  endtask

  task automatic idle_after(int transfer);
    @(negedge i_clk);
    if (transfers == transfer) begin
      o_psel   <= 1'b0;
      o_pwrite <= 1'b0;
      o_pstrb  <= '0;
    end
  endtask

  // Drop an access without completing it, for a reset in mid-transfer
  task automatic abandon();
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
  endtask

endmodule
