# Anandpur-ASW timing constraints, ASAP7 units (ps)
set period 1739
create_clock -name core_clock -period $period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays count from the clock edge. Once the layout names a register
# clock pin of the block in port_reference, they count from that pin instead,
# so the ports see the same clock tree as the registers at every corner. The
# neighbouring units sit on the same tree.
# make synth has no clock tree to refer to, so it sets port_clock_virtual and
# the ports count from a virtual clock of the same period, which the estimate
# of synthesis gives no tree delay: the ports then see the registers' clock, as
# the reference pin gives them in the layout.
set port_timing [list -clock core_clock]
if {[info exists port_reference]} {
  lappend port_timing -reference_pin $port_reference
} elseif {[info exists port_clock_virtual]} {
  create_clock -name port_clock -period $period
  set_clock_uncertainty 50 [get_clocks port_clock]
  set port_timing [list -clock port_clock]
}

# Shares of the period at unit boundaries
#
# Each unit is laid out alone, so a port's delay stands for the unit on the far
# side. We give each port the share of the period that its own block may spend
# on it: an output's share is its register-to-port time, an input's share its
# port-to-register time, and the delay is the rest of the period. A path from
# a register of one unit to a register of the next therefore fits the period
# when the output's share, the share of any logic of asw_core on the net and
# the input's share add up to at most one. Outputs come from registers through
# little logic and inputs carry most of it, so outputs take 40% and inputs 60%.
# A path from an input straight to an output of a block gets the input's and
# the output's shares less one, which is nothing by default, so every such
# path is listed below with the shares of the whole chain.
set output_share 0.4
set input_share 0.6

# Ports that take another share, as {marker port share}. The marker is a port
# that only that unit has, so a rule holds in that unit's block and in a top
# that has the same port. Each group is one chain across the core, and
# boundary_nets below names the nets that the check adds up.
set port_shares {
  {o_start_valid o_start 0.2}
  {o_start_valid o_start_ready 0.45}
  {o_start_valid o_give_up_ctx 0.3}
  {o_start_valid i_start_ready 0.55}
  {o_start_valid i_complete_valid 0.5}
  {o_start_valid i_complete 0.5}
  {o_start_valid i_ctx_draining 0.5}
  {o_start_valid i_job_info 0.63}
  {o_start_valid i_unit_waiting 0.5}
  {o_tc_req_valid i_start 0.8}
  {o_tc_req_valid i_redo_busy 0.75}
  {o_tc_req_valid i_redo_valid 0.75}
  {o_tc_req_valid i_input_held 0.75}
  {o_tc_req_valid o_start_ready 0.45}
  {o_tc_req_valid o_give_up_valid 0.3}
  {o_tc_req_valid o_discard_ready 0.3}
  {o_tc_req_valid i_pix_ready 0.5}
  {o_tc_req_valid i_stop 0.8}
  {o_redo_busy o_redo_busy 0.25}
  {o_redo_busy o_redo_valid 0.25}
  {o_redo_busy o_input_held 0.25}
  {o_redo_busy o_discard_ready 0.3}
  {o_redo_busy o_complete_valid 0.2}
  {o_redo_busy i_give_up_valid 0.7}
  {o_redo_busy i_run_start_valid 0.45}
  {o_redo_busy i_pixel_valid 0.5}
  {o_redo_busy i_stop 0.8}
  {o_tvalid i_start_ready 0.55}
  {o_tvalid i_other_complete 0.8}
  {o_tvalid i_pixel_valid 0.5}
  {o_tvalid i_watchdog 0.8}
  {o_tvalid o_watchdog_event 0.8}
  {o_tvalid i_grant_channel 0.8}
  {o_tvalid o_grant_ready 0.8}
  {o_tvalid i_start 0.8}
  {o_tvalid i_stop 0.8}
  {o_prdata o_stop 0.2}
  {o_prdata o_stream_watchdog 0.2}
  {o_prdata i_stream_watchdog_event 0.2}
  {o_prdata i_unit_busy 0.5}
  {o_prdata o_rd_req 0.45}
  {o_prdata o_wr_req 0.45}
  {o_prdata o_job_info 0.37}
  {o_prdata i_wr_beat_ready 0.45}
  {o_arvalid i_give_up 0.6}
  {o_arvalid i_rd_req 0.55}
  {o_arvalid i_wr_req 0.55}
  {o_arvalid o_wr_beat_ready 0.55}
  {o_arvalid i_stop 0.8}
  {o_grad_stop i_grad_idle 0.8}
  {o_grad_stop i_grad_result_valid 0.45}
  {o_grad_stop i_start 0.8}
  {o_grad_stop i_stop 0.8}
  {o_grad_stop i_wr_beat_ready 0.45}
  {o_jtile_rd_req_valid o_idle 0.2}
  {o_jtile_rd_req_valid o_result_valid 0.55}
  {o_jtile_rd_req_valid i_stop 0.6}
  {o_rsp_texels i_stop 0.8}
  {i_pyramid_job i_start 0.8}
  {i_pyramid_job i_stop 0.8}
  {i_pyramid_job i_wr_beat_ready 0.45}
  {i_scatter_job i_start 0.8}
  {i_scatter_job i_stop 0.8}
  {i_scatter_job o_discard_ready 0.3}
  {i_scatter_job i_wr_beat_ready 0.45}
  {i_depth_job i_start 0.8}
  {i_depth_job i_stop 0.8}
  {i_depth_job i_wr_beat_ready 0.45}
}
# The strip writer's i_wr_beat_ready joins the engine's o_wr_beat_ready too
lappend port_shares {o_redo_busy i_wr_beat_ready 0.45}

