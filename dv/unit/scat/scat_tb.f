rtl/pkg/asw_pkg.sv
rtl/pkg/asw_axi_pkg.sv
rtl/pkg/asw_seg_pkg.sv
-f rtl/common/common.f
-f rtl/scat/scat.f
dv/unit/common/asw_recip_model_pkg.sv
dv/unit/common/asw_unit_mem_pkg.sv
dv/unit/common/asw_unit_mem.sv
dv/unit/scat/tb_asw_scat.sv
-f dv/coverage/scat.f
