# Reduced-size elaboration, macro models as black boxes, hierarchy kept
read_slang --keep-hierarchy -DSBR_SMALL -f rtl/sbr_top.f -f dv/macros/macros.f --top sbr_top
blackbox fakeram7_* fakeregfile_*
script syn/elab_checks.ys
