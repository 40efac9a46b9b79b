// Cover points of the two resets while sectors are in flight
module tb_cover_top #(
    parameter int LANES    = 10,
    parameter int CONTEXTS = 2
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_drain,
    input logic                           i_sector_active,
    input logic                           i_llr_tvalid,
    input logic                           i_capture_busy,
    input logic                           i_fetch_busy,
    input logic [LANES-1:0]               i_issue_valid,
    input logic                           i_issue_ctx,
    input logic [LANES-1:0][CONTEXTS-1:0] i_ctx_done
);

  // Engine contexts between issue and done. Their own reset is the block's,
  // so a hardware reset is seen against the state of the cycle before.
  logic [LANES-1:0][CONTEXTS-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
          if (i_issue_valid[lane] && i_issue_ctx == (ctx == 1)) begin
            busy_r[lane][ctx] <= 1'b1;
          end else if (i_ctx_done[lane][ctx]) begin
            busy_r[lane][ctx] <= 1'b0;
          end
        end
      end
    end
  end

  // Traffic of the cycle before
  logic traffic;
  logic traffic_r;
  logic rst_n_r;
  logic drain_r;

  assign traffic = i_sector_active || i_llr_tvalid || i_capture_busy || i_fetch_busy || |busy_r;

  always_ff @(posedge i_clk) begin
    traffic_r <= i_rst_n && traffic;
    rst_n_r   <= i_rst_n;
    drain_r   <= i_rst_n && i_drain;
  end

  c_hard_reset_mid_traffic :
  cover property (@(posedge i_clk) !i_rst_n && rst_n_r && traffic_r);
  c_soft_reset_mid_traffic :
  cover property (@(posedge i_clk) i_rst_n && i_drain && !drain_r && traffic);

endmodule
