# Ports and the reset are timed against the clock tree from here on

# Port delays move to the clock pin of one register
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
unset_input_delay -clock core_clock [all_inputs]
unset_output_delay -clock core_clock [all_outputs]
source $::env(SDC_FILE)

unset_path_exceptions -from [get_ports i_rst_n]
