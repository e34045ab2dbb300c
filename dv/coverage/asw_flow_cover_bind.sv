// Flow path cover points. The level, save and restore points read the flow
// unit's geometry level and the save and restore beats at its write and field
// blocks, which the segment port does not show.
// The stream variant has no flow unit, and its build cannot resolve the
// hierarchical names of this bind even without a target.
`ifndef ASW_TB_MV
bind asw_flow asw_flow_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_singular     (solve_take && solve_singular),
    .i_level        (u_geometry.i_level),
    .i_save         (u_write.i_save_valid),
    .i_save_level   (u_write.i_save_beat[81:80]),
    .i_save_row     (u_write.i_save_beat[72:64]),
    .i_restore      (u_field.o_restore_valid && u_field.o_restore_beat[31:0] == 32'h464C_4F57),
    .i_restore_level(u_field.o_restore_beat[81:80]),
    .i_restore_row  (u_field.o_restore_beat[72:64])
);
`endif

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
