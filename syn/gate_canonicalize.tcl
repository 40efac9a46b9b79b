# Merge identical module copies before synthesis
# The slang frontend gives every instance its own copy of its module, so
# without this the reduced top's 224 reliability updates are mapped 224 times.
set copies $::env(RESULTS_DIR)/gate_copies.rtlil
set merged $::env(RESULTS_DIR)/gate_merged.rtlil
write_rtlil $copies
puts [exec $::env(PYTHON_EXE) [file join [file dirname [info script]] gate_dedup.py] \
  $copies $merged 2>@1]
design -reset
read_rtlil $merged
hierarchy -check -top $::env(DESIGN_NAME)
file delete $copies $merged
