# ACS path-metric spread below half the modulo range in each trellis, by
# k-induction
[tasks]
two_track two
one_track one

[options]
mode prove
depth 1
multiclock on
timeout 600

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
