# Reduced-size elaboration, flattened by the frontend (macro models included),
# so that a loop through the ports of two modules is found here
read_slang -DSBR_SMALL -f rtl/sbr_top.f -f dv/macros/macros.f --top sbr_top
script syn/elab_checks.ys
