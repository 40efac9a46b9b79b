dv/tb/tb_pkg.sv
dv/tb/tb_afe.sv
dv/tb/tb_apb_host.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_decoder.sv
dv/tb/tb_monitor.sv
dv/tb/tb_checks.sv
dv/tb/tb_trace.sv
dv/tb/tb_script.sv
dv/tb/tb_top.sv
dv/formal/sbr_llr_retire_check.sv
dv/formal/sbr_llr_retire_bind.sv
