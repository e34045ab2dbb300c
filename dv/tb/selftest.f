dv/tb/asw_axi_mem.sv
dv/tb/asw_apb_bfm.sv
dv/tb/tb_bfm_selftest.sv
