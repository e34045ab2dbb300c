// Cover points of the scatter's splat pipeline
module asw_scat_splat_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_depth_win,
    input logic i_depth_tie,
    input logic i_motion_win,
    input logic i_equal_splats,
    input logic [2:0] i_forward,
    input logic i_past_left,
    input logic i_past_right,
    input logic i_past_top,
    input logic i_past_bottom,
    input logic i_held,
    input logic i_clamped,
    input logic i_near
);

  // Collisions
  scat_depth_win :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_depth_win);

  scat_depth_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_depth_tie);

  scat_motion_win :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_motion_win);

  scat_equal_splats :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_equal_splats);

  // Forwarding from the splats one, two and three ahead
  scat_forward_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward[0]);

  scat_forward_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward[1]);

  scat_forward_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward[2]);

  // Splats that land outside the field
  scat_past_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_past_left);

  scat_past_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_past_right);

  scat_past_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_past_top);

  scat_past_bottom :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_past_bottom);

  // Parallax held, sum clamped, block too near
  scat_parallax_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_held);

  scat_parallax_clamped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clamped);

  scat_parallax_near :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_near);

endmodule
