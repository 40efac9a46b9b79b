// Small flop FIFO with a registered head
module sbr_sample_buffer_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic             o_full
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [  DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [  PTR_W-1:0]            head_r;
  logic [  PTR_W-1:0]            tail_r;
  logic [COUNT_W-1:0]            count_r;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) tail_r <= next_ptr(tail_r);
      if (i_pop) head_r <= next_ptr(head_r);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Storage needs no reset, a slot is only read after it was pushed
  always_ff @(posedge i_clk) begin
    if (i_push) entry_r[tail_r] <= i_data;
  end

  assign o_valid = count_r != '0;
  assign o_data  = entry_r[head_r];
  assign o_full  = 32'(count_r) == DEPTH;

`ifndef SYNTHESIS
  // Checks
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_push |-> !o_full || i_pop)
  else $error("sbr_sample_buffer_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> o_valid)
  else $error("sbr_sample_buffer_fifo: pop of an empty FIFO");
`endif

endmodule
