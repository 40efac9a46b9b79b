// Stimulus-file harness for sbr_frontend.
//
// Stimulus (+stim=<file>), whitespace-separated decimal:
//   zone <dc_shift> <agc_shift> <agc_target> <delay_int x3> <delay_frac x3>
//   preamble <preamble_len> <agc_pre_target>
//   cycle <rst_n> <clear> <servo_gate> <active> <data> <hold> <failed mask>
//         <adc r0 l0> .. <adc r2 l3>
// A zone line is applied as soon as it is read, so it is already in force at
// the clock edge that ends the cycle of the preceding cycle line.
//
// Output (+out=<file>), one line per cycle line, the outputs present in that
// cycle: <cycle> <valid> <clip mask, bit 4r + l> <sample r0 l0> .. <sample r2 l3>
module sbr_frontend_tb;
  import sbr_pkg::*;

  `include "dv/units/sbr_unit_stimulus.svh"

  logic                                              rst_n;
  logic                                              clear;
  logic      [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] adc;
  logic                                              servo_gate;
  zone_cfg_t                                         zone;
  seq_t                                              seq;
  logic                                              hold;
  logic      [NUM_READERS-1:0]                       failed;
  logic      [NUM_READERS-1:0][LANES-1:0][ FE_W-1:0] sample;
  logic      [NUM_READERS-1:0][LANES-1:0]            clip;
  logic                                              valid;

  sbr_frontend u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_adc_sample   (adc),
      .i_servo_gate   (servo_gate),
      .i_zone         (zone),
      .i_seq          (seq),
      .i_hold         (hold),
      .i_reader_failed(failed),
      .i_eq_decision  ('0),
      .i_eq_error     ('0),
      .i_eq_valid     (1'b0),
      .o_sample       (sample),
      .o_clip         (clip),
      .o_valid        (valid)
  );

  integer cycle;
  integer field[7];
  integer value[9];
  integer number;
  logic [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] adc_next;

  initial begin
    open_files();

    zone       = '0;
    seq        = '0;
    hold       = 1'b0;
    failed     = '0;
    servo_gate = 1'b0;
    adc        = '0;
    rst_n      = 1'b0;
    clear      = 1'b0;
    cycle      = 0;

    while (next_keyword()) begin
      if (keyword == "zone") begin
        for (int index = 0; index < 9; index++) void'($fscanf(stim, "%d", value[index]));
        zone.dc_shift   = 4'(value[0]);
        zone.agc_shift  = 4'(value[1]);
        zone.agc_target = FE_W'(value[2]);
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          zone.delay_int[reader]  = 4'(value[3+reader]);
          zone.delay_frac[reader] = 4'(value[6+reader]);
        end
      end else if (keyword == "preamble") begin
        for (int index = 0; index < 2; index++) void'($fscanf(stim, "%d", value[index]));
        zone.preamble_len   = 12'(value[0]);
        zone.agc_pre_target = FE_W'(value[1]);
      end else if (keyword == "cycle") begin
        for (int index = 0; index < 7; index++) void'($fscanf(stim, "%d", field[index]));
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            void'($fscanf(stim, "%d", number));
            adc_next[reader][lane] = ADC_W'(number);
          end
        end
        @(negedge clk);
        adc        = adc_next;
        rst_n      = field[0][0];
        clear      = field[1][0];
        servo_gate = field[2][0];
        seq.active = field[3][0];
        seq.data   = field[4][0];
        hold       = field[5][0];
        failed     = NUM_READERS'(field[6]);
        $fwrite(out, "%0d %0d %0d", cycle, valid, clip);
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            number = int'($signed(sample[reader][lane]));
            $fwrite(out, " %0d", number);
          end
        end
        $fwrite(out, "\n");
        cycle++;
      end else begin
        $fatal(1, "unknown stimulus keyword %s", keyword);
      end
    end
    close_files();
  end

endmodule
