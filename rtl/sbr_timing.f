rtl/sbr_pkg.sv
rtl/sbr_equalizer_pkg.sv
rtl/sbr_timing_zps.sv
rtl/sbr_timing.sv
