rtl/sbr_pkg.sv
rtl/sbr_bmu_pkg.sv
rtl/sbr_bmu_weight.sv
rtl/sbr_bmu_fetch.sv
rtl/sbr_bmu_metric.sv
rtl/sbr_bmu_lane.sv
rtl/sbr_bmu.sv
