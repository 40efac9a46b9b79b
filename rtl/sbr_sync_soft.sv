// Soft sync-mark search on T0's equalized samples.
// Each sample is filtered by the five taps of T0's ideal value, and the filter
// output is correlated with the known bits that end with the mark, as a
// transposed filter whose chain starts from minus the threshold. A lane whose
// sum is not negative is a candidate. The candidates of eq word c leave in
// cycle c + 5, in time for the sequencer stage of word c + 2.
module sbr_sync_soft
  import sbr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_load,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the mark, the preamble phase, T0's target and the threshold are used
    input  zone_cfg_t                       i_zone,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [LANES-1:0][EQ_W-1:0] i_sample,
    output logic      [LANES-1:0]           o_candidate
);

  localparam int PRODUCT_W = SOFT_TAP_W + EQ_W;
  localparam int FILTER_SUM_W = PRODUCT_W + 3;
  localparam int FILTER_SHIFT = TAP_FRAC;
  localparam int FILTER_W = 10;
  localparam int PART_W = FILTER_W + 2;
  localparam int CHAIN_W = 17;
  localparam int STAGES = (SOFT_KNOWN_MAX + 2 * LANES - 2) / LANES;

  // Sums that scale to the clip limits of the filter output
  localparam logic signed [FILTER_SUM_W-1:0] FILTER_MAX =
      FILTER_SUM_W'((1 << (FILTER_W - 1 + FILTER_SHIFT)) - 1);
  localparam logic signed [FILTER_SUM_W-1:0] FILTER_MIN =
      -FILTER_SUM_W'(1 << (FILTER_W - 1 + FILTER_SHIFT));
  localparam logic signed [CHAIN_W-1:0] CHAIN_BOUND =
      CHAIN_W'(SOFT_KNOWN_MAX * (1 << (FILTER_W - 1)) + (1 << 12));

  // Set-up at the pop
  logic [SOFT_TAPS-1:0][SOFT_TAP_W-1:0] taps_r;
  logic [SOFT_KNOWN_MAX-1:0] known_r;
  logic [SOFT_KNOWN_MAX-1:0] used_r;
  logic [11:0] threshold_r;
  logic [5:0] mark_len;

  assign mark_len = (i_zone.sync_len > 6'(unsigned'(SYNC_MAX))) ? 6'(unsigned'(SYNC_MAX)) :
                                                                  i_zone.sync_len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      taps_r      <= '0;
      known_r     <= '0;
      used_r      <= '0;
      threshold_r <= '0;
    end else if (i_load) begin
      taps_r      <= ideal_taps(i_zone.target_own[0], i_zone.target_iti[0]);
      known_r     <= known_bits(i_zone.sync_pattern, mark_len, i_zone.preamble_len[1:0]);
      used_r      <= known_used(mark_len);
      threshold_r <= i_zone.sync_threshold;
    end
  end

  // Taps of T0's ideal value with K's bits equal to T0's
  function automatic logic [SOFT_TAPS-1:0][SOFT_TAP_W-1:0] ideal_taps(
      input logic [OWN_TAPS-1:0][TAP_W-1:0] own, input logic [ITI_TAPS-1:0][TAP_W-1:0] iti);
    ideal_taps[0] = SOFT_TAP_W'(64) + SOFT_TAP_W'(signed'(iti[0]));
    ideal_taps[1] = SOFT_TAP_W'(signed'(own[0])) + SOFT_TAP_W'(signed'(iti[1]));
    ideal_taps[2] = SOFT_TAP_W'(signed'(own[1])) + SOFT_TAP_W'(signed'(iti[2]));
    ideal_taps[3] = SOFT_TAP_W'(signed'(own[2]));
    ideal_taps[4] = SOFT_TAP_W'(signed'(own[3]));
  endfunction

  // Known bit i is the one at step STEP_BIAS - 1 - i
  function automatic logic [SOFT_KNOWN_MAX-1:0] known_bits(input logic [SYNC_MAX-1:0] pattern,
                                                           input logic [5:0] length,
                                                           input logic [1:0] preamble_phase);
    for (int index = 0; index < SOFT_KNOWN_MAX; index++) begin
      logic [1:0] phase;
      phase = 2'(unsigned'(STEP_BIAS - 1 - index)) + length[1:0] + preamble_phase;
      if (index < SYNC_MAX && 6'(unsigned'(index)) < length) begin
        known_bits[index] = pattern[index];
      end else begin
        known_bits[index] = (phase < 2'd2);
      end
    end
  endfunction

  function automatic logic [SOFT_KNOWN_MAX-1:0] known_used(input logic [5:0] length);
    for (int index = 0; index < SOFT_KNOWN_MAX; index++) begin
      known_used[index] = (7'(unsigned'(index)) < 7'(length) + 7'(SOFT_PREAMBLE_BITS));
    end
  endfunction

  // Current and previous word
  logic [LANES-1:0][EQ_W-1:0] previous_r;

  always_ff @(posedge i_clk) begin
    previous_r <= i_sample;
  end

  // Products of the previous word's filter, whose last taps reach into this word
  logic signed [LANES-1:0][SOFT_TAPS-1:0][PRODUCT_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < SOFT_TAPS; tap++) begin
        logic signed [EQ_W-1:0] sample;
        sample = (lane + tap < LANES) ? previous_r[lane+tap] : i_sample[lane+tap-LANES];
        product_r[lane][tap] <= PRODUCT_W'(signed'(taps_r[tap]) * sample);
      end
    end
  end

  // Filter sum, scaled back to samples and clipped
  logic signed [LANES-1:0][FILTER_W-1:0] filter_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [FILTER_SUM_W-1:0] sum;
      sum = '0;
      for (int tap = 0; tap < SOFT_TAPS; tap++) begin
        sum = sum + FILTER_SUM_W'(signed'(product_r[lane][tap]));
      end
      if (sum > FILTER_MAX) begin
        filter_r[lane] <= FILTER_W'((1 << (FILTER_W - 1)) - 1);
      end else if (sum < FILTER_MIN) begin
        filter_r[lane] <= FILTER_W'(1 << (FILTER_W - 1));
      end else begin
        filter_r[lane] <= FILTER_W'(sum >>> FILTER_SHIFT);
      end
    end
  end

  // Contribution of one filtered word to the word `stage` words later
  logic signed [STAGES-1:0][LANES-1:0][PART_W-1:0] part_r;

  always_ff @(posedge i_clk) begin
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [PART_W-1:0] part;
        part = '0;
        for (int source = 0; source < LANES; source++) begin
          int back;
          back = LANES * stage + lane - source;
          if (back >= 0 && back < SOFT_KNOWN_MAX) begin
            if (used_r[back]) begin
              part = known_r[back] ? part + PART_W'(signed'(filter_r[source])) :
                                     part - PART_W'(signed'(filter_r[source]));
            end
          end
        end
        part_r[stage][lane] <= part;
      end
    end
  end

  // Transposed correlation chain, seeded with minus the threshold
  logic signed [STAGES-1:0][LANES-1:0][CHAIN_W-1:0] chain_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      chain_r[STAGES-1][lane] <= CHAIN_W'(signed'(part_r[STAGES-1][lane])) -
                                 CHAIN_W'({1'b0, threshold_r});
      for (int stage = 0; stage < STAGES - 1; stage++) begin
        chain_r[stage][lane] <= chain_r[stage+1][lane] + CHAIN_W'(signed'(part_r[stage][lane]));
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_candidate[lane] = !chain_r[0][lane][CHAIN_W-1];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // The datapath is not reset, so the range checks start once the pipeline has
  // been refilled after reset.
  localparam int FILL_CYCLES = STAGES + 4;
  int filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) filled_r <= 0;
    else if (filled_r < FILL_CYCLES) filled_r <= filled_r + 1;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_range
    a_chain_range :
    assert property (@(posedge i_clk) disable iff (filled_r < FILL_CYCLES) $signed(
        chain_r[0][lane]
    ) <= CHAIN_BOUND && $signed(
        chain_r[0][lane]
    ) >= -CHAIN_BOUND);
  end
`endif

endmodule
