// Zero-phase start: preamble phase measurement and the phase jump.
// Eight front-end words are folded into one (C, S) pair that points at the 2T
// preamble's phase, a quadrant fold and eight CORDIC steps turn it into an
// angle, and the jump that puts the samples at the pattern's symmetric phase
// comes out as a signed phase-code step.
module sbr_timing_zps
  import sbr_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_clear,
    input  logic                                        i_trigger,
    input  logic                                        i_abort,
    input  logic [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] i_fe_sample,
    input  logic                                        i_fe_valid,
    output logic                                        o_busy,
    output logic                                        o_jump_valid,
    output logic [    PHASE_W-1:0]                      o_jump
);

  localparam int MEASURE_WORDS = 8;
  localparam int SUM_W = 16;
  localparam int LANE_SUM_W = FE_W + 2;
  localparam int CORDIC_W = 18;
  localparam int ANGLE_W = 12;
  localparam int STEPS = 8;
  localparam int ANGLE_ROUND = 4;
  localparam logic [ANGLE_W-1:0] ATAN_TABLE[STEPS] = '{
      12'd512,
      12'd302,
      12'd160,
      12'd81,
      12'd41,
      12'd20,
      12'd10,
      12'd5
  };
  localparam logic [3:0] LAST_WORD = 4'(MEASURE_WORDS - 1);
  localparam logic [3:0] ALL_WORDS = 4'(MEASURE_WORDS);
  localparam logic signed [SUM_W-1:0] ZERO_SUM = '0;
  localparam logic [PHASE_W-1:0] TARGET_PHASE = PHASE_W'(1 << (PHASE_W - 1));

  // Measurement over eight valid words
  logic signed [     SUM_W-1:0] sin_sum_r;
  logic signed [     SUM_W-1:0] cos_sum_r;
  logic        [           3:0] count_r;
  logic                         measuring_r;
  logic                         measured_r;
  logic signed [LANE_SUM_W-1:0] lane_sum    [LANES];
  logic                         take;
  logic signed [     SUM_W-1:0] sin_word;
  logic signed [     SUM_W-1:0] cos_word;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sum[lane] = '0;
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        lane_sum[lane] += LANE_SUM_W'($signed(i_fe_sample[reader][lane]));
      end
    end
  end

  assign take     = i_fe_valid && (i_trigger || measuring_r);
  assign sin_word = SUM_W'(lane_sum[0] - lane_sum[2]);
  assign cos_word = SUM_W'(lane_sum[1] - lane_sum[3]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_abort) begin
      sin_sum_r   <= '0;
      cos_sum_r   <= '0;
      count_r     <= '0;
      measuring_r <= 1'b0;
      measured_r  <= 1'b0;
    end else begin
      measured_r <= 1'b0;
      if (i_trigger) begin
        sin_sum_r   <= i_fe_valid ? sin_word : ZERO_SUM;
        cos_sum_r   <= i_fe_valid ? cos_word : ZERO_SUM;
        count_r     <= i_fe_valid ? 4'd1 : 4'd0;
        measuring_r <= 1'b1;
      end else if (take) begin
        sin_sum_r <= sin_sum_r + sin_word;
        cos_sum_r <= cos_sum_r + cos_word;
        count_r   <= count_r + 4'd1;
        if (count_r == LAST_WORD) begin
          measuring_r <= 1'b0;
          measured_r  <= 1'b1;
        end
      end
    end
  end

  // Quadrant fold, keeping the angle modulo 90 degrees
  logic signed [CORDIC_W-1:0] x_r           [STEPS+1];
  logic signed [CORDIC_W-1:0] y_r           [STEPS+1];
  logic signed [ ANGLE_W-1:0] angle_r       [STEPS+1];
  logic        [     STEPS:0] stage_valid_r;
  logic signed [CORDIC_W-1:0] cos_wide;
  logic signed [CORDIC_W-1:0] sin_wide;

  assign cos_wide = CORDIC_W'(cos_sum_r);
  assign sin_wide = CORDIC_W'(sin_sum_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_abort || i_trigger) begin
      x_r[0]           <= '0;
      y_r[0]           <= '0;
      angle_r[0]       <= '0;
      stage_valid_r[0] <= 1'b0;
    end else begin
      stage_valid_r[0] <= measured_r;
      angle_r[0]       <= '0;
      if (cos_sum_r > 0 && sin_sum_r >= 0) begin
        x_r[0] <= cos_wide;
        y_r[0] <= sin_wide;
      end else if (cos_sum_r <= 0 && sin_sum_r > 0) begin
        x_r[0] <= sin_wide;
        y_r[0] <= -cos_wide;
      end else if (cos_sum_r < 0 && sin_sum_r <= 0) begin
        x_r[0] <= -cos_wide;
        y_r[0] <= -sin_wide;
      end else if (cos_sum_r >= 0 && sin_sum_r < 0) begin
        x_r[0] <= -sin_wide;
        y_r[0] <= cos_wide;
      end else begin
        x_r[0] <= '0;
        y_r[0] <= '0;
      end
    end
  end

  // CORDIC vectoring, one step a cycle
  for (genvar step = 0; step < STEPS; step++) begin : g_cordic
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear || i_abort || i_trigger) begin
        x_r[step+1]           <= '0;
        y_r[step+1]           <= '0;
        angle_r[step+1]       <= '0;
        stage_valid_r[step+1] <= 1'b0;
      end else begin
        stage_valid_r[step+1] <= stage_valid_r[step];
        if (y_r[step] >= 0) begin
          x_r[step+1]     <= x_r[step] + (y_r[step] >>> step);
          y_r[step+1]     <= y_r[step] - (x_r[step] >>> step);
          angle_r[step+1] <= angle_r[step] + $signed(ATAN_TABLE[step]);
        end else begin
          x_r[step+1]     <= x_r[step] - (y_r[step] >>> step);
          y_r[step+1]     <= y_r[step] + (x_r[step] >>> step);
          angle_r[step+1] <= angle_r[step] - $signed(ATAN_TABLE[step]);
        end
      end
    end
  end

  // Jump to the symmetric phase
  /* verilator lint_off UNUSEDSIGNAL */
  // The jump works modulo one bit, so only the low bits of the angle count.
  logic signed [ANGLE_W-1:0] theta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      jump_valid_r;
  logic        [PHASE_W-1:0] jump_r;

  assign theta = (angle_r[STEPS] + ANGLE_W'(1 << (ANGLE_ROUND - 1))) >>> ANGLE_ROUND;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_abort || i_trigger) begin
      jump_valid_r <= 1'b0;
      jump_r       <= '0;
    end else begin
      jump_valid_r <= stage_valid_r[STEPS];
      jump_r       <= TARGET_PHASE - $unsigned(theta[PHASE_W-1:0]);
    end
  end

  assign o_jump_valid = jump_valid_r;
  assign o_jump = jump_r;
  assign o_busy = i_trigger || measuring_r || measured_r || (stage_valid_r != '0) || jump_valid_r;

`ifndef SYNTHESIS
  // Assertions
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) count_r <= ALL_WORDS);

  a_fold_quadrant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      stage_valid_r[0] |-> (x_r[0] >= 0 && y_r[0] >= 0));

  a_single_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_jump_valid |=> !o_jump_valid);
`endif


endmodule
