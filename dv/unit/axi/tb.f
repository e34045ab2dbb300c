rtl/pkg/asw_pkg.sv
rtl/pkg/asw_axi_pkg.sv
rtl/common/asw_fifo.sv
rtl/common/asw_skid.sv
-f rtl/axi/axi.f
dv/tb/asw_axi_mem.sv
dv/unit/axi/tb_asw_axi_engine.sv
-f dv/formal/axi_checks.f
-f dv/coverage/axi.f
