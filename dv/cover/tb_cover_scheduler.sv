// Cover points of the scheduler: global iterations and retries
module tb_cover_scheduler (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_issue,
    input logic [1:0] i_issue_pass,
    input logic       i_retry_valid,
    input logic       i_retry_ready,
    input logic       i_retry_release,
    input logic       i_ev_retry_reject
);

  localparam logic [1:0] PASS_ITER = 2'd1;
  localparam logic [1:0] PASS_RETRY = 2'd2;

  c_iteration_pass :
  cover property (@(posedge i_clk) i_rst_n && i_issue && i_issue_pass == PASS_ITER);
  c_retry_pass :
  cover property (@(posedge i_clk) i_rst_n && i_issue && i_issue_pass == PASS_RETRY);
  c_retry_command :
  cover property (@(posedge i_clk) i_rst_n && i_retry_valid && i_retry_ready && !i_retry_release);
  c_retry_release :
  cover property (@(posedge i_clk) i_rst_n && i_retry_valid && i_retry_ready && i_retry_release);
  c_retry_reject :
  cover property (@(posedge i_clk) i_rst_n && i_ev_retry_reject);

endmodule
