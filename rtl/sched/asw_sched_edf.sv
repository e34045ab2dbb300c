// Earliest-deadline choice among the deadline candidates of one unit.
//
// Every pair of contexts has its own comparator, two stages deep, so the order of all
// deadlines is known two cycles after they are presented. The choice itself is combinational,
// with membership and the holder taken in the cycle of the choice. A context that leaves, for
// example by a stop, is therefore out of that same choice, and the one behind it is chosen.
module asw_sched_edf
  import asw_pkg::*;
  import asw_sched_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  time_t [NUM_CTX-1:0] i_deadline,
    input  logic  [NUM_CTX-1:0] i_member,
    input  logic                i_holder_valid,
    input  ctx_t                i_holder,
    output logic                o_valid,
    output ctx_t                o_ctx
);

  localparam int HALF_W = 32;

  time_t [NUM_CTX-1:0] deadline_r;

  always_ff @(posedge i_clk) begin
    deadline_r <= i_deadline;
  end

  // Half-width flags of every pair i < j
  // left - right - 1 is formed as left + ~right, so the two upper-half adders run in parallel.
  logic [NUM_CTX-1:0][NUM_CTX-1:0] low_borrow_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] low_equal_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] high_equal_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] high_sign_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] high_sign_borrow_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_CTX; i++) begin
      for (int j = 0; j < NUM_CTX; j++) begin
        logic [HALF_W-1:0] left_high;
        logic [HALF_W-1:0] right_high;
        logic [HALF_W-1:0] high_diff;
        logic [HALF_W-1:0] high_diff_borrow;
        left_high = deadline_r[i][2*HALF_W-1:HALF_W];
        right_high = deadline_r[j][2*HALF_W-1:HALF_W];
        high_diff = left_high - right_high;
        high_diff_borrow = left_high + ~right_high;
        if (i < j) begin
          low_borrow_r[i][j] <= deadline_r[i][HALF_W-1:0] < deadline_r[j][HALF_W-1:0];
          low_equal_r[i][j] <= deadline_r[i][HALF_W-1:0] == deadline_r[j][HALF_W-1:0];
          high_equal_r[i][j] <= left_high == right_high;
          high_sign_r[i][j] <= high_diff[HALF_W-1];
          high_sign_borrow_r[i][j] <= high_diff_borrow[HALF_W-1];
        end else begin
          low_borrow_r[i][j] <= 1'b0;
          low_equal_r[i][j] <= 1'b0;
          high_equal_r[i][j] <= 1'b0;
          high_sign_r[i][j] <= 1'b0;
          high_sign_borrow_r[i][j] <= 1'b0;
        end
      end
    end
  end

  // Which context goes before which. Equal deadlines go to the holder, then to the lower
  // context number.
  logic [NUM_CTX-1:0][NUM_CTX-1:0] goes_first;

  always_comb begin
    goes_first = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      for (int j = i + 1; j < NUM_CTX; j++) begin
        logic earlier;
        logic equal;
        logic holder_j;
        earlier = low_borrow_r[i][j] ? high_sign_borrow_r[i][j] : high_sign_r[i][j];
        equal = low_equal_r[i][j] && high_equal_r[i][j];
        holder_j = i_holder_valid && (i_holder == CTX_W'(j));
        goes_first[i][j] = equal ? !holder_j : earlier;
        goes_first[j][i] = !goes_first[i][j];
      end
    end
  end

  // Winner
  // Deadlines more than 2^63 apart can order in a circle, and then no member goes before all
  // others. The lowest member is taken in that case, so that the unit never stalls.
  logic [NUM_CTX-1:0] wins;
  ctx_t               win_ctx;
  ctx_t               lowest_ctx;

  always_comb begin
    for (int i = 0; i < NUM_CTX; i++) begin
      wins[i] = i_member[i];
      for (int j = 0; j < NUM_CTX; j++) begin
        if (j != i) wins[i] = wins[i] && (!i_member[j] || goes_first[i][j]);
      end
    end
    win_ctx = '0;
    lowest_ctx = '0;
    for (int i = NUM_CTX - 1; i >= 0; i--) begin
      if (wins[i]) win_ctx = CTX_W'(i);
      if (i_member[i]) lowest_ctx = CTX_W'(i);
    end
  end

  assign o_valid = i_member != '0;
  assign o_ctx   = (wins != '0) ? win_ctx : lowest_ctx;

`ifndef SYNTHESIS
  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wins));
`endif

endmodule
