// Scatter cover points. The collision, forwarding, edge and parallax points
// read the splat pipeline's stages, and the hole points the fill's look-ahead
// window and row buffer, because none of them shows at the unit's ports.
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
    .i_past_bottom (offset_valid_r && dest_y >= $signed({1'b0, i_blocks_high})),
    .i_held        (scaled_valid_r && !scaled_near_r && scaled_held_r),
    .i_clamped     (scaled_valid_r && !scaled_near_r && (clamp_x || clamp_y)),
    .i_near        (scaled_valid_r && scaled_near_r)
);

bind asw_scat_fill asw_scat_fill_cover u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_hole (emit && !current.entry.valid && found),
    .i_fill (fill),
    .i_width(run),
    .i_from_above(below_valid_r && emit_row_r && !middle.present && upper.present
        && !(lower.present && lower_wins)),
    .i_from_below(below_valid_r && emit_row_r && !middle.present && lower.present && lower_wins),
    .i_between_empty(below_valid_r && emit_row_r && !middle.present && !upper.present
        && !lower.present)
);
