rtl/axi/asw_axi_engine_pkg.sv
rtl/axi/asw_axi_arb.sv
rtl/axi/asw_axi_limits.sv
rtl/axi/asw_axi_issue.sv
rtl/axi/asw_axi_tracker.sv
rtl/axi/asw_axi_tag_queue.sv
rtl/axi/asw_axi_rd_resp.sv
rtl/axi/asw_axi_wr_data.sv
rtl/axi/asw_axi_wr_resp.sv
rtl/axi/asw_axi_fault.sv
rtl/axi/asw_axi_ctx_count.sv
rtl/axi/asw_axi_rd_path.sv
rtl/axi/asw_axi_wr_path.sv
rtl/axi/asw_axi_engine.sv
