# Windows are issued and handed to retirement once each and in order, and a
# window whose inputs are in is never kept waiting, at the SBR_SMALL sizes: a
# bounded check of 14 cycles and an unbounded PDR proof
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 14
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang -DSBR_SMALL -DFORMAL sbr_pkg.sv sbr_scheduler_tiler.sv sbr_scheduler_issue.sv sbr_scheduler_order_formal.sv --top sbr_scheduler_order_formal
prep -top sbr_scheduler_order_formal

[files]
../../rtl/sbr_pkg.sv
../../rtl/sbr_scheduler_tiler.sv
../../rtl/sbr_scheduler_issue.sv
sbr_scheduler_order_formal.sv
