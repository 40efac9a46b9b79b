// Defect detectors of one reader.
// Eight-sample running sums of the samples and of their absolute differences,
// formed as differences of modular prefix sums, flag asperities and quiet steps.
// A run of quiet steps flags a drop-out and, when long enough, a failed reader,
// which stays failed until firmware clears it.
module sbr_defect_reader
  import sbr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic [LANES-1:0][FE_W-1:0] i_sample,
    input  logic [LANES-1:0]           i_clip,
    input  logic                       i_valid,
    input  logic                       i_active,
    input  logic                       i_fail_clear,
    input  logic [     11:0]           i_ta_threshold,
    input  logic [ FE_W-1:0]           i_dropout_threshold,
    input  logic [      7:0]           i_dropout_len,
    input  logic [     15:0]           i_fail_len,
    output logic [LANES-1:0]           o_event,
    output logic [LANES-1:0]           o_fail_step,
    output logic                       o_failed
);

  localparam int SUM_W = 14;
  localparam int DIFF_W = FE_W;
  localparam int RUN_W = 16;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  logic reset;
  assign reset = !i_rst_n || i_clear;

  // Word register and flag alignment
  logic signed [FE_W-1:0] sample_r[LANES];
  logic signed [FE_W-1:0] last_sample_r;
  logic [LANES-1:0] clip_r[5];
  logic [4:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      sample_r      <= '{default: '0};
      last_sample_r <= '0;
      clip_r        <= '{default: '0};
      valid_r       <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        sample_r[lane] <= $signed(i_sample[lane]);
      end
      last_sample_r <= sample_r[LANES-1];
      clip_r[0]     <= i_clip;
      for (int stage = 1; stage < 5; stage++) begin
        clip_r[stage] <= clip_r[stage-1];
      end
      valid_r <= {valid_r[3:0], i_valid};
    end
  end

  // Word-local prefix sums of the samples, absolute differences
  logic [ SUM_W-1:0] level_local_r[LANES];
  logic [DIFF_W-1:0] difference_r [LANES];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      level_local_r <= '{default: '0};
      difference_r  <= '{default: '0};
    end else begin
      level_local_r <= local_prefix(
          '{
              $unsigned(SUM_W'(sample_r[0])),
              $unsigned(SUM_W'(sample_r[1])),
              $unsigned(SUM_W'(sample_r[2])),
              $unsigned(SUM_W'(sample_r[3]))
          }
      );
      for (int lane = 0; lane < LANES; lane++) begin
        difference_r[lane] <= magnitude_difference(
            sample_r[lane], (lane == 0) ? last_sample_r : sample_r[(lane+LANES-1)%LANES]);
      end
    end
  end

  typedef logic [SUM_W-1:0] word_sums_t[LANES];

  // Two adder levels: pairs first, then the odd lanes
  function automatic word_sums_t local_prefix(input word_sums_t values);
    logic [SUM_W-1:0] low_pair;
    logic [SUM_W-1:0] high_pair;
    low_pair        = values[0] + values[1];
    high_pair       = values[2] + values[3];
    local_prefix[0] = values[0];
    local_prefix[1] = low_pair;
    local_prefix[2] = low_pair + values[2];
    local_prefix[3] = low_pair + high_pair;
  endfunction

  function automatic logic [DIFF_W-1:0] magnitude_difference(input logic signed [FE_W-1:0] newer,
                                                             input logic signed [FE_W-1:0] older);
    logic signed [FE_W:0] forward;
    logic signed [FE_W:0] backward;
    forward              = (FE_W + 1)'(newer) - (FE_W + 1)'(older);
    backward             = (FE_W + 1)'(older) - (FE_W + 1)'(newer);
    magnitude_difference = $unsigned(DIFF_W'((forward < 0) ? backward : forward));
  endfunction

  // Running prefix of the samples, difference prefix within the word
  logic [SUM_W-1:0] level_prefix_r[3][LANES];
  logic [SUM_W-1:0] activity_local_r[LANES];

  always_ff @(posedge i_clk) begin
    if (reset) begin
      level_prefix_r   <= '{default: '{default: '0}};
      activity_local_r <= '{default: '0};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        level_prefix_r[0][lane] <= level_prefix_r[0][LANES-1] + level_local_r[lane];
      end
      level_prefix_r[1] <= level_prefix_r[0];
      level_prefix_r[2] <= level_prefix_r[1];
      activity_local_r <= local_prefix(
          '{
              SUM_W'(difference_r[0]),
              SUM_W'(difference_r[1]),
              SUM_W'(difference_r[2]),
              SUM_W'(difference_r[3])
          }
      );
    end
  end

  // Asperity flags, running prefix of the differences
  logic [LANES-1:0] asperity;
  logic [LANES-1:0] asperity_r[2];
  logic [SUM_W-1:0] activity_prefix_r[3][LANES];
  logic signed [SUM_W-1:0] ta_limit;

  assign ta_limit = $signed(SUM_W'(i_ta_threshold));

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SUM_W-1:0] window_sum;
      window_sum = $signed(level_prefix_r[0][lane] - level_prefix_r[2][lane]);
      asperity[lane] = (i_ta_threshold != '0) &&
                       ((window_sum > ta_limit) || (window_sum < -ta_limit));
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      asperity_r        <= '{default: '0};
      activity_prefix_r <= '{default: '{default: '0}};
    end else begin
      asperity_r[0] <= asperity;
      asperity_r[1] <= asperity_r[0];
      for (int lane = 0; lane < LANES; lane++) begin
        activity_prefix_r[0][lane] <= activity_prefix_r[0][LANES-1] + activity_local_r[lane];
      end
      activity_prefix_r[1] <= activity_prefix_r[0];
      activity_prefix_r[2] <= activity_prefix_r[1];
    end
  end

  // Quiet flags
  logic [LANES-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (reset) begin
      quiet_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        quiet_r[lane] <= (activity_prefix_r[0][lane] - activity_prefix_r[2][lane]) <
                         SUM_W'({i_dropout_threshold, 3'b0});
      end
    end
  end

  // Quiet runs, drop-out and failure
  logic counts;
  logic [RUN_W-1:0] run_r;
  logic [RUN_W-1:0] run[LANES];
  logic [LANES-1:0] dropout;
  logic [LANES-1:0] fail_step;

  assign counts = valid_r[4] && i_active && !o_failed && !i_fail_clear;

  always_comb begin
    logic [2:0] trailing;
    logic reached_before;
    trailing       = '0;
    reached_before = (i_fail_len != '0) && (run_r >= i_fail_len);
    for (int lane = 0; lane < LANES; lane++) begin
      trailing = quiet_r[lane] ? trailing + 3'd1 : 3'd0;
      if (trailing == 3'(unsigned'(lane + 1))) begin
        run[lane] = (run_r > RUN_MAX - RUN_W'(unsigned'(lane + 1))) ? RUN_MAX :
                    run_r + RUN_W'(unsigned'(lane + 1));
      end else begin
        run[lane] = RUN_W'(trailing);
      end
      if (!counts) begin
        run[lane] = '0;
      end
      dropout[lane]   = (i_dropout_len != '0) && (run[lane] >= RUN_W'(i_dropout_len));
      fail_step[lane] = (i_fail_len != '0) && (run[lane] >= i_fail_len) && !reached_before;
      reached_before  = reached_before || fail_step[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (reset) begin
      run_r <= '0;
    end else begin
      run_r <= run[LANES-1];
    end
  end

  // Events and failed state
  always_ff @(posedge i_clk) begin
    if (reset) begin
      o_event     <= '0;
      o_fail_step <= '0;
    end else begin
      o_event     <= counts ? (asperity_r[1] | clip_r[4] | dropout) : '0;
      o_fail_step <= counts ? fail_step : '0;
    end
  end

  // Firmware owns the failed state, so a datapath clear keeps it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_failed <= 1'b0;
    end else if (i_fail_clear) begin
      o_failed <= 1'b0;
    end else if (counts && (fail_step != '0)) begin
      o_failed <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_fail_step_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_fail_step));

  a_failed_masks_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_failed && $past(
      o_failed
  ) |-> o_event == '0);
`endif

endmodule
