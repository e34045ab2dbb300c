-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/dep/dep.f
dv/unit/common/asw_recip_model_pkg.sv
dv/unit/common/asw_unit_mem_pkg.sv
dv/unit/common/asw_unit_mem.sv
dv/unit/dep/tb_asw_dep.sv
-f dv/coverage/dep.f
