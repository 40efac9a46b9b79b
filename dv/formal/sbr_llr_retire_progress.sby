# LLR retirement at the SBR_SMALL sizes: with TREADY low for at most 36 of
# the counted cycles, a ready window leaves within 58 cycles, k-induction
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSBR_SMALL -DFORMAL -DSBR_RETIRE_PROGRESS sbr_pkg.sv sbr_llr_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_llr_retire.sv sbr_llr_retire_check.sv sbr_llr_retire_formal.sv --top sbr_llr_retire_formal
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
