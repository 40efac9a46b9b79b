// Zero-phase start: phase of the detected preamble and the jump to its symmetric phase.
// Every front-end word is reduced to one (c, s) pair, and a sliding sum over eight
// words runs through a quadrant fold and eight CORDIC steps in every cycle, so the
// jump for the last eight words the preamble detector saw is ready when the
// sequencer reports the detection. Four more steps refine the angle for the loop's
// frequency estimate. The pipeline never stops and holds no sector state.
module sbr_timing_zps
  import sbr_pkg::*;
#(
    parameter int FINE_W = 14
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_clear,
    input  logic [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] i_fe_sample,
    input  logic                                        i_fe_valid,
    output logic [    PHASE_W-1:0]                      o_jump,
    output logic [     FINE_W-1:0]                      o_angle,
    output logic [     FINE_W-1:0]                      o_early_angle
);

  localparam int MEASURE_WORDS = 8;
  localparam int LANE_SUM_W = FE_W + 2;
  localparam int WORD_SUM_W = LANE_SUM_W + 1;
  localparam int SUM_W = 16;
  localparam int CORDIC_W = 18;
  localparam int ANGLE_W = 12;
  localparam int STEPS = 8;
  localparam int ANGLE_ROUND = 4;
  // The sequencer reports a detection 18 cycles after the front-end word that
  // completed the run, and the sums, fold, CORDIC and jump take 12 of them.
  localparam int DETECT_AGE = 18;
  localparam int JUMP_DELAY = DETECT_AGE - STEPS - 4;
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
  localparam int FINE_STEPS = 12;
  localparam logic [FINE_W-1:0] FINE_ATAN_TABLE[FINE_STEPS] = '{
      FINE_W'(8192),
      FINE_W'(4836),
      FINE_W'(2555),
      FINE_W'(1297),
      FINE_W'(651),
      FINE_W'(326),
      FINE_W'(163),
      FINE_W'(81),
      FINE_W'(41),
      FINE_W'(20),
      FINE_W'(10),
      FINE_W'(5)
  };
  // At a trigger in cycle y the early angle belongs to the words of cycles y - 31
  // to y - 24, which the loop compares with the words 32 cycles later.
  localparam int EARLY_DELAY = 9;
  localparam logic [PHASE_W-1:0] TARGET_PHASE = PHASE_W'(1 << (PHASE_W - 1));

  logic reset;
  assign reset = !i_rst_n || i_clear;

  // Per-word pair
  logic signed [LANE_SUM_W-1:0] lane_sum [LANES];
  logic signed [WORD_SUM_W-1:0] sin_word;
  logic signed [WORD_SUM_W-1:0] cos_word;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sum[lane] = '0;
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        lane_sum[lane] += LANE_SUM_W'($signed(i_fe_sample[reader][lane]));
      end
    end
  end

  assign sin_word = WORD_SUM_W'(lane_sum[0]) - WORD_SUM_W'(lane_sum[2]);
  assign cos_word = WORD_SUM_W'(lane_sum[1]) - WORD_SUM_W'(lane_sum[3]);

  // Word history and sliding sums
  logic signed [WORD_SUM_W-1:0] sin_history_r[MEASURE_WORDS+1];
  logic signed [WORD_SUM_W-1:0] cos_history_r[MEASURE_WORDS+1];
  logic signed [     SUM_W-1:0] sin_sum_r;
  logic signed [     SUM_W-1:0] cos_sum_r;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      for (int word = 0; word <= MEASURE_WORDS; word++) begin
        sin_history_r[word] <= '0;
        cos_history_r[word] <= '0;
      end
      sin_sum_r <= '0;
      cos_sum_r <= '0;
    end else begin
      sin_history_r[0] <= i_fe_valid ? sin_word : '0;
      cos_history_r[0] <= i_fe_valid ? cos_word : '0;
      for (int word = 1; word <= MEASURE_WORDS; word++) begin
        sin_history_r[word] <= sin_history_r[word-1];
        cos_history_r[word] <= cos_history_r[word-1];
      end
      sin_sum_r <= sin_sum_r + SUM_W'(sin_history_r[0]) - SUM_W'(sin_history_r[MEASURE_WORDS]);
      cos_sum_r <= cos_sum_r + SUM_W'(cos_history_r[0]) - SUM_W'(cos_history_r[MEASURE_WORDS]);
    end
  end

  // Quadrant fold, keeping the angle modulo 90 degrees
  logic signed [CORDIC_W-1:0] x_r      [FINE_STEPS+1];
  logic signed [CORDIC_W-1:0] y_r      [FINE_STEPS+1];
  logic signed [ ANGLE_W-1:0] angle_r  [     STEPS+1];
  logic        [  FINE_W-1:0] fine_r   [FINE_STEPS+1];
  logic signed [CORDIC_W-1:0] cos_wide;
  logic signed [CORDIC_W-1:0] sin_wide;

  assign cos_wide = CORDIC_W'(cos_sum_r);
  assign sin_wide = CORDIC_W'(sin_sum_r);

  always_ff @(posedge i_clk) begin
    if (reset) begin
      x_r[0]     <= '0;
      y_r[0]     <= '0;
      angle_r[0] <= '0;
      fine_r[0]  <= '0;
    end else begin
      angle_r[0] <= '0;
      fine_r[0]  <= '0;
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
  for (genvar step = 0; step < FINE_STEPS; step++) begin : g_cordic
    always_ff @(posedge i_clk) begin
      if (reset) begin
        x_r[step+1]    <= '0;
        y_r[step+1]    <= '0;
        fine_r[step+1] <= '0;
      end else if (y_r[step] >= 0) begin
        x_r[step+1]    <= x_r[step] + (y_r[step] >>> step);
        y_r[step+1]    <= y_r[step] - (x_r[step] >>> step);
        fine_r[step+1] <= fine_r[step] + FINE_ATAN_TABLE[step];
      end else begin
        x_r[step+1]    <= x_r[step] - (y_r[step] >>> step);
        y_r[step+1]    <= y_r[step] + (x_r[step] >>> step);
        fine_r[step+1] <= fine_r[step] - FINE_ATAN_TABLE[step];
      end
    end
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_coarse
    always_ff @(posedge i_clk) begin
      if (reset) begin
        angle_r[step+1] <= '0;
      end else if (y_r[step] >= 0) begin
        angle_r[step+1] <= angle_r[step] + $signed(ATAN_TABLE[step]);
      end else begin
        angle_r[step+1] <= angle_r[step] - $signed(ATAN_TABLE[step]);
      end
    end
  end

  // Jump to the symmetric phase, held until the detection catches up
  /* verilator lint_off UNUSEDSIGNAL */
  // The jump works modulo one bit, so only the low bits of the angle count.
  logic signed [ANGLE_W-1:0] theta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [PHASE_W-1:0] jump_r[JUMP_DELAY+1];

  assign theta = (angle_r[STEPS] + ANGLE_W'(1 << (ANGLE_ROUND - 1))) >>> ANGLE_ROUND;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      for (int stage = 0; stage <= JUMP_DELAY; stage++) begin
        jump_r[stage] <= '0;
      end
    end else begin
      jump_r[0] <= TARGET_PHASE - $unsigned(theta[PHASE_W-1:0]);
      for (int stage = 1; stage <= JUMP_DELAY; stage++) begin
        jump_r[stage] <= jump_r[stage-1];
      end
    end
  end

  assign o_jump = jump_r[JUMP_DELAY];

  // Fine angle, also nine cycles late
  logic [FINE_W-1:0] early_r[EARLY_DELAY];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      for (int stage = 0; stage < EARLY_DELAY; stage++) begin
        early_r[stage] <= '0;
      end
    end else begin
      early_r[0] <= fine_r[FINE_STEPS];
      for (int stage = 1; stage < EARLY_DELAY; stage++) begin
        early_r[stage] <= early_r[stage-1];
      end
    end
  end

  assign o_angle       = fine_r[FINE_STEPS];
  assign o_early_angle = early_r[EARLY_DELAY-1];

`ifndef SYNTHESIS
  // Assertions
  logic signed [SUM_W-1:0] sin_window;
  logic signed [SUM_W-1:0] cos_window;

  always_comb begin
    sin_window = '0;
    cos_window = '0;
    for (int word = 1; word <= MEASURE_WORDS; word++) begin
      sin_window += SUM_W'(sin_history_r[word]);
      cos_window += SUM_W'(cos_history_r[word]);
    end
  end

  a_sliding_sum :
  assert property (@(posedge i_clk) disable iff (reset)
      sin_sum_r == sin_window && cos_sum_r == cos_window);

  a_fold_quadrant :
  assert property (@(posedge i_clk) disable iff (reset) x_r[0] >= 0 && y_r[0] >= 0);
`endif

endmodule
