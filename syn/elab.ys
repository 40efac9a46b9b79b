# Full-size elaboration, macro models as black boxes. The full-size build is
# checked for latches here. The loop, undriven and multiple-driver check runs
# on the reduced build (syn/elab_small.ys), because on the full-size netlist it
# takes more than 25 minutes.
read_slang --keep-hierarchy -f rtl/sbr_top.f -f dv/macros/macros.f --top sbr_top
blackbox fakeram7_* fakeregfile_*
hierarchy -check -top sbr_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
