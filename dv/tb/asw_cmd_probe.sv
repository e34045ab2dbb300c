// Command processor's view of a stopping context for the stop checker, bound to asw_cmd's ports
module asw_cmd_probe (
    input logic       i_clk,
    input logic [7:0] i_stop,
    input logic [7:0] i_ctx_idle,
    input logic [7:0] i_unit_busy
);

  initial asw_tb_probe_pkg::cmd_visible = 1'b1;

  always_comb begin
    asw_tb_probe_pkg::cmd_stop      = i_stop;
    asw_tb_probe_pkg::ctx_idle      = i_ctx_idle;
    asw_tb_probe_pkg::cmd_unit_busy = i_unit_busy;
  end

endmodule

bind asw_cmd asw_cmd_probe u_cmd_probe (
    .i_clk      (i_clk),
    .i_stop     (o_stop),
    .i_ctx_idle (i_ctx_idle),
    .i_unit_busy(i_unit_busy)
);
