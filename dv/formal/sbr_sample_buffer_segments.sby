# A segment is on at most one map, and the free list and the maps together
# hold every segment exactly once, at the SBR_SMALL sizes
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 9
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang -DSBR_SMALL -DFORMAL sbr_pkg.sv sbr_sample_buffer_segments.sv --top sbr_sample_buffer_segments
prep -top sbr_sample_buffer_segments

[files]
../../rtl/sbr_pkg.sv
../../rtl/sbr_sample_buffer_segments.sv
