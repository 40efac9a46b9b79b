// Stimulus-file harness for sbr_sync.
//
// Stimulus (+stim=<file>), whitespace-separated decimal:
//   command <slot> <tag> <mode> <data_len> <nbr_enable> <preamble_len> <sync_len>
//           <sync_pattern> <sync_tolerance> <sync_window>
//     pushes a prepared command, offered on i_cmd_* until it is popped
//   soft <sync_threshold> <sync_retry_limit> <own x4> <iti x3>
//     sets these zone fields of the command pushed last (T0's target taps)
//   floor <var_floor x3>
//     sets the variance floors of the command pushed last
//   cycle <rst_n> <clear> <drain> <enable> <epoch> <read_gate> <servo_gate>
//         <lock_lost> <nbr_complete> <buf_overflow> <reader_failed> <defect_event>
//         <erase mask> <decision mask, bit 4t + l> <var x3> <mse x3> <sample t0 l0> .. <t2 l3>
//
// i_eq_valid is the servo gate inverted and delayed like the equalized words.
//
// Output (+out=<file>), lines for the outputs present in each cycle:
//   seq <cycle> <pop> <active> <mode> <slot> <preamble> <data> <sync_pulse> <end_pulse>
//       <nbr_use> <seed_set> <step> <ev_cmd_empty> <ev_sync_fail> <ev_abort>
//       <ev_overflow> <drained>
//   start <cycle> <slot> <tag> <epoch> <nbr_in_time> <var x3> <edge pre> <edge post>
//   end <cycle> <slot> <end_step> <sync_fail> <abort_lock> <abort_servo> <abort_overflow>
//       <abort_read_gate> <var x3> <mse x3> <sync_miss> <reader_failed> <sync_offset>
//       <erased_steps> <defect_events> <sync_retries>
//   write <cycle> <slot> <step> <erase> <sample t0 l0> .. <t2 l3>
module sbr_sync_tb;
  import sbr_pkg::*;

  `include "dv/units/sbr_unit_stimulus.svh"

  logic                                                           rst_n;
  logic                                                           clear;
  logic                                                           drain;
  logic                                                           drained;
  ctrl_t                                                          ctrl;
  logic                                                           read_gate;
  logic                                                           servo_gate;
  logic                                                           cmd_valid;
  cmd_t                                                           cmd;
  zone_cfg_t                                                      cmd_zone;
  logic          [               SLOT_W-1:0]                      cmd_slot;
  logic                                                           cmd_pop;
  zone_cfg_t                                                      zone;
  seq_t                                                           seq;
  logic          [           NUM_TRACKS-1:0][LANES-1:0][EQ_W-1:0] eq_sample;
  logic          [           NUM_TRACKS-1:0][LANES-1:0]           eq_decision;
  logic          [           NUM_TRACKS-1:0][VAR_W-1:0]           eq_var;
  logic          [           NUM_TRACKS-1:0][MSE_W-1:0]           eq_mse;
  logic          [                LANES-1:0]                      erase;
  logic                                                           defect_event;
  logic          [          NUM_READERS-1:0]                      reader_failed;
  logic                                                           lock_lost;
  logic                                                           eq_valid;
  logic          [FE_LATENCY+EQ_LATENCY-1:0]                      servo_history;
  logic          [            NUM_SLOTS-1:0]                      nbr_complete;
  logic                                                           buf_overflow;
  logic                                                           start_valid;
  sector_start_t                                                  start;
  logic                                                           end_valid;
  sector_end_t                                                    end_record;
  logic                                                           write_valid;
  buf_write_t                                                     write;
  logic                                                           ev_cmd_empty;
  logic                                                           ev_sync_fail;
  logic                                                           ev_abort;
  logic                                                           ev_overflow;

  sbr_sync u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_drain             (drain),
      .o_drained           (drained),
      .i_ctrl              (ctrl),
      .i_read_gate         (read_gate),
      .i_servo_gate        (servo_gate),
      .i_cmd_valid         (cmd_valid),
      .i_cmd               (cmd),
      .i_cmd_zone          (cmd_zone),
      .i_cmd_slot          (cmd_slot),
      .o_cmd_pop           (cmd_pop),
      .o_zone              (zone),
      .o_seq               (seq),
      .i_eq_sample         (eq_sample),
      .i_eq_decision       (eq_decision),
      .i_eq_valid          (eq_valid),
      .i_eq_var            (eq_var),
      .i_eq_mse            (eq_mse),
      .i_erase             (erase),
      .i_defect_event      (defect_event),
      .i_reader_failed     (reader_failed),
      .i_lock_lost         (lock_lost),
      .i_nbr_complete      (nbr_complete),
      .i_buf_overflow      (buf_overflow),
      .o_sector_start_valid(start_valid),
      .o_sector_start      (start),
      .o_sector_end_valid  (end_valid),
      .o_sector_end        (end_record),
      .o_buf_write_valid   (write_valid),
      .o_buf_write         (write),
      .o_ev_cmd_empty      (ev_cmd_empty),
      .o_ev_sync_fail      (ev_sync_fail),
      .o_ev_abort          (ev_abort),
      .o_ev_overflow       (ev_overflow)
  );

  // Prepared commands
  cmd_t                   queue_cmd [$];
  zone_cfg_t              queue_zone[$];
  logic      [SLOT_W-1:0] queue_slot[$];

  logic                   popped;

  task automatic offer_command();
    cmd_valid = (queue_cmd.size() != 0);
    cmd       = cmd_valid ? queue_cmd[0] : '0;
    cmd_zone  = cmd_valid ? queue_zone[0] : '0;
    cmd_slot  = cmd_valid ? queue_slot[0] : '0;
  endtask

  integer    cycle;
  integer    field    [14];
  integer    value    [10];
  integer    number;
  cmd_t      new_cmd;
  zone_cfg_t new_zone;

  function automatic int signed_sample(input logic [EQ_W-1:0] bits);
    return int'($signed(bits));
  endfunction

  task automatic log_cycle();
    $fwrite(out, "seq %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            cycle, cmd_pop, seq.active, seq.mode, seq.slot, seq.preamble, seq.data, seq.sync_pulse,
            seq.end_pulse, seq.nbr_use, seq.seed_set, seq.step, ev_cmd_empty, ev_sync_fail,
            ev_abort, ev_overflow, drained);
    if (start_valid) begin
      $fwrite(out, "start %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, start.slot,
              start.cmd.tag, start.epoch, start.nbr_in_time, start.var_sync[0], start.var_sync[1],
              start.var_sync[2], start.edge_bits.pre, start.edge_bits.post);
    end
    if (end_valid) begin
      $fwrite(
          out,
          "end %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
          cycle, end_record.slot, end_record.end_step, end_record.sync_fail, end_record.abort_lock,
          end_record.abort_servo, end_record.abort_overflow, end_record.abort_read_gate,
          end_record.var_end[0], end_record.var_end[1], end_record.var_end[2], end_record.mse[0],
          end_record.mse[1], end_record.mse[2], end_record.sync_miss, end_record.reader_failed,
          end_record.sync_offset, end_record.erased_steps, end_record.defect_events,
          end_record.sync_retries);
    end
    if (write_valid) begin
      $fwrite(out, "write %0d %0d %0d %0d", cycle, write.slot, write.step, write.erase);
      for (int track = 0; track < NUM_TRACKS; track++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          $fwrite(out, " %0d", signed_sample(write.sample[track][lane]));
        end
      end
      $fwrite(out, "\n");
    end
  endtask

  initial begin
    open_files();

    rst_n         = 1'b0;
    clear         = 1'b0;
    drain         = 1'b0;
    ctrl          = '0;
    read_gate     = 1'b0;
    servo_gate    = 1'b0;
    eq_sample     = '0;
    eq_decision   = '0;
    eq_var        = '0;
    eq_mse        = '0;
    erase         = '0;
    defect_event  = 1'b0;
    reader_failed = '0;
    lock_lost     = 1'b0;
    nbr_complete  = '0;
    buf_overflow  = 1'b0;
    eq_valid      = 1'b0;
    servo_history = '0;
    cycle         = 0;
    popped        = 1'b0;
    offer_command();

    while (next_keyword()) begin
      if (keyword == "command") begin
        for (int index = 0; index < 10; index++) void'($fscanf(stim, "%d", value[index]));
        new_cmd                 = '0;
        new_zone                = '0;
        new_cmd.tag             = TAG_W'(value[1]);
        new_cmd.mode            = mode_e'(value[2]);
        new_cmd.data_len        = STEP_W'(value[3]);
        new_cmd.nbr_enable      = value[4][0];
        new_zone.preamble_len   = 12'(value[5]);
        new_zone.sync_len       = 6'(value[6]);
        new_zone.sync_pattern   = SYNC_MAX'(value[7]);
        new_zone.sync_tolerance = 4'(value[8]);
        new_zone.sync_window    = 12'(value[9]);
        queue_cmd.push_back(new_cmd);
        queue_zone.push_back(new_zone);
        queue_slot.push_back(SLOT_W'(value[0]));
      end else if (keyword == "soft") begin
        for (int index = 0; index < 9; index++) void'($fscanf(stim, "%d", value[index]));
        new_zone                  = queue_zone[$];
        new_zone.sync_threshold   = 12'(value[0]);
        new_zone.sync_retry_limit = 4'(value[1]);
        for (int tap = 0; tap < OWN_TAPS; tap++) begin
          new_zone.target_own[0][tap] = TAP_W'(value[2+tap]);
        end
        for (int tap = 0; tap < ITI_TAPS; tap++) begin
          new_zone.target_iti[0][tap] = TAP_W'(value[2+OWN_TAPS+tap]);
        end
        queue_zone[$] = new_zone;
      end else if (keyword == "floor") begin
        for (int index = 0; index < NUM_TRACKS; index++) void'($fscanf(stim, "%d", value[index]));
        new_zone = queue_zone[$];
        for (int track = 0; track < NUM_TRACKS; track++) begin
          new_zone.var_floor[track] = VAR_FLOOR_W'(value[track]);
        end
        queue_zone[$] = new_zone;
      end else if (keyword == "cycle") begin
        for (int index = 0; index < 14; index++) void'($fscanf(stim, "%d", field[index]));
        @(negedge clk);
        if (popped) begin
          void'(queue_cmd.pop_front());
          void'(queue_zone.pop_front());
          void'(queue_slot.pop_front());
        end
        offer_command();
        rst_n         = field[0][0];
        clear         = field[1][0];
        drain         = field[2][0];
        ctrl.enable   = field[3][0];
        ctrl.epoch    = EPOCH_W'(field[4]);
        read_gate     = field[5][0];
        servo_gate    = field[6][0];
        eq_valid      = !servo_history[FE_LATENCY+EQ_LATENCY-1] && rst_n;
        servo_history = {servo_history[FE_LATENCY+EQ_LATENCY-2:0], servo_gate};
        lock_lost     = field[7][0];
        nbr_complete  = NUM_SLOTS'(field[8]);
        buf_overflow  = field[9][0];
        reader_failed = NUM_READERS'(field[10]);
        defect_event  = field[11][0];
        erase         = LANES'(field[12]);
        eq_decision   = (NUM_TRACKS * LANES)'(field[13]);
        for (int track = 0; track < NUM_TRACKS; track++) begin
          void'($fscanf(stim, "%d", number));
          eq_var[track] = VAR_W'(number);
        end
        for (int track = 0; track < NUM_TRACKS; track++) begin
          void'($fscanf(stim, "%d", number));
          eq_mse[track] = MSE_W'(number);
        end
        for (int track = 0; track < NUM_TRACKS; track++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            void'($fscanf(stim, "%d", number));
            eq_sample[track][lane] = EQ_W'(number);
          end
        end
        #0;
        popped = cmd_pop;
        log_cycle();
        cycle++;
      end else begin
        $fatal(1, "unknown stimulus keyword %s", keyword);
      end
    end
    close_files();
  end

endmodule
