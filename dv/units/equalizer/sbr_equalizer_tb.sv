// Stimulus-file harness for sbr_equalizer.
//
// Stimulus (+stim=<file>): whitespace-separated decimal, one item a line.
//   seed <set> <track> <reader> <tap> <value>   zone seed, COEF_W bits
//   own <track> <tap> <value>                    zone target_own, TAP_W bits
//   iti <track> <tap> <value>                    zone target_iti, TAP_W bits
//   shift <lms_shift> <var_shift>
//   cycle <rst_n> <clear> <fe_valid> <hold> <fallback> <reader_failed> <active>
//         <mode> <slot> <preamble> <data> <sync_pulse> <end_pulse> <nbr_use>
//         <seed_set> <step> <stream_bits> <x0.0> .. <x0.3> <x1.0> .. <x2.3>
// Zone lines apply from the next cycle line on. reader_failed and stream_bits
// are bit masks (bit i is reader or lane i), x<r>.<l> is reader r, lane l.
//
// Output (+out=<file>): one line per cycle line, with the outputs present in the
// same cycle as that line's inputs:
//   <cycle> <eq_valid> <stream_start> <stream_slot> <stream_step>
//   then for T0, T1, T2: 4 samples, 4 decisions, 4 errors (lane 0 first)
//   then var T0..T2 and mse T0..T2. Samples and errors are signed.
module sbr_equalizer_tb;
  import sbr_pkg::*;

  `include "dv/units/sbr_unit_stimulus.svh"

  logic                                             rst_n;
  logic                                             clear;
  zone_cfg_t                                        zone;
  seq_t                                             seq;
  logic      [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] fe_sample;
  logic                                             fe_valid;
  logic                                             hold;
  logic      [NUM_READERS-1:0]                      reader_failed;
  logic                                             fallback;
  logic                                             stream_start;
  logic      [     SLOT_W-1:0]                      stream_slot;
  logic      [     STEP_W-1:0]                      stream_step;
  logic      [      LANES-1:0]                      stream_bits;
  logic      [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] eq_sample;
  logic      [ NUM_TRACKS-1:0][LANES-1:0]           eq_decision;
  logic      [ NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] eq_error;
  logic                                             eq_valid;
  logic      [ NUM_TRACKS-1:0][VAR_W-1:0]           eq_var;
  logic      [ NUM_TRACKS-1:0][MSE_W-1:0]           eq_mse;

  sbr_equalizer u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_zone         (zone),
      .i_seq          (seq),
      .i_fe_sample    (fe_sample),
      .i_fe_valid     (fe_valid),
      .i_hold         (hold),
      .i_reader_failed(reader_failed),
      .i_fallback     (fallback),
      .o_stream_start (stream_start),
      .o_stream_slot  (stream_slot),
      .o_stream_step  (stream_step),
      .i_stream_bits  (stream_bits),
      .o_eq_sample    (eq_sample),
      .o_eq_decision  (eq_decision),
      .o_eq_error     (eq_error),
      .o_eq_valid     (eq_valid),
      .o_var          (eq_var),
      .o_mse          (eq_mse)
  );

  integer cycle;
  integer field[17];
  integer value[5];
  integer sample;
  logic [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] fe_next;

  initial begin
    open_files();

    zone          = '0;
    seq           = '0;
    fe_sample     = '0;
    fe_valid      = 1'b0;
    hold          = 1'b0;
    reader_failed = '0;
    fallback      = 1'b0;
    stream_bits   = '0;
    rst_n         = 1'b0;
    clear         = 1'b0;
    cycle         = 0;

    while (next_keyword()) begin
      if (keyword == "seed") begin
        void'($fscanf(stim, "%d %d %d %d %d", value[0], value[1], value[2], value[3], value[4]));
        zone.seed[value[0]][value[1]][value[2]][value[3]] = COEF_W'(value[4]);
      end else if (keyword == "own") begin
        void'($fscanf(stim, "%d %d %d", value[0], value[1], value[2]));
        zone.target_own[value[0]][value[1]] = TAP_W'(value[2]);
      end else if (keyword == "iti") begin
        void'($fscanf(stim, "%d %d %d", value[0], value[1], value[2]));
        zone.target_iti[value[0]][value[1]] = TAP_W'(value[2]);
      end else if (keyword == "shift") begin
        void'($fscanf(stim, "%d %d", value[0], value[1]));
        zone.lms_shift = 4'(value[0]);
        zone.var_shift = 4'(value[1]);
      end else if (keyword == "cycle") begin
        for (int index = 0; index < 17; index++) void'($fscanf(stim, "%d", field[index]));
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            void'($fscanf(stim, "%d", sample));
            fe_next[reader][lane] = FE_W'(sample);
          end
        end
        @(negedge clk);
        fe_sample      = fe_next;
        rst_n          = field[0][0];
        clear          = field[1][0];
        fe_valid       = field[2][0];
        hold           = field[3][0];
        fallback       = field[4][0];
        reader_failed  = NUM_READERS'(field[5]);
        seq.active     = field[6][0];
        seq.mode       = mode_e'(field[7][1:0]);
        seq.slot       = SLOT_W'(field[8]);
        seq.preamble   = field[9][0];
        seq.data       = field[10][0];
        seq.sync_pulse = field[11][0];
        seq.end_pulse  = field[12][0];
        seq.nbr_use    = field[13][0];
        seq.seed_set   = 2'(field[14]);
        seq.step       = STEP_W'(field[15]);
        stream_bits    = LANES'(field[16]);
        write_outputs();
        cycle++;
      end else begin
        $fatal(1, "unknown stimulus keyword %s", keyword);
      end
    end
    close_files();
  end

  function automatic int to_int(logic [EQ_W-1:0] value);
    logic signed [EQ_W-1:0] signed_value;
    signed_value = value;
    return int'(signed_value);
  endfunction

  task automatic write_outputs();
    $fwrite(out, "%0d %0d %0d %0d %0d", cycle, eq_valid, stream_start, stream_slot, stream_step);
    for (int track = 0; track < NUM_TRACKS; track++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        $fwrite(out, " %0d", to_int(eq_sample[track][lane]));
      end
      for (int lane = 0; lane < LANES; lane++) $fwrite(out, " %0d", eq_decision[track][lane]);
      for (int lane = 0; lane < LANES; lane++) $fwrite(out, " %0d", to_int(eq_error[track][lane]));
    end
    for (int track = 0; track < NUM_TRACKS; track++) $fwrite(out, " %0d", eq_var[track]);
    for (int track = 0; track < NUM_TRACKS; track++) $fwrite(out, " %0d", eq_mse[track]);
    $fwrite(out, "\n");
  endtask

endmodule
