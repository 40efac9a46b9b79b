dv/cover/tb_cover_sync.sv
dv/cover/tb_cover_defect.sv
dv/cover/tb_cover_fallback.sv
dv/cover/tb_cover_bmu_lane.sv
dv/cover/tb_cover_scheduler.sv
dv/cover/tb_cover_llr.sv
dv/cover/tb_cover_axi.sv
dv/cover/tb_cover_capture.sv
dv/cover/tb_cover_regs.sv
dv/cover/tb_cover_top.sv
dv/cover/tb_cover_bind.sv