# The nets that cross a boundary with other than the default shares, as
# {driving marker, port, receiving marker, port, share of the logic between}.
# Logic of asw_core between two units (an OR of busy flags, the gates of a
# give-up, the choice of the strip writer or the stream) takes a tenth of the
# period. The command processor's i_unit_busy and the scheduler's
# i_ctx_draining, i_unit_waiting and i_complete take ORs and selects of several
# units' outputs.
set boundary_nets {
  {o_start_valid o_start o_tc_req_valid i_start 0}
  {o_start_valid o_start o_tvalid i_start 0}
  {o_start_valid o_start o_grad_stop i_start 0}
  {o_start_valid o_start i_pyramid_job i_start 0}
  {o_start_valid o_start i_scatter_job i_start 0}
  {o_start_valid o_start i_depth_job i_start 0}
  {o_redo_busy o_redo_busy o_tc_req_valid i_redo_busy 0}
  {o_redo_busy o_redo_valid o_tc_req_valid i_redo_valid 0}
  {o_redo_busy o_input_held o_tc_req_valid i_input_held 0}
  {o_tc_req_valid o_start_ready o_start_valid i_start_ready 0}
  {o_tc_req_valid o_start_ready o_tvalid i_start_ready 0}
  {o_tc_req_valid o_start_ready o_redo_busy i_run_start_valid 0.1}
  {o_start_valid o_start_valid o_redo_busy i_run_start_valid 0.1}
  {o_tc_req_valid o_give_up_valid o_redo_busy i_give_up_valid 0}
  {o_redo_busy o_restart_valid o_tc_req_valid i_restart_valid 0}
  {o_prdata o_stop o_tc_req_valid i_stop 0}
  {o_grad_stop o_grad_stop o_jtile_rd_req_valid i_stop 0}
  {o_jtile_rd_req_valid o_result_valid o_grad_stop i_grad_result_valid 0}
  {o_jtile_rd_req_valid o_idle o_grad_stop i_grad_idle 0}
  {o_grad_stop o_ctx_busy o_prdata i_unit_busy 0.1}
  {o_grad_stop o_ctx_busy o_start_valid i_ctx_draining 0.1}
  {o_tc_req_valid o_ctx_busy o_start_valid i_ctx_draining 0.1}
  {o_tvalid o_ctx_busy o_start_valid i_ctx_draining 0.1}
  {o_start_valid o_unit_busy o_prdata i_unit_busy 0.1}
  {o_tc_req_valid o_ctx_busy o_prdata i_unit_busy 0.1}
  {o_tvalid o_ctx_busy o_prdata i_unit_busy 0.1}
  {o_arvalid o_unit_pending o_start_valid i_ctx_draining 0.1}
  {i_scatter_job o_ctx_pending o_start_valid i_ctx_draining 0.1}
  {i_depth_job o_ctx_pending o_start_valid i_ctx_draining 0.1}
  {o_redo_busy o_ctx_pending o_start_valid i_ctx_draining 0.1}
  {o_arvalid o_unit_waiting o_start_valid i_unit_waiting 0.1}
  {o_redo_busy o_ctx_stalled o_start_valid i_unit_waiting 0.1}
  {o_grad_stop o_ctx_stalled o_start_valid i_unit_waiting 0.1}
  {o_start_valid o_give_up_ctx o_arvalid i_give_up 0.1}
  {o_tc_req_valid o_discard_ready o_arvalid i_give_up 0.1}
  {o_redo_busy o_redo_valid o_arvalid i_give_up 0.1}
  {o_redo_busy o_discard_ready o_arvalid i_give_up 0.1}
  {i_scatter_job o_discard_ready o_arvalid i_give_up 0.1}
  {o_tvalid o_pixel_ready o_tc_req_valid i_pix_ready 0.1}
  {o_redo_busy o_pixel_ready o_tc_req_valid i_pix_ready 0.1}
  {o_prdata o_warp_job o_tc_req_valid i_pix_ready 0.1}
  {o_tc_req_valid o_pix o_tc_req_valid i_pix_ready 0.1}
  {o_tc_req_valid o_pix_valid o_redo_busy i_pixel_valid 0.1}
  {o_tc_req_valid o_pix_valid o_tvalid i_pixel_valid 0.1}
  {o_tc_req_valid o_pix o_redo_busy i_pixel_valid 0.1}
  {o_tc_req_valid o_pix o_tvalid i_pixel_valid 0.1}
  {o_prdata o_warp_job o_redo_busy i_pixel_valid 0.1}
  {o_prdata o_warp_job o_tvalid i_pixel_valid 0.1}
  {o_redo_busy o_complete_valid o_tvalid i_other_complete 0}
  {o_redo_busy o_complete_valid o_start_valid i_complete_valid 0.1}
  {o_redo_busy o_complete o_start_valid i_complete 0.1}
  {o_tvalid o_complete_valid o_start_valid i_complete_valid 0.1}
  {o_tvalid o_complete o_start_valid i_complete 0.1}
  {o_prdata o_stream_watchdog o_tvalid i_watchdog 0}
  {o_tvalid o_watchdog_event o_prdata i_stream_watchdog_event 0}
  {o_prdata o_job_info o_start_valid i_job_info 0}
  {o_prdata o_rd_req o_arvalid i_rd_req 0}
  {o_prdata o_wr_req o_arvalid i_wr_req 0}
  {o_arvalid o_wr_beat_ready o_prdata i_wr_beat_ready 0}
  {o_arvalid o_wr_beat_ready o_redo_busy i_wr_beat_ready 0}
  {o_arvalid o_wr_beat_ready o_grad_stop i_wr_beat_ready 0}
  {o_arvalid o_wr_beat_ready i_pyramid_job i_wr_beat_ready 0}
  {o_arvalid o_wr_beat_ready i_scatter_job i_wr_beat_ready 0}
  {o_arvalid o_wr_beat_ready i_depth_job i_wr_beat_ready 0}
}

