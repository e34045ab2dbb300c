`verilator_config
// Package constants serve software and units that each use only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The flow variant has no stream port, so the core's stream outputs stay open there
lint_off -rule PINCONNECTEMPTY -file "*rtl/core/asw_flow_top.sv"
// The reciprocal's constants serve the solver and the warp pipeline, and a lint run of one unit sees only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/asw_recip_pkg.sv"
