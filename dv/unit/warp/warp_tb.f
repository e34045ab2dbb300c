rtl/pkg/asw_pkg.sv
rtl/pkg/asw_axi_pkg.sv
rtl/pkg/asw_seg_pkg.sv
-f rtl/common/common.f
-f rtl/warp/warp.f
dv/unit/warp/tb_asw_warp.sv
