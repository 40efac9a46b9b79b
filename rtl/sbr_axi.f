rtl/sbr_pkg.sv
rtl/sbr_capture_pkg.sv
rtl/sbr_fifo.sv
rtl/sbr_ram_1r1w.sv
rtl/sbr_capture_fifo.sv
rtl/sbr_capture_write.sv
rtl/sbr_capture.sv
rtl/sbr_axi_stream.sv
rtl/sbr_axi_nbr_buffer.sv
rtl/sbr_axi.sv
