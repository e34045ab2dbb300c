rtl/cmd/asw_cmd_pkg.sv
rtl/cmd/asw_regs_cfg.sv
rtl/cmd/asw_regs.sv
rtl/cmd/asw_cmd_ctrl.sv
rtl/cmd/asw_cmd_fetch.sv
rtl/cmd/asw_cmd_decode.sv
rtl/cmd/asw_cmd_slots.sv
rtl/cmd/asw_cmd_fence.sv
rtl/cmd/asw_cmd.sv
