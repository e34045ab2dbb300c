// Cover point of the tag queue of stream 4
module asw_axi_cover_shared (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_unit_switch
);

  // A read retires while the next open read of its context on the stream is the other unit's
  axi_shared_unit_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_unit_switch);

endmodule
