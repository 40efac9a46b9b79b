rtl/sbr_pkg.sv
rtl/sbr_frontend_lane.sv
rtl/sbr_frontend.sv
