// Cover points of the tile cache
module asw_tc_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pass,
    input logic i_pass_last,
    input logic i_pass_all,
    input logic i_fill_start,
    input logic i_fill_end
);

  // Fills from request to last completion beat
  logic [6:0] fills_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fills_r <= '0;
    end else begin
      fills_r <= fills_r + 7'(i_fill_start) - 7'(i_fill_end);
    end
  end

  // Tag passes
  tc_four_quads_one_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pass && i_pass_last && i_pass_all);

  tc_serialized :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pass && !i_pass_last);

  // Misses in flight
  tc_fills_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fills_r == 7'd32);

endmodule
