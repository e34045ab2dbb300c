-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/grad/grad.f
dv/unit/common/asw_unit_mem_pkg.sv
dv/unit/common/asw_unit_mem.sv
dv/unit/grad/tb_asw_grad.sv
-f dv/coverage/flow.f
