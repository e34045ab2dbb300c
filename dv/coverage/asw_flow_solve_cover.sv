// Cover point of the solver's vector limit
module asw_flow_solve_cover (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_valid,
    input logic        i_singular,
    input logic [11:0] i_vx,
    input logic [11:0] i_vy
);

  logic at_limit;

  // Either component at -128 or just under +128 pixels
  assign at_limit = i_vx == 12'h7FF || i_vx == 12'h800 || i_vy == 12'h7FF || i_vy == 12'h800;

  flow_vector_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_singular && at_limit);

endmodule
