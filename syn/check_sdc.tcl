# Reads asw.sdc with its timing commands stubbed out, so that the file's own
# checks of the clock and of the shares at unit boundaries run without a design
foreach command {create_clock set_clock_uncertainty set_input_delay set_output_delay} {
  proc $command {args} {}
}
proc get_ports {args} { return {} }
proc get_clocks {args} { return {} }
proc all_inputs {} { return {} }
proc all_outputs {} { return {} }
proc delete_from_list {list items} { return $list }

source [file join [file dirname [info script]] asw.sdc]
puts "asw.sdc: [llength $boundary_nets] boundary nets within the period of $period ps"
