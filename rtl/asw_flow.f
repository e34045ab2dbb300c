-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/cmd/cmd.f
-f rtl/axi/axi.f
-f rtl/sched/sched.f
-f rtl/tc/tc.f
-f rtl/warp/warp.f
-f rtl/out/out.f
-f rtl/pyr/pyr.f
-f rtl/grad/grad.f
-f rtl/flow/flow.f
-f rtl/scat/scat.f
-f rtl/dep/dep.f
rtl/core/asw_core_flow_path.sv
rtl/core/asw_core_warp_path.sv
rtl/core/asw_core.sv
rtl/core/asw_flow_top.sv
