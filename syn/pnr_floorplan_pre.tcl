# The reset is one unbuffered net of high fanout until placement buffers it.
# Keep it out of the floorplan's timing repair, which would only upsize its loads.
set_false_path -from [get_ports i_rst_n]
