# LLR retirement at the SBR_SMALL sizes: every window handed over leaves the
# stream once, whole and in handover order within its pass class, k-induction
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSBR_SMALL -DFORMAL sbr_pkg.sv sbr_llr_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_llr_retire.sv sbr_llr_retire_check.sv sbr_llr_retire_formal.sv --top sbr_llr_retire_formal
prep -top sbr_llr_retire_formal
memory_map
opt -fast

[files]
../../rtl/sbr_pkg.sv
../../rtl/sbr_llr_pkg.sv
../../rtl/sbr_fifo.sv
sbr_formal_ram_1r1w.sv
../../rtl/sbr_llr_retire.sv
sbr_llr_retire_check.sv
sbr_llr_retire_formal.sv
