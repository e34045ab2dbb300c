// Command processor's view of a stopping context and of its descriptor requests, bound to asw_cmd's ports
module asw_cmd_probe (
    input logic       i_clk,
    input logic [7:0] i_stop,
    input logic [7:0] i_ctx_idle,
    input logic [7:0] i_unit_busy,
    input logic       i_fetch_valid,
    input logic       i_fetch_ready,
    input logic [2:0] i_fetch_ctx
);

  initial asw_tb_probe_pkg::cmd_visible = 1'b1;

  always_comb begin
    asw_tb_probe_pkg::cmd_stop      = i_stop;
    asw_tb_probe_pkg::ctx_idle      = i_ctx_idle;
    asw_tb_probe_pkg::cmd_unit_busy = i_unit_busy;
    asw_tb_probe_pkg::fetch_accept  = '0;
    if (i_fetch_valid && i_fetch_ready) asw_tb_probe_pkg::fetch_accept[i_fetch_ctx] = 1'b1;
  end

endmodule

bind asw_cmd asw_cmd_probe u_cmd_probe (
    .i_clk        (i_clk),
    .i_stop       (o_stop),
    .i_ctx_idle   (i_ctx_idle),
    .i_unit_busy  (i_unit_busy),
    .i_fetch_valid(o_rd_req_valid),
    .i_fetch_ready(i_rd_req_ready),
    .i_fetch_ctx  (o_rd_req.ctx)
);
