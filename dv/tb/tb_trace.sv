// Unit-boundary recorder of the sample path, taken from the top's wiring
module tb_trace
  import sbr_pkg::*;
(
    input logic i_clk
);

  int fe_file = 0;
  int eq_file = 0;
  int seq_file = 0;
  int defect_file = 0;
  int sector_file = 0;
  int write_file = 0;
  int clear_file = 0;
  int engine_file = 0;
  longint cycle = 0;

  function automatic int open_record(string folder, string name, string header);
    int handle = $fopen({folder, "/", name}, "w");
    if (handle == 0) $fatal(1, "cannot open %s/%s", folder, name);
    $fdisplay(handle, "# %s", header);
    return handle;
  endfunction

  initial begin
    string folder;
    if (!$value$plusargs("outdir=%s", folder)) folder = ".";

    // The clear cycle is timing the ports do not show, so the model needs it on every run
    clear_file = open_record(folder, "clear.txt", "cycle");
    if ($test$plusargs("trace_units")) begin
      fe_file = open_record(folder, "fe.txt", "cycle valid y0..y11");
      eq_file = open_record(folder, "eq.txt",
                            "cycle valid decisions z0..z11 var0..var2 mse0..mse2 lock_lost");
      seq_file = open_record(
          folder,
          "seq.txt",
          "cycle pop active mode slot preamble data sync_pulse end_pulse nbr_use seed_set step"
      );
      defect_file =
          open_record(folder, "defect.txt", "cycle hold erase reader_failed fallback event");
      sector_file = open_record(
          folder,
          "sector.txt",
          {
            "S cycle slot tag epoch nbr_in_time var0..var2 pre post, ",
            "E cycle slot end_step sync_fail lock servo overflow read_gate ",
            "var0..var2 mse0..mse2 sync_miss failed sync_offset erased defects retries"
          }
      );
      write_file = open_record(folder, "write.txt", "cycle slot step erase z0..z11");
    end

    // Engine contexts stay apart from the unit records so that long runs can keep them alone
    if ($test$plusargs("trace_engines")) begin
      engine_file =
          open_record(folder, "engine.txt", "cycle I lane ctx slot pass, cycle D lane ctx");
    end
  end

  final begin
    $fclose(clear_file);
    if (engine_file != 0) $fclose(engine_file);
    if (fe_file != 0) begin
      $fclose(fe_file);
      $fclose(eq_file);
      $fclose(seq_file);
      $fclose(defect_file);
      $fclose(sector_file);
      $fclose(write_file);
    end
  end

  always @(posedge i_clk) begin
    logic signed [FE_W-1:0] fe_value;
    logic signed [EQ_W-1:0] eq_value;
    sector_start_t start;
    sector_end_t finish;
    buf_write_t write;

    if (tb_top.u_dut.clear) $fdisplay(clear_file, "%0d", cycle);

    // Context issue and done
    if (engine_file != 0) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (tb_top.u_dut.issue_valid[lane]) begin
          $fdisplay(engine_file, "%0d I %0d %0d %0d %0d", cycle, lane, tb_top.u_dut.issue_ctx,
                    tb_top.u_dut.issue_desc.slot, tb_top.u_dut.issue_desc.pass);
        end
        for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
          if (tb_top.u_dut.ctx_done[lane][ctx]) begin
            $fdisplay(engine_file, "%0d D %0d %0d", cycle, lane, ctx);
          end
        end
      end
    end

    if (fe_file != 0) begin
      // Front end
      $fwrite(fe_file, "%0d %0d", cycle, tb_top.u_dut.fe_valid);
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          fe_value = tb_top.u_dut.fe_sample[reader][lane];
          $fwrite(fe_file, " %0d", fe_value);
        end
      end
      $fwrite(fe_file, "\n");

      // Equalizer and timing loop flag
      $fwrite(eq_file, "%0d %0d %0d", cycle, tb_top.u_dut.eq_valid, tb_top.u_dut.eq_decision);
      for (int track = 0; track < NUM_TRACKS; track++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          eq_value = tb_top.u_dut.eq_sample[track][lane];
          $fwrite(eq_file, " %0d", eq_value);
        end
      end
      for (int track = 0; track < NUM_TRACKS; track++) begin
        $fwrite(eq_file, " %0d", tb_top.u_dut.eq_var[track]);
      end
      for (int track = 0; track < NUM_TRACKS; track++) begin
        $fwrite(eq_file, " %0d", tb_top.u_dut.eq_mse[track]);
      end
      $fwrite(eq_file, " %0d\n", tb_top.u_dut.lock_lost);

      // Sequencer
      $fdisplay(seq_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                tb_top.u_dut.cmd_pop, tb_top.u_dut.seq.active, tb_top.u_dut.seq.mode,
                tb_top.u_dut.seq.slot, tb_top.u_dut.seq.preamble, tb_top.u_dut.seq.data,
                tb_top.u_dut.seq.sync_pulse, tb_top.u_dut.seq.end_pulse, tb_top.u_dut.seq.nbr_use,
                tb_top.u_dut.seq.seed_set, tb_top.u_dut.seq.step);

      // Defect monitor
      $fdisplay(defect_file, "%0d %0d %0d %0d %0d %0d", cycle, tb_top.u_dut.loop_hold,
                tb_top.u_dut.erase, tb_top.u_dut.reader_failed, tb_top.u_dut.fallback,
                tb_top.u_dut.defect_event);

      // Sector records
      if (tb_top.u_dut.sector_start_valid) begin
        start = tb_top.u_dut.sector_start;
        $fdisplay(sector_file, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, start.slot,
                  start.cmd.tag, start.epoch, start.nbr_in_time, start.var_sync[0],
                  start.var_sync[1], start.var_sync[2], start.edge_bits.pre, start.edge_bits.post);
      end
      if (tb_top.u_dut.sector_end_valid) begin
        finish = tb_top.u_dut.sector_end;
        $fdisplay(
            sector_file,
            "E %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            cycle, finish.slot, finish.end_step, finish.sync_fail, finish.abort_lock,
            finish.abort_servo, finish.abort_overflow, finish.abort_read_gate, finish.var_end[0],
            finish.var_end[1], finish.var_end[2], finish.mse[0], finish.mse[1], finish.mse[2],
            finish.sync_miss, finish.reader_failed, finish.sync_offset, finish.erased_steps,
            finish.defect_events, finish.sync_retries);
      end

      // Buffer writes
      if (tb_top.u_dut.buf_write_valid) begin
        write = tb_top.u_dut.buf_write;
        $fwrite(write_file, "%0d %0d %0d %0d", cycle, write.slot, write.step, write.erase);
        for (int track = 0; track < NUM_TRACKS; track++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            eq_value = write.sample[track][lane];
            $fwrite(write_file, " %0d", eq_value);
          end
        end
        $fwrite(write_file, "\n");
      end
    end
    if (cycle % tb_pkg::FLUSH_CYCLES == 0) begin
      $fflush(clear_file);
      if (engine_file != 0) $fflush(engine_file);
    end
    cycle <= cycle + 1;
  end

endmodule
