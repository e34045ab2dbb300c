[options]
timeout 900
mode bmc
depth 9

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top asw_axi_limits_formal asw_pkg.sv asw_axi_pkg.sv asw_axi_engine_pkg.sv asw_axi_limits.sv asw_axi_limits_check.sv asw_axi_limits_formal.sv
prep -top asw_axi_limits_formal

[files]
../../rtl/pkg/asw_pkg.sv
../../rtl/pkg/asw_axi_pkg.sv
../../rtl/axi/asw_axi_engine_pkg.sv
../../rtl/axi/asw_axi_limits.sv
asw_axi_limits_check.sv
asw_axi_limits_formal.sv
