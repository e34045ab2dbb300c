// One node of the deadline comparison tree, two stages
module asw_sched_edf_node
  import asw_sched_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  edf_entry_t i_left,
    input  edf_entry_t i_right,
    output edf_entry_t o_winner
);

  localparam int HALF_W = 32;

  edf_entry_t left_r;
  edf_entry_t right_r;
  logic left_valid_r;
  logic right_valid_r;
  logic low_borrow_r;
  logic low_equal_r;
  logic high_equal_r;
  logic high_sign_r;
  logic high_sign_borrow_r;
  edf_entry_t winner_r;
  logic winner_valid_r;

  // Half-width differences
  // The 64-bit difference does not fit one stage together with the winner mux,
  // so we subtract the halves here and pick the sign of the upper half below.
  // left - right - 1 is formed as left + ~right to keep the two adders parallel.
  logic [HALF_W-1:0] high_diff;
  logic [HALF_W-1:0] high_diff_borrow;

  assign high_diff = i_left.deadline[2*HALF_W-1:HALF_W] - i_right.deadline[2*HALF_W-1:HALF_W];
  assign high_diff_borrow = i_left.deadline[2*HALF_W-1:HALF_W] + ~i_right.deadline[2*HALF_W-1:HALF_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_valid_r  <= 1'b0;
      right_valid_r <= 1'b0;
    end else begin
      left_valid_r  <= i_left.valid;
      right_valid_r <= i_right.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    left_r <= i_left;
    right_r <= i_right;
    low_borrow_r <= i_left.deadline[HALF_W-1:0] < i_right.deadline[HALF_W-1:0];
    low_equal_r <= i_left.deadline[HALF_W-1:0] == i_right.deadline[HALF_W-1:0];
    high_equal_r <= i_left.deadline[2*HALF_W-1:HALF_W] == i_right.deadline[2*HALF_W-1:HALF_W];
    high_sign_r <= high_diff[HALF_W-1];
    high_sign_borrow_r <= high_diff_borrow[HALF_W-1];
  end

  // Winner
  logic earlier;
  logic equal;
  logic left_wins;

  assign earlier = low_borrow_r ? high_sign_borrow_r : high_sign_r;
  assign equal = low_equal_r && high_equal_r;
  assign left_wins = !right_valid_r ||
      (left_valid_r && (equal ? (left_r.holder || !right_r.holder) : earlier));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      winner_valid_r <= 1'b0;
    end else begin
      winner_valid_r <= left_wins ? left_valid_r : right_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    winner_r <= left_wins ? left_r : right_r;
  end

  always_comb begin
    o_winner = winner_r;
    o_winner.valid = winner_valid_r;
  end

endmodule
