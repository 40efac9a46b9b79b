# APB4 register port on the ports of sbr_regs at the SBR_SMALL sizes,
# k-induction. The zone wait and the two-copy run need the harness's helper
# invariants.
[tasks]
reset
wait_states
zone_wait
slverr
read_defined

[options]
mode prove
depth 4
zone_wait: depth 2
read_defined: depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
wait_states: read_slang -DSBR_SMALL -DFORMAL -DSBR_APB_WAIT_STATES sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_sp.sv sbr_regs_prep.sv sbr_regs.sv sbr_regs_apb_check.sv sbr_regs_apb_formal.sv --top sbr_regs_apb_formal
zone_wait: read_slang -DSBR_SMALL -DFORMAL -DSBR_APB_ZONE_HELPERS -DSBR_APB_ZONE_WAIT sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_sp.sv sbr_regs_prep.sv sbr_regs.sv sbr_regs_apb_check.sv sbr_regs_apb_formal.sv --top sbr_regs_apb_formal
reset: read_slang -DSBR_SMALL -DFORMAL -DSBR_APB_RESET sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_sp.sv sbr_regs_prep.sv sbr_regs.sv sbr_regs_apb_check.sv sbr_regs_apb_formal.sv --top sbr_regs_apb_formal
slverr: read_slang -DSBR_SMALL -DFORMAL -DSBR_APB_SLVERR sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_sp.sv sbr_regs_prep.sv sbr_regs.sv sbr_regs_apb_check.sv sbr_regs_apb_formal.sv --top sbr_regs_apb_formal
read_defined: read_slang -DSBR_SMALL -DFORMAL -DSBR_APB_COPY_HELPERS -DSBR_APB_READ_DEFINED sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_sp.sv sbr_regs_prep.sv sbr_regs.sv sbr_regs_apb_check.sv sbr_regs_apb_formal.sv --top sbr_regs_apb_formal
prep -top sbr_regs_apb_formal
memory_map
opt -fast

[files]
../../rtl/sbr_pkg.sv
../../rtl/sbr_capture_pkg.sv
../../rtl/sbr_fifo.sv
sbr_formal_ram_sp.sv
../../rtl/sbr_regs_prep.sv
../../rtl/sbr_regs.sv
sbr_regs_apb_check.sv
sbr_regs_apb_formal.sv
