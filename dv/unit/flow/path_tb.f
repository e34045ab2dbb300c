-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/grad/grad.f
-f rtl/flow/flow.f
dv/unit/common/asw_unit_mem_pkg.sv
dv/unit/common/asw_unit_mem.sv
dv/unit/flow/tb_asw_flow_path.sv
-f dv/coverage/flow.f
