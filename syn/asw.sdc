# Anandpur-ASW timing constraints, ASAP7 units (ps)
set period 1740
create_clock -name core_clock -period $period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

# Ports are registered on the other side; give them 40% of the period
set_input_delay -max [expr {0.4 * $period}] -clock core_clock $inputs
set_input_delay -min 20 -clock core_clock $inputs
set_output_delay -max [expr {0.4 * $period}] -clock core_clock [all_outputs]
set_output_delay -min 20 -clock core_clock [all_outputs]

# The reset comes from a synchronizer register beside the block
set_input_delay -max [expr {0.1 * $period}] -clock core_clock [get_ports i_rst_n]
set_input_delay -min 20 -clock core_clock [get_ports i_rst_n]