# The defaults and every listed net must fit the period, and the clock must
# reach 575 MHz. A constraint file that breaks these stops every tool that
# reads it. The hooks of the layout source this file inside procedures, so it
# keeps to plain variables.
if {$period * 575 > 1e6} {
  error "asw.sdc: a period of $period ps is slower than 575 MHz"
}
if {$input_share + $output_share > 1.0} {
  error "asw.sdc: default shares add up to more than the period"
}
foreach net $boundary_nets {
  lassign $net out_marker out_port in_marker in_port sum
  set out_share $output_share
  set in_share $input_share
  foreach rule $port_shares {
    lassign $rule marker port share
    if {$marker eq $out_marker && $port eq $out_port} {
      set out_share $share
    }
    if {$marker eq $in_marker && $port eq $in_port} {
      set in_share $share
    }
  }
  set sum [expr {$sum + $out_share + $in_share}]
  if {$sum > 1.0 + 1e-9} {
    error "asw.sdc: $out_port to $in_port takes [expr {round($sum * 100)}]% of the period"
  }
}

# Default delays
set inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -max [expr {(1 - $input_share) * $period}] {*}$port_timing $inputs
set_input_delay -min 20 {*}$port_timing $inputs
set_output_delay -max [expr {(1 - $output_share) * $period}] {*}$port_timing [all_outputs]
set_output_delay -min 20 {*}$port_timing [all_outputs]

# The reset comes from a synchronizer register beside the block
set_input_delay -max [expr {0.1 * $period}] {*}$port_timing [get_ports i_rst_n]
set_input_delay -min 20 {*}$port_timing [get_ports i_rst_n]

# Rules of this block
foreach rule $port_shares {
  lassign $rule marker port share
  if {[llength [get_ports -quiet $marker]] == 0} {
    continue
  }
  set ports [get_ports -quiet [list $port "$port\[*\]"]]
  if {[llength $ports] == 0} {
    continue
  }
  if {[string match i_* $port]} {
    set_input_delay -max [expr {(1 - $share) * $period}] {*}$port_timing $ports
  } else {
    set_output_delay -max [expr {(1 - $share) * $period}] {*}$port_timing $ports
  }
}
