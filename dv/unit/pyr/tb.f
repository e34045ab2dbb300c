-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/pyr/pyr.f
dv/unit/common/asw_unit_mem_pkg.sv
dv/unit/common/asw_unit_mem.sv
dv/unit/pyr/tb_asw_pyr.sv
