// Bounce bound on the command processor's port of each arbiter
bind asw_axi_arb asw_axi_bounce_check #(
    .NUM_PORTS(NUM_PORTS)
) u_bounce_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_head_valid(i_head_valid[0]),
    .i_head_ctx  (i_head[0].ctx),
    .i_cmd_behind(i_cmd_behind),
    .i_ctx_ok    (i_ctx_ok),
    .i_boost_ok  (i_boost_ok),
    .i_enable    (i_enable),
    .i_pop       (o_grant_pop[0])
);
