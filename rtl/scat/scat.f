rtl/scat/asw_scat_pkg.sv
rtl/scat/asw_scat_fetch.sv
rtl/scat/asw_scat_parallax.sv
rtl/scat/asw_scat_splat.sv
rtl/scat/asw_scat_fill.sv
rtl/scat/asw_scat_write.sv
rtl/scat/asw_scat_ctrl.sv
rtl/scat/asw_scat.sv
