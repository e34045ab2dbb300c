// Depth unit cover points. Reads ahead, give-ups and stops are taken from the
// control's state and row records, and the conversion points from its stages,
// because the segment port does not tell a joined start from a dropped one or
// a far block from a held code.
bind asw_dep_ctrl asw_dep_ctrl_cover u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_d16_odd_row    (row_start_r && constants_r.last_burst_short),
    .i_d32f_row       (row_start_r && constants_r.format == asw_pkg::DEPTH_D32F),
    .i_ahead_start    (ahead_start_r),
    .i_ahead_joined   (start && joins),
    .i_ahead_dropped  (start && !joins && ahead_r && !ahead_dropped_r),
    .i_ahead_redone   (start && ahead_r && ahead_dropped_r && i_start.ctx == ctx_r
        && i_start.index == index_r + 1'b1),
    .i_ahead_preempt  (state_r == CTRL_RUN && ahead_r && !ahead_dropped_r && i_preempt),
    .i_running        (state_r == CTRL_RUN),
    .i_suspending     (state_r == CTRL_ABORT && status_r == SEG_SUSPENDED),
    .i_stopping       (state_r == CTRL_ABORT && status_r == SEG_STOPPED),
    .i_give_up_release(o_release_valid && o_release.status == SEG_DONE && i_give_up),
    .i_give_up_setup  (setting_up && i_give_up && !stopped),
    .i_stop_setup     (setting_up && stopped),
    .i_stop_given_up  (state_r == CTRL_ABORT && status_r == SEG_SUSPENDED && stopped),
    .i_start_stopped  (start && i_stop[i_start.ctx]),
    .i_read_error     (o_release_valid && o_release.status == SEG_ERROR),
    .i_write_error    (o_complete_valid && o_complete.status == SEG_ERROR)
);

// A held code is one whose exponent before the rounding is already past 31
bind asw_dep_convert asw_dep_convert_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_far          (valid_r[1] && far_s2_r),
    .i_not_positive (valid_r[1] && !far_s2_r && denom_s2_r <= 0),
    .i_a_zero       (tail_valid_r[3] && !far_t4_r && i_job.a_zero),
    .i_held         (tail_valid_r[3] && !far_t4_r && !i_job.a_zero && code_exponent_t4_r > 8'sd31),
    .i_exponent_zero(tail_valid_r[3] && !far_t4_r && !i_job.a_zero && code_exponent_t4_r < 8'sd1
        && code_exponent_t4_r > -8'sd12)
);
