# Buffer segment ownership at the SBR_SMALL sizes, k-induction. Bitwuzla
# closes the induction step, where Yices and Boolector did not finish it.
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSBR_SMALL -DFORMAL sbr_pkg.sv sbr_sample_buffer_segments.sv sbr_sample_buffer_segments_check.sv --top sbr_sample_buffer_segments
prep -top sbr_sample_buffer_segments

[files]
../../rtl/sbr_pkg.sv
../../rtl/sbr_sample_buffer_segments.sv
sbr_sample_buffer_segments_check.sv
