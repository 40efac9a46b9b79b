# ACS path-metric spread by k-induction, on small trellises for CI and at
# full size outside it
[tasks]
two_track small
one_track small
two_track_full full
one_track_full full

[options]
mode prove
depth 2
multiclock on
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal sbr_formal_clock.v
read_slang -USYNTHESIS sbr_clock_gate.sv sbr_clock_gate_check.sv
two_track: read_slang -USYNTHESIS -DSBR_SMALL -DFORMAL -G PAIR=1 -G TRELLIS_W=3 -G LOWER_W=1 -G METRIC_W=6 -G BRANCH_W=3 -G BRANCH_MAX_1T=6 -G BRANCH_MAX_2T=7 sbr_pkg.sv sbr_sova_pkg.sv sbr_sova_acs.sv sbr_sova_acs_spread_check.sv sbr_sova_acs_spread_formal.sv --top sbr_sova_acs_spread_formal
one_track: read_slang -USYNTHESIS -DSBR_SMALL -DFORMAL -G PAIR=0 -G TRELLIS_W=2 -G LOWER_W=1 -G METRIC_W=6 -G BRANCH_W=3 -G BRANCH_MAX_1T=6 -G BRANCH_MAX_2T=7 sbr_pkg.sv sbr_sova_pkg.sv sbr_sova_acs.sv sbr_sova_acs_spread_check.sv sbr_sova_acs_spread_formal.sv --top sbr_sova_acs_spread_formal
two_track_full: read_slang -USYNTHESIS -DSBR_SMALL -DFORMAL -G PAIR=1 sbr_pkg.sv sbr_sova_pkg.sv sbr_sova_acs.sv sbr_sova_acs_spread_check.sv sbr_sova_acs_spread_formal.sv --top sbr_sova_acs_spread_formal
one_track_full: read_slang -USYNTHESIS -DSBR_SMALL -DFORMAL -G PAIR=0 sbr_pkg.sv sbr_sova_pkg.sv sbr_sova_acs.sv sbr_sova_acs_spread_check.sv sbr_sova_acs_spread_formal.sv --top sbr_sova_acs_spread_formal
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
