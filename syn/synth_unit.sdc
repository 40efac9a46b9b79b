# Clock and port budgets of the unit flow, less the reset tree
source [file join [file dirname [info script]] unit.sdc]

# The reset is one unbuffered net until placement builds its tree, so its
# fanout delay means nothing here. It is timed after layout, not at synthesis.
set_false_path -from [get_ports i_rst_n]
