dv/formal/asw_axi_tracker_check.sv
dv/formal/asw_axi_tracker_bind.sv
dv/formal/asw_axi_limits_check.sv
dv/formal/asw_axi_limits_bind.sv
dv/formal/asw_axi_bounce_check.sv
dv/formal/asw_axi_bounce_bind.sv
dv/formal/asw_axi_tag_queue_check.sv
dv/formal/asw_axi_tag_queue_bind.sv
