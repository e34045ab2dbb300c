# Ports and the reset are timed against the clock tree from here on

# Port delays move to the clock pin of one register
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
unset_input_delay -clock core_clock [all_inputs]
unset_output_delay -clock core_clock [all_outputs]
source [file join [file dirname [info script]] asw.sdc]

unset_path_exceptions -from [get_ports i_rst_n]
