// AXI engine cover points
bind asw_axi_engine asw_axi_cover u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_ctx_cfg         (i_ctx_cfg),
    .i_stop            (i_stop),
    .i_fault_valid     (o_fault_valid),
    .i_fault           (o_fault),
    .i_arvalid         (o_arvalid),
    .i_arready         (i_arready),
    .i_arid            (o_arid),
    .i_rvalid          (i_rvalid),
    .i_rready          (o_rready),
    .i_rid             (i_rid),
    .i_rresp           (i_rresp),
    .i_rlast           (i_rlast),
    .i_awvalid         (o_awvalid),
    .i_awready         (i_awready),
    .i_awid            (o_awid),
    .i_bvalid          (i_bvalid),
    .i_bready          (o_bready),
    .i_bid             (i_bid),
    .i_bresp           (i_bresp),
    .i_cmd_rd_cpl_valid(o_rd_cpl_valid[RS_CMD]),
    .i_cmd_rd_cpl      (o_rd_cpl[RS_CMD]),
    .i_depth_cpl_valid (o_rd_cpl_valid[RP_DEPTH]),
    .i_depth_cpl       (o_rd_cpl[RP_DEPTH])
);

// Warp path tier of each arbiter
bind asw_axi_arb asw_axi_cover_tier u_cover_tier (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_warp_grant  (o_grant_valid && grant_warp),
    .i_bulk_waiting(|(deadline_request & ~warp_padded))
);

// Units taking turns on stream 4 within one context
bind asw_axi_tag_queue asw_axi_cover_shared u_cover_shared (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_unit_switch(i_pop_valid && o_count[i_pop_ctx] > 1 &&
                   head_tag[i_pop_ctx] != next_tag[i_pop_ctx])
);
