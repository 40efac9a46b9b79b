// Synchronous first-word-fall-through FIFO in flops
module sbr_fifo #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 8,
    parameter int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_full,
    output logic               o_empty,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] wptr_r;
  logic [PTR_W-1:0] rptr_r;
  logic [LEVEL_W-1:0] level_r;
  logic push;
  logic pop;

  assign push = i_push && (!o_full || i_pop);
  assign pop  = i_pop && !o_empty;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      level_r <= '0;
    end else begin
      if (push) wptr_r <= next_ptr(wptr_r);
      if (pop) rptr_r <= next_ptr(rptr_r);
      if (push && !pop) level_r <= level_r + 1'b1;
      else if (pop && !push) level_r <= level_r - 1'b1;
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) mem[wptr_r] <= i_wdata;
  end

  assign o_rdata = mem[rptr_r];
  assign o_empty = level_r == '0;
  assign o_full  = level_r == FULL_LEVEL;
  assign o_level = level_r;

  // Checks
`ifndef SYNTHESIS
  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !(i_push && o_full && !i_pop))
  else $error("sbr_fifo: push while full");

  a_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !(i_pop && o_empty))
  else $error("sbr_fifo: pop while empty");

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= FULL_LEVEL);
`endif

endmodule
