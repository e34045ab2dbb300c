-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/tc/tc.f
dv/unit/tc/tb_asw_tc.sv
-f dv/coverage/tc.f
