// Tile cache cover points. The pass points read the tag passes between the
// front end and the tag stage, which the cache's ports do not show.
bind asw_tc asw_tc_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_pass      (lookup_valid && lookup_ready),
    .i_pass_last (lookup.last),
    .i_pass_all  (&lookup.served),
    .i_fill_start(o_rd_req_valid && i_rd_req_ready),
    .i_fill_end  (i_rd_cpl_valid && i_rd_cpl.last)
);
