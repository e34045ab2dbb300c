-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/grad/grad.f
dv/unit/grad/tb_asw_grad.sv
-f dv/coverage/flow.f
