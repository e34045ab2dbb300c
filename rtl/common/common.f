rtl/common/asw_recip_pkg.sv
rtl/common/asw_ram_1p.sv
rtl/common/asw_ram_1r1w.sv
rtl/common/asw_fifo.sv
rtl/common/asw_fifo_ram.sv
rtl/common/asw_skid.sv
rtl/common/asw_rr_arb.sv
rtl/common/asw_recip.sv
