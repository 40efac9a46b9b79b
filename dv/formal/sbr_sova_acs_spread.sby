# ACS path-metric spread below half the modulo range in each trellis, by
# k-induction and to a bound
[tasks]
two_track two prove
one_track one prove
two_track_bounded two bounded
one_track_bounded one bounded

[options]
prove: mode prove
prove: depth 1
bounded: mode bmc
bounded: depth 8
multiclock on
prove: timeout 600
bounded: timeout 300

[engines]
smtbmc yices

[script]
read_verilog -formal sbr_formal_clock.v
read_slang -USYNTHESIS sbr_clock_gate.sv sbr_clock_gate_check.sv
two: read_slang -DSBR_SMALL -DFORMAL sbr_pkg.sv sbr_sova_pkg.sv sbr_sova_acs.sv sbr_sova_acs_spread_check.sv sbr_sova_acs_spread_formal.sv --top sbr_sova_acs_spread_formal
one: read_slang -DSBR_SMALL -DFORMAL -DSBR_SPREAD_ONE_TRACK sbr_pkg.sv sbr_sova_pkg.sv sbr_sova_acs.sv sbr_sova_acs_spread_check.sv sbr_sova_acs_spread_formal.sv --top sbr_sova_acs_spread_formal
prep -top sbr_sova_acs_spread_formal

[files]
sbr_formal_clock.v
../../rtl/sbr_pkg.sv
../../rtl/sbr_sova_pkg.sv
../../rtl/sbr_clock_gate.sv
sbr_clock_gate_check.sv
../../rtl/sbr_sova_acs.sv
sbr_sova_acs_spread_check.sv
sbr_sova_acs_spread_formal.sv
