rtl/sbr_pkg.sv
rtl/sbr_equalizer_pkg.sv
rtl/sbr_equalizer_track.sv
rtl/sbr_equalizer.sv
