// Reference queues of every context on the tag queue
module asw_axi_tag_queue_checks #(
    parameter  int CONTEXTS = 8,
    parameter  int DEPTH    = 32,
    localparam int CTX_W    = $clog2(CONTEXTS),
    localparam int COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_push_valid,
    input logic [   CTX_W-1:0]              i_push_ctx,
    input logic                             i_push_tag,
    input logic [   CTX_W-1:0]              i_lookup_ctx,
    input logic                             i_lookup_tag,
    input logic                             i_pop_valid,
    input logic [   CTX_W-1:0]              i_pop_ctx,
    input logic [CONTEXTS-1:0][COUNT_W-1:0] i_count
);

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    asw_axi_tag_queue_check #(
        .CONTEXTS(CONTEXTS),
        .DEPTH   (DEPTH)
    ) u_check (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_watch_ctx (CTX_W'(c)),
        .i_push_valid(i_push_valid),
        .i_push_ctx  (i_push_ctx),
        .i_push_tag  (i_push_tag),
        .i_lookup_ctx(i_lookup_ctx),
        .i_lookup_tag(i_lookup_tag),
        .i_pop_valid (i_pop_valid),
        .i_pop_ctx   (i_pop_ctx),
        .i_count     (i_count)
    );
  end

endmodule

bind asw_axi_tag_queue asw_axi_tag_queue_checks #(
    .CONTEXTS(CONTEXTS),
    .DEPTH   (DEPTH)
) u_tag_queue_checks (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(i_push_valid),
    .i_push_ctx  (i_push_ctx),
    .i_push_tag  (i_push_tag),
    .i_lookup_ctx(i_lookup_ctx),
    .i_lookup_tag(o_lookup_tag),
    .i_pop_valid (i_pop_valid),
    .i_pop_ctx   (i_pop_ctx),
    .i_count     (o_count)
);
