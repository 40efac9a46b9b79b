rtl/sbr_pkg.sv
rtl/sbr_fifo.sv
rtl/sbr_ram_1r1w.sv
rtl/sbr_llr_pkg.sv
rtl/sbr_llr_lane.sv
rtl/sbr_llr_retire.sv
rtl/sbr_llr_apr.sv
rtl/sbr_llr.sv
