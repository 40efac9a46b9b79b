# Full-size elaboration, with the macro models read as black boxes
read_slang -f rtl/sbr_top.f -f dv/macros/macros.f --top sbr_top
blackbox fakeram7_* fakeregfile_*
script syn/elab_checks.ys
