rtl/pyr/asw_pyr_pkg.sv
rtl/pyr/asw_pyr_ctrl.sv
rtl/pyr/asw_pyr_read.sv
rtl/pyr/asw_pyr_filter.sv
rtl/pyr/asw_pyr_write.sv
rtl/pyr/asw_pyr.sv
