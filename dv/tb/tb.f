dv/tb/asw_axi_mem.sv
dv/tb/asw_apb_bfm.sv
dv/tb/asw_stream_sink.sv
dv/tb/asw_tb.sv
-f dv/formal/axi_checks.f
-f dv/formal/sched_checks.f
-f dv/coverage/cover.f
