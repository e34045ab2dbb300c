# Reset left untimed until the clock tree
# The reset is one unbuffered net of thousands of loads until placement
# repairs it, so its paths would swamp the timing of floorplan and placement.
# The clock tree hook (clock_tree_timing.tcl) removes this again, and every
# later step times the reset with the delays of asw.sdc.
set_false_path -from [get_ports i_rst_n]
