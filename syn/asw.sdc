# Anandpur-ASW timing constraints, ASAP7 units (ps)
set period 1740
create_clock -name core_clock -period $period [get_ports i_clk]

# Port delays are given against a virtual copy of the clock. The layout aligns
# it with this block's own clock tree, because the neighbouring units sit on
# the same tree and see the same insertion delay.
create_clock -name port_clock -period $period
set_clock_uncertainty 50 [get_clocks {core_clock port_clock}]

set inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

# Ports are registered on the other side; give them 40% of the period
set_input_delay -max [expr {0.4 * $period}] -clock port_clock $inputs
set_input_delay -min 20 -clock port_clock $inputs
set_output_delay -max [expr {0.4 * $period}] -clock port_clock [all_outputs]
set_output_delay -min 20 -clock port_clock [all_outputs]

# The reset comes from a synchronizer register beside the block
set_input_delay -max [expr {0.1 * $period}] -clock port_clock [get_ports i_rst_n]
set_input_delay -min 20 -clock port_clock [get_ports i_rst_n]

# The reset is one unbuffered net of thousands of loads until placement
# repairs it, so its paths are left untimed until then. The layout's clock
# tree step removes this exception (syn/time_reset.tcl), and every later step
# times the reset with the delays above.
set_false_path -from [get_ports i_rst_n]
