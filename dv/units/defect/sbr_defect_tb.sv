// Stimulus-file harness for sbr_defect.
//
// Stimulus (+stim=<file>), whitespace-separated decimal:
//   zone <ta_threshold> <dropout_threshold> <dropout_len> <erase_pre> <erase_post> <fail_len>
//        <ta_adc_threshold>
//   cycle <rst_n> <clear> <active> <fe_valid> <fail_clear mask> <clip mask, bit 4r + l>
//         <sample r0 l0> .. <sample r2 l3> <adc r0 l0> .. <adc r2 l3>
// A zone line is applied as soon as it is read, so it is already in force at
// the clock edge that ends the cycle of the preceding cycle line.
//
// Output (+out=<file>), one line per cycle line, the outputs present in that
// cycle: <cycle> <loop_hold> <erase mask> <reader_failed mask> <fallback>
//        <defect_event> <ev_reader_fail>
module sbr_defect_tb;
  import sbr_pkg::*;

  `include "dv/units/sbr_unit_stimulus.svh"

  logic                                              rst_n;
  logic                                              clear;
  ctrl_t                                             ctrl;
  zone_cfg_t                                         zone;
  seq_t                                              seq;
  logic      [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] adc_sample;
  logic      [NUM_READERS-1:0][LANES-1:0][ FE_W-1:0] fe_sample;
  logic      [NUM_READERS-1:0][LANES-1:0]            fe_clip;
  logic                                              fe_valid;
  logic                                              loop_hold;
  logic      [      LANES-1:0]                       erase;
  logic      [NUM_READERS-1:0]                       reader_failed;
  logic                                              fallback;
  logic                                              defect_event;
  logic                                              ev_reader_fail;

  sbr_defect u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_ctrl          (ctrl),
      .i_zone          (zone),
      .i_seq           (seq),
      .i_adc_sample    (adc_sample),
      .i_fe_sample     (fe_sample),
      .i_fe_clip       (fe_clip),
      .i_fe_valid      (fe_valid),
      .o_loop_hold     (loop_hold),
      .o_erase         (erase),
      .o_reader_failed (reader_failed),
      .o_fallback      (fallback),
      .o_defect_event  (defect_event),
      .o_ev_reader_fail(ev_reader_fail)
  );

  integer cycle;
  integer field[6];
  integer value[7];
  integer number;
  logic [NUM_READERS-1:0][LANES-1:0][FE_W-1:0] sample_next;
  logic [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] adc_next;

  // A stimulus value that the port would wrap is a fault of the stimulus
  function automatic void check_fits(integer stimulus, int width);
    if (stimulus < -(2 ** (width - 1)) || stimulus >= 2 ** (width - 1))
      $fatal(1, "stimulus value %0d does not fit %0d bits", stimulus, width);
  endfunction

  initial begin
    open_files();

    ctrl       = '0;
    zone       = '0;
    seq        = '0;
    fe_sample  = '0;
    adc_sample = '0;
    fe_clip    = '0;
    fe_valid   = 1'b0;
    rst_n      = 1'b0;
    clear      = 1'b0;
    cycle      = 0;

    while (next_keyword()) begin
      if (keyword == "zone") begin
        for (int index = 0; index < 7; index++) void'($fscanf(stim, "%d", value[index]));
        zone.ta_threshold      = 12'(value[0]);
        zone.dropout_threshold = FE_W'(value[1]);
        zone.dropout_len       = 8'(value[2]);
        zone.erase_pre         = 8'(value[3]);
        zone.erase_post        = 8'(value[4]);
        zone.fail_len          = 16'(value[5]);
        zone.ta_adc_threshold  = 6'(value[6]);
      end else if (keyword == "cycle") begin
        for (int index = 0; index < 6; index++) void'($fscanf(stim, "%d", field[index]));
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            void'($fscanf(stim, "%d", number));
            check_fits(number, FE_W);
            sample_next[reader][lane] = FE_W'(number);
          end
        end
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            void'($fscanf(stim, "%d", number));
            check_fits(number, ADC_W);
            adc_next[reader][lane] = ADC_W'(number);
          end
        end
        @(negedge clk);
        fe_sample              = sample_next;
        adc_sample             = adc_next;
        rst_n                  = field[0][0];
        clear                  = field[1][0];
        seq.active             = field[2][0];
        fe_valid               = field[3][0];
        ctrl.reader_fail_clear = NUM_READERS'(field[4]);
        fe_clip                = (NUM_READERS * LANES)'(field[5]);
        $fwrite(out, "%0d %0d %0d %0d %0d %0d %0d\n", cycle, loop_hold, erase, reader_failed,
                fallback, defect_event, ev_reader_fail);
        cycle++;
      end else begin
        $fatal(1, "unknown stimulus keyword %s", keyword);
      end
    end
    close_files();
  end

endmodule
