rtl/out/asw_out_tracker.sv
rtl/out/asw_out_strip.sv
