# Time the reset again from placement on, before the floorplan writes its SDC
unset_path_exceptions -from [get_ports i_rst_n]
