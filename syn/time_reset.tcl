# Time the reset from the clock tree on, once placement has buffered it
unset_path_exceptions -from [get_ports i_rst_n]
