// Cover point of the AXI arbiter's warp path tier
module asw_axi_cover_tier (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_warp_grant,
    input logic i_bulk_waiting
);

  axi_warp_ahead_of_bulk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_warp_grant && i_bulk_waiting);

endmodule
