// Earliest-deadline choice among the deadline candidates of one unit.
//
// Every pair of contexts has its own comparator, two stages deep, so the order of all
// deadlines is known two cycles after they are presented. The first stage compares the
// deadlines in 16-bit parts and the second joins the parts into one order flag a pair. The
// choice itself is combinational, with membership and the holder taken in the cycle of the
// choice, so a context that leaves (for example by a stop) is out of that same choice.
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

  localparam int PART_W = 16;
  localparam int NUM_PARTS = TIME_W / PART_W;
  localparam int TOP = NUM_PARTS - 1;

  // Part flags of every pair i < j
  // The deadlines are taken as a signed 64-bit difference, so the top part keeps the sign of
  // left - right and of left - right - 1 (left + ~right), and the borrow of the lower parts
  // picks one in the next stage.
  logic [NUM_CTX-1:0][NUM_CTX-1:0][      TOP-1:0] part_less_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0][NUM_PARTS-1:0] part_equal_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0]                top_sign_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0]                top_sign_borrow_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_CTX; i++) begin
      for (int j = 0; j < NUM_CTX; j++) begin
        logic [PART_W-1:0] left_top;
        logic [PART_W-1:0] right_top;
        logic [PART_W-1:0] top_diff;
        logic [PART_W-1:0] top_diff_borrow;
        left_top = i_deadline[i][TOP*PART_W+:PART_W];
        right_top = i_deadline[j][TOP*PART_W+:PART_W];
        top_diff = left_top - right_top;
        top_diff_borrow = left_top + ~right_top;
        if (i < j) begin
          for (int p = 0; p < NUM_PARTS; p++) begin
            if (p < TOP) begin
              part_less_r[i][j][p] <= i_deadline[i][p*PART_W+:PART_W] <
                  i_deadline[j][p*PART_W+:PART_W];
            end
            part_equal_r[i][j][p] <= i_deadline[i][p*PART_W+:PART_W] ==
                i_deadline[j][p*PART_W+:PART_W];
          end
          top_sign_r[i][j] <= top_diff[PART_W-1];
          top_sign_borrow_r[i][j] <= top_diff_borrow[PART_W-1];
        end else begin
          part_less_r[i][j] <= '0;
          part_equal_r[i][j] <= '0;
          top_sign_r[i][j] <= 1'b0;
          top_sign_borrow_r[i][j] <= 1'b0;
        end
      end
    end
  end

  // Order flags of every pair i < j
  logic [NUM_CTX-1:0][NUM_CTX-1:0] earlier_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] equal_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_CTX; i++) begin
      for (int j = 0; j < NUM_CTX; j++) begin
        logic low_borrow;
        low_borrow = 1'b0;
        for (int p = 0; p < TOP; p++) begin
          low_borrow = part_less_r[i][j][p] || (part_equal_r[i][j][p] && low_borrow);
        end
        earlier_r[i][j] <= low_borrow ? top_sign_borrow_r[i][j] : top_sign_r[i][j];
        equal_r[i][j]   <= &part_equal_r[i][j];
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
        logic holder_j;
        holder_j = i_holder_valid && (i_holder == CTX_W'(j));
        goes_first[i][j] = equal_r[i][j] ? !holder_j : earlier_r[i][j];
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
