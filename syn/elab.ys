# Full-size elaboration
read_slang -f rtl/sbr_top.f --top sbr_top
script syn/elab_checks.ys
