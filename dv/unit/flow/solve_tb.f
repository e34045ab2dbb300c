-f rtl/pkg.f
-f rtl/common/common.f
rtl/flow/asw_flow_delay.sv
rtl/flow/asw_flow_mul.sv
rtl/flow/asw_flow_isqrt.sv
rtl/flow/asw_flow_solve.sv
dv/unit/common/asw_recip_model_pkg.sv
dv/unit/flow/tb_asw_flow_solve.sv
-f dv/coverage/flow.f
