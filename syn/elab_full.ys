# One unit of the full-size design, read by make elab-full, macro models as black boxes
blackbox fakeram7_* fakeregfile_*
script syn/elab_checks.ys
