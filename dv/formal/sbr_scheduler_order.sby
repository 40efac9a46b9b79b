# Windows issued and handed to retirement once each and in order, and an issue
# within the progress bound, at the SBR_SMALL sizes, k-induction
[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DSBR_SMALL -DFORMAL sbr_pkg.sv sbr_scheduler_tiler.sv sbr_scheduler_issue.sv sbr_scheduler_order_formal.sv --top sbr_scheduler_order_formal
prep -top sbr_scheduler_order_formal

[files]
../../rtl/sbr_pkg.sv
../../rtl/sbr_scheduler_tiler.sv
../../rtl/sbr_scheduler_issue.sv
sbr_scheduler_order_formal.sv
