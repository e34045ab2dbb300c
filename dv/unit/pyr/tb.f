-f rtl/pkg.f
-f rtl/common/common.f
-f rtl/pyr/pyr.f
dv/unit/pyr/tb_asw_pyr.sv
