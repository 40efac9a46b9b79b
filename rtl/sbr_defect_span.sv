// Erasure span of a programmable length over a word of step flags.
// Every flagged step marks itself and the LENGTH steps after it. The count of
// steps still to mark carries from word to word, so a span may run on for any
// number of words.
module sbr_defect_span
  import sbr_pkg::*;
#(
    parameter int LENGTH_W   = 9,
    parameter int MAX_LENGTH = 318
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic [   LANES-1:0] i_flag,
    input  logic [LENGTH_W-1:0] i_length,
    output logic [   LANES-1:0] o_span
);

  logic [LENGTH_W-1:0] remaining_r;
  logic [LENGTH_W-1:0] remaining_next;
  logic [LANES-1:0] span;

  localparam logic [LENGTH_W-1:0] WORD_STEPS_LEFT = LENGTH_W'(unsigned'(LANES));
  localparam logic [LENGTH_W:0] LAST_LANE = (LENGTH_W + 1)'(unsigned'(LANES - 1));

  always_comb begin
    logic [LENGTH_W:0] reach;
    reach          = '0;
    remaining_next = (remaining_r > WORD_STEPS_LEFT) ? remaining_r - WORD_STEPS_LEFT : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      span[lane] = (remaining_r > LENGTH_W'(unsigned'(lane)));
      for (int first = 0; first <= lane; first++) begin
        if (i_flag[first] &&
            ((LENGTH_W + 1)'(unsigned'(lane - first)) <= (LENGTH_W + 1)'(i_length))) begin
          span[lane] = 1'b1;
        end
      end
      if (i_flag[lane]) begin
        reach = (LENGTH_W + 1)'(i_length) + (LENGTH_W + 1)'(unsigned'(lane)) - LAST_LANE;
        if (!reach[LENGTH_W] && (reach[LENGTH_W-1:0] > remaining_next)) begin
          remaining_next = reach[LENGTH_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      remaining_r <= '0;
      o_span      <= '0;
    end else begin
      remaining_r <= remaining_next;
      o_span      <= span;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_length_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_length <= LENGTH_W'(unsigned'(MAX_LENGTH)));

  a_remaining_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   remaining_r <= LENGTH_W'(unsigned'(MAX_LENGTH)));
`endif

endmodule
