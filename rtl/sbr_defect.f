rtl/sbr_pkg.sv
rtl/sbr_defect_span.sv
rtl/sbr_defect_reader.sv
rtl/sbr_defect.sv
