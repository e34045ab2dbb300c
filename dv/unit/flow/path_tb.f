-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/grad/grad.f
-f rtl/flow/flow.f
dv/unit/flow/tb_asw_flow_path.sv
-f dv/coverage/flow.f
