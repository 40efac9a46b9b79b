// Word fetcher of one context on one read port
module sbr_bmu_fetch
  import sbr_pkg::*;
  import sbr_bmu_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_start,
    input  logic              i_enable,
    input  logic [WORD_W-1:0] i_first_word,
    input  logic [WORD_W-1:0] i_last_word,
    output logic [WORD_W-1:0] o_word,
    input  logic              i_allowed,
    input  logic              i_skip,
    output logic              o_req_valid,
    input  logic              i_req_ready,
    input  logic              i_pop,
    output logic [WORD_W-1:0] o_next,
    output logic [WORD_W-1:0] o_stop,
    output logic              o_empty
);

  logic active_r;
  logic [WORD_W-1:0] word_r;
  logic [WORD_W-1:0] last_r;
  logic [WORD_W-1:0] stop_r;
  logic [CREDIT_W-1:0] outstanding_r;
  logic presented_r;
  logic request;
  logic skip;

  // A request once presented stays up until it is taken, even if an abort
  // arrives meanwhile, because the word it names is already written.
  assign skip = active_r && i_skip && !presented_r;
  assign o_req_valid = active_r && outstanding_r < unsigned'(CREDIT_W'(FETCH_CREDITS))
      && (presented_r || (!i_skip && i_allowed));
  assign request = o_req_valid && i_req_ready;

  // Words below o_next are requested or skipped, words from o_stop on are skipped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r      <= 1'b0;
      word_r        <= '0;
      last_r        <= '0;
      stop_r        <= '0;
      outstanding_r <= '0;
      presented_r   <= 1'b0;
    end else begin
      presented_r <= o_req_valid && !i_req_ready;
      if (i_start) begin
        active_r <= i_enable;
        word_r   <= i_first_word;
        last_r   <= i_last_word;
        stop_r   <= i_last_word + 1'b1;
      end else if (skip) begin
        active_r <= 1'b0;
        stop_r   <= word_r;
        word_r   <= last_r + 1'b1;
      end else if (request) begin
        active_r <= word_r != last_r;
        word_r   <= word_r + 1'b1;
      end
      outstanding_r <= outstanding_r + CREDIT_W'(request) - CREDIT_W'(i_pop);
    end
  end

  assign o_word  = word_r;
  assign o_next  = active_r ? word_r : last_r + 1'b1;
  assign o_stop  = stop_r;
  assign o_empty = outstanding_r == '0;

`ifndef SYNTHESIS
  // Checks
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      word_r
  ))
  else $error("fetch request withdrawn before it was accepted");

  a_pop_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> outstanding_r != '0)
  else $error("pop without an outstanding word");

  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> outstanding_r == '0)
  else $error("window started with words of the last one outstanding");
`endif

endmodule
