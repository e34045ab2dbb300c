// Cover points of the depth unit's conversion
module asw_dep_convert_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_far,
    input logic i_not_positive,
    input logic i_a_zero,
    input logic i_held,
    input logic i_exponent_zero
);

  // Blocks that skip the conversion
  dep_far_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_far);

  dep_not_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_not_positive);

  dep_a_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_a_zero);

  // Ends of the code range
  dep_code_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_held);

  dep_exponent_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_exponent_zero);

endmodule
