// Scatter cover points. The collision, forwarding and edge points read the
// splat pipeline's compare and offset stages, and the hole points the fill's
// look-ahead window, because none of them shows at the unit's ports.
bind asw_scat_splat asw_scat_splat_cover u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_depth_win   (compare_valid_r && i_depth_enable && resident_live
        && compare_entry_r.depth < resident_depth),
    .i_depth_tie   (compare_valid_r && i_depth_enable && resident_live
        && compare_entry_r.depth == resident_depth && compare_entry_r.metric != resident_metric),
    .i_motion_win  (compare_valid_r && !i_depth_enable && resident_live
        && compare_entry_r.metric > resident_metric),
    .i_equal_splats(compare_valid_r && resident_live && compare_entry_r.metric == resident_metric
        && (!i_depth_enable || compare_entry_r.depth == resident_depth)),
    .i_forward     ({3{compare_valid_r}} & {
        compare_match_r[2] && compare_match_r[1:0] == 2'b00,
        compare_match_r[1] && !compare_match_r[0],
        compare_match_r[0]
    }),
    .i_past_left   (offset_valid_r && dest_x < 0),
    .i_past_right  (offset_valid_r && dest_x >= $signed({1'b0, i_blocks_wide})),
    .i_past_top    (offset_valid_r && dest_y < 0),
    .i_past_bottom (offset_valid_r && dest_y >= $signed({1'b0, i_blocks_high}))
);

bind asw_scat_fill asw_scat_fill_cover u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_hole (emit && !current.entry.valid && found),
    .i_fill (fill),
    .i_width(run)
);
