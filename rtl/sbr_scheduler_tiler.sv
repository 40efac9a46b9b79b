// Window generator for one slot and one window kind
module sbr_scheduler_tiler
  import sbr_pkg::*;
#(
    parameter bit UPPER   = 1'b0,
    parameter int COUNT_W = 10
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_start,
    input  logic               i_enable,
    input  logic [ STEP_W-1:0] i_data_len,
    input  logic               i_abort_known,
    input  logic [ STEP_W-1:0] i_end_step,
    input  logic               i_issue,
    output logic               o_pending,
    output logic               o_all_issued,
    output logic [COUNT_W-1:0] o_issued,
    output logic [ STEP_W-1:0] o_first_step,
    output logic [ STEP_W-1:0] o_core_first,
    output logic [ STEP_W-1:0] o_core_last,
    output logic [ STEP_W-1:0] o_last_step,
    output logic               o_last_window
);

  logic [ STEP_W-1:0] core_first_r;
  logic [COUNT_W-1:0] issued_r;
  logic [COUNT_W-1:0] issued_next_r;
  logic               done_r;
  logic [ STEP_W-1:0] core_len;
  logic [ STEP_W-1:0] data_end;
  logic [ STEP_W-1:0] next_first;
  logic               last_window;
  logic               stopped;

  // The first upper core is longer, which puts later upper cores 48 steps
  // behind the lower ones.
  assign core_len = (UPPER && issued_r == '0) ? STEP_W'(WIN_CORE + UPPER_OFFSET) :
      STEP_W'(WIN_CORE);
  assign data_end = STEP_W'(STEP_BIAS) + i_data_len;
  assign next_first = core_first_r + core_len;
  assign last_window = next_first >= data_end;
  assign stopped = i_abort_known && core_first_r >= i_end_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      core_first_r <= STEP_W'(STEP_BIAS);
      issued_r     <= '0;
      done_r       <= 1'b1;
    end else if (i_start) begin
      core_first_r <= STEP_W'(STEP_BIAS);
      issued_r     <= '0;
      done_r       <= !i_enable || i_data_len == '0;
    end else if (i_issue) begin
      issued_r <= issued_next_r;
      if (last_window) done_r <= 1'b1;
      else core_first_r <= next_first;
    end
  end

  // The count's successor is taken from the count every cycle and not under
  // i_issue, which comes late from the issue pick. Mapped alone, the tiler had
  // the increment's carry chain start at i_issue. The successor is one cycle
  // stale after an issue, when the issue stage never picks the same generator.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) issued_next_r <= COUNT_W'(1);
    else issued_next_r <= issued_r + 1'b1;
  end

  assign o_pending     = !done_r && !stopped;
  assign o_all_issued  = done_r || stopped;
  assign o_issued      = issued_r;
  assign o_core_first  = core_first_r;
  assign o_core_last   = last_window ? data_end - 1'b1 : next_first - 1'b1;
  assign o_first_step  = core_first_r - STEP_W'(WIN_WARM);
  assign o_last_step   = o_core_last + STEP_W'(WIN_WARM);
  assign o_last_window = last_window;

`ifndef SYNTHESIS
  // Checks
  a_issue_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_issue |-> o_pending)
  else $error("sbr_scheduler_tiler: window issued with none pending");

  a_next_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_issue |-> issued_next_r == issued_r + 1'b1)
  else $error("sbr_scheduler_tiler: count successor out of step");

  a_issue_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_issue |=> !i_issue)
  else $error("sbr_scheduler_tiler: issued in two cycles running");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> !i_issue)
  else $error("sbr_scheduler_tiler: pass starts while a window is issued");

  a_window_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_issue && !last_window |=> core_first_r == $past(
      o_core_last
  ) + 1'b1)
  else $error("sbr_scheduler_tiler: next window does not follow the one issued");

  a_last_window_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_issue && last_window |=> !o_pending)
  else $error("sbr_scheduler_tiler: window pending after the last one was issued");
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n && !i_clear) begin
      assert (!i_issue || o_pending);
      assert (!(i_start && i_issue));
      assert (!i_issue || issued_next_r == issued_r + 1'b1);
    end
  end
`endif

endmodule
