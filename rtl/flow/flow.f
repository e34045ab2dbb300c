rtl/flow/asw_flow_delay.sv
rtl/flow/asw_flow_mul.sv
rtl/flow/asw_flow_isqrt.sv
rtl/flow/asw_flow_solve.sv
rtl/flow/asw_flow_field.sv
rtl/flow/asw_flow_hold.sv
rtl/flow/asw_flow_write.sv
rtl/flow/asw_flow_geometry.sv
rtl/flow/asw_flow_records.sv
rtl/flow/asw_flow_segment.sv
rtl/flow/asw_flow.sv
