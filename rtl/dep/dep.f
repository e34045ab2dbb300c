rtl/dep/asw_dep_pkg.sv
rtl/dep/asw_dep_ctrl.sv
rtl/dep/asw_dep_read.sv
rtl/dep/asw_dep_convert.sv
rtl/dep/asw_dep_write.sv
rtl/dep/asw_dep.sv
