// Bound on the wait of a request behind a held head of the command processor's port
module asw_axi_bounce_check
  import asw_pkg::*;
  import asw_axi_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_head_valid,
    input ctx_t               i_head_ctx,
    input logic               i_cmd_behind,
    input logic [NUM_CTX-1:0] i_ctx_ok,
    input logic               i_boost_ok,
    input logic               i_enable,
    input logic               i_pop
);

  // The head waits 16 cycles, then other ports' drains take at most one grant each
  localparam int BOUND = 16 + NUM_PORTS - 1;

  // Consecutive cycles in which the engine could grant, a request waits behind the head and the
  // head's own context fails its limits while the global limit passes
  logic [5:0] held_r;
  logic       held;
  logic       bound_ok;

  assign held = i_head_valid && i_cmd_behind && i_enable && i_boost_ok && !i_ctx_ok[i_head_ctx]
      && !i_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= held ? held_r + 1'b1 : '0;
  end

  assign bound_ok = held_r <= 6'(BOUND);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_bounce_bound : assert (bound_ok);
    end
  end
`else
  a_bounce_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_ok);
`endif

endmodule
