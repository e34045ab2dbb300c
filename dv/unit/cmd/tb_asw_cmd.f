rtl/pkg/asw_pkg.sv
rtl/pkg/asw_axi_pkg.sv
rtl/pkg/asw_seg_pkg.sv
rtl/common/asw_rr_arb.sv
rtl/common/asw_ram_1r1w.sv
-f rtl/cmd/cmd.f
+incdir+dv/unit/cmd
dv/unit/cmd/asw_cmd_tb_engine.sv
dv/unit/cmd/tb_asw_cmd.sv
