[options]
timeout 900
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top asw_axi_bounce_formal asw_pkg.sv asw_axi_pkg.sv asw_axi_engine_pkg.sv asw_axi_arb.sv asw_axi_bounce_check.sv asw_axi_bounce_formal.sv
prep -top asw_axi_bounce_formal

[files]
../../rtl/pkg/asw_pkg.sv
../../rtl/pkg/asw_axi_pkg.sv
../../rtl/axi/asw_axi_engine_pkg.sv
../../rtl/axi/asw_axi_arb.sv
asw_axi_bounce_check.sv
asw_axi_bounce_formal.sv
