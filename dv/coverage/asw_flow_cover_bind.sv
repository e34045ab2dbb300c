// Flow path cover points. The level, save and restore points read the flow
// unit's state register and its save and restore beats, which the segment
// port does not show.
bind asw_flow asw_flow_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_singular     (solve_take && solve_singular),
    .i_level        (level_r),
    .i_save         (state_r == S_SAVE),
    .i_save_level   (save_beat[81:80]),
    .i_save_row     (save_beat[72:64]),
    .i_restore      (state_r == S_RESTORE_WAIT && restore_valid && restore_match),
    .i_restore_level(restore_beat[81:80]),
    .i_restore_row  (restore_beat[72:64])
);

bind asw_flow_solve asw_flow_solve_cover u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (o_valid),
    .i_singular(o_singular),
    .i_vx      (o_vx),
    .i_vy      (o_vy)
);

// A block that passes the tag stage while a fill of any line is outstanding
bind asw_grad_jtag asw_grad_jtag_cover u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_block_push  (o_block_valid && i_block_ready),
    .i_fill_pending(|o_line_busy)
);
