dv/coverage/asw_out_stream_cover.sv
dv/coverage/asw_out_stream_write_cover.sv
dv/coverage/asw_out_stream_cover_bind.sv
