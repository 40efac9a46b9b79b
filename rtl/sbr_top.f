rtl/sbr_pkg.sv
rtl/sbr_capture_pkg.sv
rtl/sbr_bmu_pkg.sv
rtl/sbr_equalizer_pkg.sv
rtl/sbr_llr_pkg.sv
rtl/sbr_sova_pkg.sv
rtl/sbr_axi.sv
rtl/sbr_axi_nbr_buffer.sv
rtl/sbr_axi_stream.sv
rtl/sbr_bmu.sv
rtl/sbr_bmu_fetch.sv
rtl/sbr_bmu_lane.sv
rtl/sbr_bmu_metric.sv
rtl/sbr_bmu_weight.sv
rtl/sbr_capture.sv
rtl/sbr_capture_fifo.sv
rtl/sbr_capture_write.sv
rtl/sbr_clock_gate.sv
rtl/sbr_defect.sv
rtl/sbr_defect_reader.sv
rtl/sbr_defect_span.sv
rtl/sbr_equalizer.sv
rtl/sbr_equalizer_track.sv
rtl/sbr_fifo.sv
rtl/sbr_frontend.sv
rtl/sbr_frontend_lane.sv
rtl/sbr_llr.sv
rtl/sbr_llr_apr.sv
rtl/sbr_llr_lane.sv
rtl/sbr_llr_retire.sv
rtl/sbr_ram_1r1w.sv
rtl/sbr_ram_sp.sv
rtl/sbr_regs.sv
rtl/sbr_regs_prep.sv
rtl/sbr_sample_buffer.sv
rtl/sbr_sample_buffer_banks.sv
rtl/sbr_sample_buffer_fifo.sv
rtl/sbr_sample_buffer_segments.sv
rtl/sbr_sample_buffer_write.sv
rtl/sbr_scheduler.sv
rtl/sbr_scheduler_decisions.sv
rtl/sbr_scheduler_issue.sv
rtl/sbr_scheduler_sector_table.sv
rtl/sbr_scheduler_status.sv
rtl/sbr_scheduler_tiler.sv
rtl/sbr_sova_acs.sv
rtl/sbr_sova_best.sv
rtl/sbr_sova_engine.sv
rtl/sbr_sova_path.sv
rtl/sbr_sova_rel_update.sv
rtl/sbr_sync.sv
rtl/sbr_sync_detect.sv
rtl/sbr_sync_soft.sv
rtl/sbr_sync_writer.sv
rtl/sbr_sync_seq.sv
rtl/sbr_timing.sv
rtl/sbr_timing_zps.sv
rtl/sbr_top.sv
