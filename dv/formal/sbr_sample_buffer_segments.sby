# Buffer segment ownership at the SBR_SMALL sizes: the unit's own assertions
# to a bound, and the full ownership invariants by k-induction
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 7
prove: mode prove
prove: depth 1
timeout 600

[engines]
smtbmc yices

[script]
bmc: read_slang -DSBR_SMALL -DFORMAL sbr_pkg.sv sbr_sample_buffer_segments.sv --top sbr_sample_buffer_segments
prove: read_slang -DSBR_SMALL -DFORMAL sbr_pkg.sv sbr_sample_buffer_segments.sv sbr_sample_buffer_segments_check.sv --top sbr_sample_buffer_segments
prep -top sbr_sample_buffer_segments

[files]
../../rtl/sbr_pkg.sv
../../rtl/sbr_sample_buffer_segments.sv
sbr_sample_buffer_segments_check.sv
