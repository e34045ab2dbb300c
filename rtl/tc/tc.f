rtl/tc/asw_tc_pkg.sv
rtl/tc/asw_tc_bank.sv
rtl/tc/asw_tc_front.sv
rtl/tc/asw_tc_tags.sv
rtl/tc/asw_tc_fill.sv
rtl/tc/asw_tc_data.sv
rtl/tc/asw_tc.sv
