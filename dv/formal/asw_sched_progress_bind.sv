// Start bound checker on every scheduler unit
bind asw_sched_unit asw_sched_progress_check u_progress_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_release_valid(i_release_valid),
    .i_running      (running_r),
    .i_offer        (offer_r),
    .i_candidates   (dl_candidates)
);
