[options]
timeout 900
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top asw_cmd_ctrl_formal asw_pkg.sv asw_axi_pkg.sv asw_seg_pkg.sv asw_cmd_pkg.sv asw_cmd_ctrl.sv asw_cmd_miss_check.sv asw_cmd_ctrl_formal.sv
prep -top asw_cmd_ctrl_formal

[files]
../../rtl/pkg/asw_pkg.sv
../../rtl/pkg/asw_axi_pkg.sv
../../rtl/pkg/asw_seg_pkg.sv
../../rtl/cmd/asw_cmd_pkg.sv
../../rtl/cmd/asw_cmd_ctrl.sv
asw_cmd_miss_check.sv
asw_cmd_ctrl_formal.sv
