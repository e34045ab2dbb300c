// Formal harness of the read arbiter's bounce, with three ports
module asw_axi_bounce_formal
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
#(
    localparam int NUM_PORTS = 3
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic     [NUM_PORTS-1:0]               i_head_valid,
    input mem_req_t [NUM_PORTS-1:0]               i_head,
    input logic     [NUM_PORTS-1:0]               i_head_boost,
    input logic                                   i_cmd_behind,
    input logic     [  NUM_CTX-1:0]               i_ctx_stopped,
    input logic     [NUM_PORTS-1:0][ NUM_CTX-1:0] i_port_give_up,
    input logic     [  NUM_CTX-1:0]               i_ctx_deadline,
    input logic     [  NUM_CTX-1:0]               i_ctx_ok,
    input logic                                   i_boost_ok,
    input logic     [  NUM_CTX-1:0][CREDIT_W-1:0] i_credit,
    input logic                                   i_enable
);

  logic                   grant_valid;
  logic   [NUM_PORTS-1:0] grant_pop;
  grant_t                 grant;

  asw_axi_arb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (i_head_valid),
      .i_head        (i_head),
      .i_head_boost  (i_head_boost),
      .i_cmd_behind  (i_cmd_behind),
      .i_ctx_stopped (i_ctx_stopped),
      .i_port_give_up(i_port_give_up),
      .i_ctx_deadline(i_ctx_deadline),
      .i_ctx_ok      (i_ctx_ok),
      .i_boost_ok    (i_boost_ok),
      .i_credit      (i_credit),
      .i_enable      (i_enable),
      .o_grant_valid (grant_valid),
      .o_grant_pop   (grant_pop),
      .o_grant       (grant)
  );

  asw_axi_bounce_check #(
      .NUM_PORTS(NUM_PORTS)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_head_valid(i_head_valid[0]),
      .i_head_ctx  (i_head[0].ctx),
      .i_cmd_behind(i_cmd_behind),
      .i_ctx_ok    (i_ctx_ok),
      .i_boost_ok  (i_boost_ok),
      .i_enable    (i_enable),
      .i_pop       (grant_pop[0])
  );

  // Port buffers: a head stays until it is granted, and the command processor's buffer stays
  // full until its head leaves
  logic                     init_r = 1'b1;
  logic     [NUM_PORTS-1:0] waiting_r;
  mem_req_t [NUM_PORTS-1:0] head_r;
  logic                     behind_r;

  always_ff @(posedge i_clk) begin
    init_r    <= 1'b0;
    waiting_r <= i_rst_n ? i_head_valid & ~grant_pop : '0;
    head_r    <= i_head;
    behind_r  <= i_rst_n && i_cmd_behind && !grant_pop[0];
  end

  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (waiting_r[p]) assume (i_head_valid[p] && i_head[p] == head_r[p]);
      end
      if (i_cmd_behind) assume (i_head_valid[0]);
      if (behind_r) assume (i_cmd_behind);
    end
  end

  logic unused_grant;
  assign unused_grant = ^{grant_valid, grant};

endmodule
