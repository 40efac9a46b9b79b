// Stimulus-file harness for sbr_timing.
//
// Stimulus (+stim=<file>): whitespace-separated decimal, one item a line.
//   gains <timing_kp_shift> <timing_ki_shift> <lol_threshold> <lol_count>
//   own <tap> <value>                  T0's target_own tap, TAP_W bits
//   seq <data> <nbr_use>               sequencer flags, 0 until the first seq line
//   cycle <rst_n> <clear> <active> <preamble> <hold> <servo_gate> <fe_valid>
//         <x0.0> .. <x0.3> <x1.0> .. <x2.3> <eq_valid> <z0> .. <z3> <e0> .. <e3>
//         <decisions>
// Zone lines apply from the next cycle line on, and a seq line holds for every
// cycle line after it. x<r>.<l> is the front-end sample of reader r, lane l,
// z<l> and e<l> T0's equalized sample and error of lane l, and decisions is
// T0's decision mask (bit l is lane l). T1 and T2 inputs are held at zero.
//
// Output (+out=<file>): one line per cycle line, with the outputs present in the
// same cycle as that line's inputs:
//   <cycle> <afe_phase> <afe_freq, signed> <lock_lost>
module sbr_timing_tb;
  import sbr_pkg::*;

  `include "dv/units/sbr_unit_stimulus.svh"

  logic                                             rst_n;
  logic                                             clear;
  zone_cfg_t                                        zone;
  seq_t                                             seq;
  logic                                             hold;
  logic                                             servo_gate;
  logic      [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] fe_sample;
  logic                                             fe_valid;
  logic      [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] eq_sample;
  logic      [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] eq_error;
  logic      [ NUM_TRACKS-1:0][LANES-1:0]           eq_decision;
  logic                                             eq_valid;
  logic      [    PHASE_W-1:0]                      afe_phase;
  logic      [     FREQ_W-1:0]                      afe_freq;
  logic                                             lock_lost;

  sbr_timing u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clear      (clear),
      .i_zone       (zone),
      .i_seq        (seq),
      .i_hold       (hold),
      .i_servo_gate (servo_gate),
      .i_fe_sample  (fe_sample),
      .i_fe_valid   (fe_valid),
      .i_eq_sample  (eq_sample),
      .i_eq_error   (eq_error),
      .i_eq_decision(eq_decision),
      .i_eq_valid   (eq_valid),
      .o_afe_phase  (afe_phase),
      .o_afe_freq   (afe_freq),
      .o_lock_lost  (lock_lost)
  );

  integer cycle;
  integer field[7];
  integer value[4];
  integer sample;
  logic signed [FREQ_W-1:0] freq;
  logic [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] fe_next;
  logic [LANES-1:0][EQ_W-1:0] sample_next;
  logic [LANES-1:0][EQ_W-1:0] error_next;
  logic data_next;
  logic nbr_use_next;

  initial begin
    open_files();

    zone         = '0;
    seq          = '0;
    hold         = 1'b0;
    servo_gate   = 1'b0;
    fe_sample    = '0;
    fe_valid     = 1'b0;
    eq_sample    = '0;
    eq_error     = '0;
    eq_decision  = '0;
    eq_valid     = 1'b0;
    rst_n        = 1'b0;
    clear        = 1'b0;
    cycle        = 0;
    data_next    = 1'b0;
    nbr_use_next = 1'b0;

    while (next_keyword()) begin
      if (keyword == "gains") begin
        void'($fscanf(stim, "%d %d %d %d", value[0], value[1], value[2], value[3]));
        zone.timing_kp_shift = 4'(value[0]);
        zone.timing_ki_shift = 4'(value[1]);
        zone.lol_threshold   = 12'(value[2]);
        zone.lol_count       = 8'(value[3]);
      end else if (keyword == "own") begin
        void'($fscanf(stim, "%d %d", value[0], value[1]));
        zone.target_own[0][value[0]] = TAP_W'(value[1]);
      end else if (keyword == "seq") begin
        void'($fscanf(stim, "%d %d", value[0], value[1]));
        data_next    = value[0][0];
        nbr_use_next = value[1][0];
      end else if (keyword == "cycle") begin
        for (int index = 0; index < 7; index++) void'($fscanf(stim, "%d", field[index]));
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            void'($fscanf(stim, "%d", sample));
            fe_next[reader][lane] = FE_W'(sample);
          end
        end
        void'($fscanf(stim, "%d", value[0]));
        for (int lane = 0; lane < LANES; lane++) begin
          void'($fscanf(stim, "%d", sample));
          sample_next[lane] = EQ_W'(sample);
        end
        for (int lane = 0; lane < LANES; lane++) begin
          void'($fscanf(stim, "%d", sample));
          error_next[lane] = EQ_W'(sample);
        end
        void'($fscanf(stim, "%d", value[1]));
        @(negedge clk);
        fe_sample      = fe_next;
        eq_sample[0]   = sample_next;
        eq_error[0]    = error_next;
        rst_n          = field[0][0];
        clear          = field[1][0];
        seq.active     = field[2][0];
        seq.preamble   = field[3][0];
        seq.data       = data_next;
        seq.nbr_use    = nbr_use_next;
        hold           = field[4][0];
        servo_gate     = field[5][0];
        fe_valid       = field[6][0];
        eq_valid       = value[0][0];
        eq_decision[0] = LANES'(value[1]);
        freq           = afe_freq;
        $fwrite(out, "%0d %0d %0d %0d\n", cycle, afe_phase, int'(freq), lock_lost);
        cycle++;
      end else begin
        $fatal(1, "unknown stimulus keyword %s", keyword);
      end
    end
    close_files();
  end

endmodule
