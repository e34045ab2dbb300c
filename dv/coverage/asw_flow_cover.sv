// Cover points of the flow unit's levels, saves and restores
module asw_flow_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_singular,
    input logic [1:0] i_level,
    input logic       i_save,
    input logic [1:0] i_save_level,
    input logic [8:0] i_save_row,
    input logic       i_restore,
    input logic [1:0] i_restore_level,
    input logic [8:0] i_restore_row
);

  // Singular window kept its coarser vector
  flow_singular_level_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_singular && i_level == 2'd0);

  flow_singular_level_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_singular && i_level == 2'd1);

  flow_singular_level_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_singular && i_level == 2'd2);

  flow_singular_level_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_singular && i_level == 2'd3);

  // Save at a row other than the first of its level
  flow_save_level_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_save && i_save_level == 2'd0 && i_save_row != '0);

  flow_save_level_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_save && i_save_level == 2'd1 && i_save_row != '0);

  flow_save_level_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_save && i_save_level == 2'd2 && i_save_row != '0);

  flow_save_level_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_save && i_save_level == 2'd3 && i_save_row != '0);

  // Matching restore of such a save
  flow_restore_level_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore && i_restore_level == 2'd0 && i_restore_row != '0);

  flow_restore_level_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore && i_restore_level == 2'd1 && i_restore_row != '0);

  flow_restore_level_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore && i_restore_level == 2'd2 && i_restore_row != '0);

  flow_restore_level_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore && i_restore_level == 2'd3 && i_restore_row != '0);

endmodule
