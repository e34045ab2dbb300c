rtl/out/asw_out_strip.sv
