// Stream cover points
bind asw_out_stream asw_out_stream_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_hdr_valid     (o_hdr_valid),
    .i_hdr_ready     (i_hdr_ready),
    .i_hdr_channel   (o_hdr_channel),
    .i_hdr_error     (o_hdr_error),
    .i_watchdog_event(o_watchdog_event)
);

// A strip of another width or height waits while the buffer still holds the
// strip before, read from the write side's open and geometry state
bind asw_out_stream_write asw_out_stream_write_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_geometry_wait(i_open_valid && !open_r && rows_left_r == '0 && i_read_active
        && !same_geometry)
);
