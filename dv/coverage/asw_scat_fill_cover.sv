// Cover points of the scatter's hole fill
module asw_scat_fill_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_hole,
    input logic       i_fill,
    input logic [3:0] i_width,
    input logic       i_from_above,
    input logic       i_from_below,
    input logic       i_between_empty
);

  // Holes between two splats, by width
  scat_hole_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hole && i_fill && i_width == 4'd1);

  scat_hole_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hole && i_fill && i_width == 4'd2);

  scat_hole_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hole && i_fill && i_width == 4'd3);

  scat_hole_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hole && i_fill && i_width == 4'd4);

  scat_hole_wide :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hole && !i_fill);

  // Fill between rows from each side, and an entry that neither side fills
  scat_between_above :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_from_above);

  scat_between_below :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_from_below);

  scat_between_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_between_empty);

endmodule
