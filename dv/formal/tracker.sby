[options]
timeout 900
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top asw_axi_tracker_formal asw_pkg.sv asw_axi_pkg.sv asw_axi_engine_pkg.sv asw_axi_tracker.sv asw_axi_tracker_check.sv asw_axi_tracker_formal.sv
prep -top asw_axi_tracker_formal

[files]
../../rtl/pkg/asw_pkg.sv
../../rtl/pkg/asw_axi_pkg.sv
../../rtl/axi/asw_axi_engine_pkg.sv
../../rtl/axi/asw_axi_tracker.sv
asw_axi_tracker_check.sv
asw_axi_tracker_formal.sv
