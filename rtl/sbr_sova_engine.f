rtl/sbr_pkg.sv
rtl/sbr_sova_pkg.sv
rtl/sbr_clock_gate.sv
rtl/sbr_ram_1r1w.sv
rtl/sbr_sova_rel_update.sv
rtl/sbr_sova_acs.sv
rtl/sbr_sova_path.sv
rtl/sbr_sova_best.sv
rtl/sbr_sova_engine.sv
