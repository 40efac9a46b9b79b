// First-word-fall-through FIFO with its storage in a two-port RAM
//
// Words are written to the RAM and read ahead into a three-entry output queue
// in flops, so a pop every cycle is served at full rate despite the RAM's read
// latency. A read is decided a cycle before the RAM does it, so the RAM's pins
// come from flops, and the extra queue entry covers the pop that the decision
// cannot see. The level counts every word held, in the RAM, in flight or queued.
module sbr_capture_fifo #(
    parameter int WIDTH   = 128,
    parameter int DEPTH   = 64,
    parameter int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic               o_full,
    output logic               o_full_nxt,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int OUT_DEPTH = 3;
  // One level bit more than three entries need, so the queue's own range
  // check is not a constant comparison
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1) + 1;
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);
  localparam logic [LEVEL_W-1:0] OUT_ROOM = LEVEL_W'(OUT_DEPTH - 1);

  logic [ADDR_W-1:0] write_addr_r;
  logic [ADDR_W-1:0] read_addr_r;
  logic [LEVEL_W-1:0] stored_r;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic read_enable_r;
  logic read_pending_r;
  logic read_issue;
  logic [WIDTH-1:0] ram_rdata;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic out_full;
  logic out_empty;

  // Read ahead
  // A read decided now is at the RAM in the next cycle and enters the output
  // queue in the cycle after. It needs room there even if no word is popped
  // in between. A word pushed now is written by then, so it can be read.
  assign read_issue = (stored_r != '0 || i_push) &&
      (LEVEL_W'(out_level) + LEVEL_W'(read_pending_r) + LEVEL_W'(read_enable_r)
       <= OUT_ROOM + LEVEL_W'(i_pop));

  assign level_nxt = level_r + LEVEL_W'(i_push) - LEVEL_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      write_addr_r   <= '0;
      read_addr_r    <= '0;
      stored_r       <= '0;
      level_r        <= '0;
      read_enable_r  <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      if (i_push) write_addr_r <= write_addr_r + 1'b1;
      if (read_enable_r) read_addr_r <= read_addr_r + 1'b1;
      stored_r       <= stored_r + LEVEL_W'(i_push) - LEVEL_W'(read_issue);
      level_r        <= level_nxt;
      read_enable_r  <= read_issue;
      read_pending_r <= read_enable_r;
    end
  end

  sbr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(write_addr_r),
      .i_wdata(i_wdata),
      .i_re   (read_enable_r),
      .i_raddr(read_addr_r),
      .o_rdata(ram_rdata)
  );

  sbr_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (OUT_DEPTH),
      .LEVEL_W(OUT_LEVEL_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (read_pending_r),
      .i_wdata(ram_rdata),
      .i_pop  (i_pop),
      .o_rdata(o_rdata),
      .o_full (out_full),
      .o_empty(out_empty),
      .o_level(out_level)
  );

  assign o_empty    = out_empty;
  assign o_full     = level_r == FULL_LEVEL;
  assign o_full_nxt = level_nxt == FULL_LEVEL;
  assign o_level    = level_r;

  // Checks
`ifndef SYNTHESIS
  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_push |-> !o_full)
  else $error("sbr_capture_fifo: push while full");

  a_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> !o_empty)
  else $error("sbr_capture_fifo: pop while empty");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   read_pending_r |-> !out_full || i_pop);

  a_level_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   level_r == stored_r + LEVEL_W'(read_enable_r) + LEVEL_W'(read_pending_r)
                   + LEVEL_W'(out_level));

  // The RAM holds exactly the words between the pointers, so no read is lost
  // or repeated
  logic [ADDR_W-1:0] ram_words;
  assign ram_words = ADDR_W'(stored_r + LEVEL_W'(read_enable_r));

  a_ram_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   ADDR_W'(write_addr_r - read_addr_r) == ram_words);
`endif

endmodule
