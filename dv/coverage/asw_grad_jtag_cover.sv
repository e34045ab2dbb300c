// Cover point of the J tag stage running ahead of its fills
module asw_grad_jtag_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_block_push,
    input logic i_fill_pending
);

  flow_j_miss_under_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_block_push && i_fill_pending);

endmodule
