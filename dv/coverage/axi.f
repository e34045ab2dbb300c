dv/coverage/asw_axi_cover.sv
dv/coverage/asw_axi_cover_tier.sv
dv/coverage/asw_axi_cover_shared.sv
dv/coverage/asw_axi_cover_bind.sv
