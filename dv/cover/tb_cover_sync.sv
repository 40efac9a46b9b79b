// Cover points of the sequencer: modes, mode changes, sector errors and aborts, late K
module tb_cover_sync (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_start_valid,
    input logic [1:0] i_start_mode,
    input logic       i_start_nbr_enable,
    input logic       i_start_nbr_in_time,
    input logic       i_end_valid,
    input logic       i_sync_fail,
    input logic       i_abort_lock,
    input logic       i_abort_servo,
    input logic       i_abort_overflow,
    input logic       i_abort_read_gate,
    input logic       i_ev_cmd_empty
);

  localparam logic [1:0] ONE = 2'd0;
  localparam logic [1:0] TWO = 2'd1;
  localparam logic [1:0] THREE = 2'd2;

  // Mode of the previous sector since the hardware reset
  logic       seen_r;
  logic [1:0] mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
      mode_r <= ONE;
    end else if (i_start_valid) begin
      seen_r <= 1'b1;
      mode_r <= i_start_mode;
    end
  end

  // Modes
  c_mode_one :
  cover property (@(posedge i_clk) i_rst_n && i_start_valid && i_start_mode == ONE);
  c_mode_two :
  cover property (@(posedge i_clk) i_rst_n && i_start_valid && i_start_mode == TWO);
  c_mode_three :
  cover property (@(posedge i_clk) i_rst_n && i_start_valid && i_start_mode == THREE);

  // Mode changes between consecutive sectors
  c_mode_change_one_to_two :
  cover property (@(posedge i_clk) i_rst_n && i_start_valid && seen_r && mode_r == ONE
      && i_start_mode == TWO);
  c_mode_change_two_to_one :
  cover property (@(posedge i_clk) i_rst_n && i_start_valid && seen_r && mode_r == TWO
      && i_start_mode == ONE);
  c_mode_change_to_three :
  cover property (@(posedge i_clk) i_rst_n && i_start_valid && seen_r && mode_r != THREE
      && i_start_mode == THREE);
  c_mode_change_from_three :
  cover property (@(posedge i_clk) i_rst_n && i_start_valid && seen_r && mode_r == THREE
      && i_start_mode != THREE);

  // Sector errors and aborts
  c_sync_fail :
  cover property (@(posedge i_clk) i_rst_n && i_end_valid && i_sync_fail);
  c_abort_lock :
  cover property (@(posedge i_clk) i_rst_n && i_end_valid && i_abort_lock);
  c_abort_servo :
  cover property (@(posedge i_clk) i_rst_n && i_end_valid && i_abort_servo);
  c_abort_overflow :
  cover property (@(posedge i_clk) i_rst_n && i_end_valid && i_abort_overflow);
  c_abort_read_gate :
  cover property (@(posedge i_clk) i_rst_n && i_end_valid && i_abort_read_gate);
  c_command_queue_empty :
  cover property (@(posedge i_clk) i_rst_n && i_ev_cmd_empty);

  // K not complete by sync
  c_k_late_at_sync :
  cover property (@(posedge i_clk) i_rst_n && i_start_valid && i_start_nbr_enable
      && !i_start_nbr_in_time);

endmodule
