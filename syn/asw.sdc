# Anandpur-ASW timing constraints, ASAP7 units (ps)
set period 1740
create_clock -name core_clock -period $period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays count from the clock edge. Once the layout names a register
# clock pin of the block in port_reference, they count from that pin instead,
# so the ports see the same clock tree as the registers at every corner. The
# neighbouring units sit on the same tree.
set port_timing [list -clock core_clock]
if {[info exists port_reference]} {
  lappend port_timing -reference_pin $port_reference
}

set inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

# Each port leaves 40% of the period to the logic on the far side. A submodule
# laid out on its own gets the same budgets at ports that are internal nets of
# its unit, which assumes that its neighbours spend no more than that between
# their registers and the port. A path from an input straight to an output is
# left 20% of the period.
set_input_delay -max [expr {0.4 * $period}] {*}$port_timing $inputs
set_input_delay -min 20 {*}$port_timing $inputs
set_output_delay -max [expr {0.4 * $period}] {*}$port_timing [all_outputs]
set_output_delay -min 20 {*}$port_timing [all_outputs]

# The reset comes from a synchronizer register beside the block
set_input_delay -max [expr {0.1 * $period}] {*}$port_timing [get_ports i_rst_n]
set_input_delay -min 20 {*}$port_timing [get_ports i_rst_n]

# Exceptions, each from the specification's timing
#
# The grant handshake of the stream chapter answers its channel in the same
# cycle, because o_grant_ready picks the registered full flag of
# i_grant_channel. The display controller drives the channel from a register
# and takes ready straight into one, so this port pair gets a fifth of the
# period on each side instead of 40%. Only the stream variant and its stream
# output block have these ports.
set grant_channel [get_ports -quiet {i_grant_channel*}]
if {[llength $grant_channel] > 0} {
  set_input_delay -max [expr {0.2 * $period}] {*}$port_timing $grant_channel
  set_output_delay -max [expr {0.2 * $period}] {*}$port_timing [get_ports o_grant_ready]
}

# The stream chapter sets IRQ_STATUS.STREAM_WATCHDOG in the cycle after the
# stall count reaches STREAM_WATCHDOG, so o_watchdog_event sets the interrupt
# flag register directly, and i_watchdog comes straight from that
# configuration register. Like the grant pair, these ports get a fifth of the
# period on each side.
set watchdog [get_ports -quiet {i_watchdog*}]
if {[llength $watchdog] > 0} {
  set_input_delay -max [expr {0.2 * $period}] {*}$port_timing $watchdog
  set_output_delay -max [expr {0.2 * $period}] {*}$port_timing [get_ports o_watchdog_event]
}
