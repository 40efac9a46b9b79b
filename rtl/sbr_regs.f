rtl/sbr_pkg.sv
rtl/sbr_capture_pkg.sv
rtl/sbr_fifo.sv
rtl/sbr_ram_sp.sv
rtl/sbr_regs_prep.sv
rtl/sbr_regs.sv
