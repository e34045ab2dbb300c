rtl/out/asw_out_pixel_input.sv
rtl/out/asw_out_tracker.sv
rtl/out/asw_out_strip_fill.sv
rtl/out/asw_out_strip_address.sv
rtl/out/asw_out_strip_send.sv
rtl/out/asw_out_strip_redo.sv
rtl/out/asw_out_strip_list.sv
rtl/out/asw_out_strip_issue.sv
rtl/out/asw_out_strip.sv
rtl/out/asw_out_stream_pkg.sv
rtl/out/asw_out_stream_write.sv
rtl/out/asw_out_stream_read.sv
rtl/out/asw_out_stream.sv
