// Cover point of a strip held back by the reorder buffer
module asw_out_stream_write_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_geometry_wait
);

  stream_size_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_geometry_wait);

endmodule
