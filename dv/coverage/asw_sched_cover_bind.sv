// Scheduler cover points
bind asw_sched asw_sched_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_time         (i_time),
    .i_job_info     (i_job_info),
    .i_ctx_cfg      (i_ctx_cfg),
    .i_start_valid  (o_start_valid),
    .i_start_ready  (i_start_ready),
    .i_start        (o_start),
    .i_preempt      (o_preempt),
    .i_release_valid(i_release_valid),
    .i_release      (i_release),
    .i_boost        (o_boost),
    .i_miss_valid   (o_miss_valid)
);
