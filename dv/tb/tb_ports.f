dv/tb/asw_tb_probe_pkg.sv
dv/tb/asw_axi_mem.sv
dv/tb/asw_apb_bfm.sv
dv/tb/asw_stream_sink.sv
dv/tb/asw_quota_check.sv
dv/tb/asw_stop_check.sv
dv/tb/asw_tb.sv
