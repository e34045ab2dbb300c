rtl/pkg/asw_pkg.sv
rtl/pkg/asw_axi_pkg.sv
rtl/pkg/asw_seg_pkg.sv
rtl/pkg/asw_flow_pkg.sv
