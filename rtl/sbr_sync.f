rtl/sbr_pkg.sv
rtl/sbr_fifo.sv
rtl/sbr_sync_detect.sv
rtl/sbr_sync_soft.sv
rtl/sbr_sync_writer.sv
rtl/sbr_sync_seq.sv
rtl/sbr_sync.sv
