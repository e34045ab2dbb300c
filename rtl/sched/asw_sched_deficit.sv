// Byte deficit of every best-effort context, shared by the four units.
//
// Each context's byte counter is differenced once a cycle, and the difference
// is charged to its deficit together with a refill round when one is applied,
// in a single bounded sum a cycle. Rounds are asked for by the units' choices
// and spaced so that every unit has seen the last one before the next is
// taken. The units read only registered flags: credit, and the order of every
// pair of contexts by the room left below their upper bounds, in quanta.
module asw_sched_deficit
  import asw_pkg::*;
  import asw_sched_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic     [NUM_CTX-1:0][BYTE_COUNT_W-1:0] i_ctx_bytes,
    input  logic     [NUM_CTX-1:0]                   i_deadline_class,
    input  logic     [NUM_CTX-1:0]                   i_stop,
    input  quantum_t [NUM_CTX-1:0]                   i_quantum,
    input  weight_t  [NUM_CTX-1:0]                   i_weight,
    input  logic                                     i_round_request,
    output logic     [NUM_CTX-1:0]                   o_credit,
    output logic     [NUM_CTX-1:0][     NUM_CTX-1:0] o_ahead,
    output logic     [NUM_CTX-1:0][     NUM_CTX-1:0] o_equal
);

  // Sum of two deficit-wide operands and a carry in, the upper half formed for
  // both carries of the lower one
  function automatic deficit_t select_sum(deficit_t left, deficit_t right, logic carry_in);
    logic [DEFICIT_LOW_W:0] low;
    logic [DEFICIT_HIGH_W-1:0] high;
    logic [DEFICIT_HIGH_W-1:0] high_carry;
    low = {1'b0, left[DEFICIT_LOW_W-1:0]} + {1'b0, right[DEFICIT_LOW_W-1:0]} +
        (DEFICIT_LOW_W + 1)'(carry_in);
    high = left[DEFICIT_W-1:DEFICIT_LOW_W] + right[DEFICIT_W-1:DEFICIT_LOW_W];
    high_carry = left[DEFICIT_W-1:DEFICIT_LOW_W] + right[DEFICIT_W-1:DEFICIT_LOW_W] +
        DEFICIT_HIGH_W'(1);
    return {low[DEFICIT_LOW_W] ? high_carry : high, low[DEFICIT_LOW_W-1:0]};
  endfunction

  // Carry-save step of three operands into a sum and a carry vector
  function automatic logic [1:0][DEFICIT_W-1:0] save_carry(deficit_t a, deficit_t b, deficit_t c);
    logic [1:0][DEFICIT_W-1:0] vectors;
    vectors[0] = a ^ b ^ c;
    vectors[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return vectors;
  endfunction

  // Counter differences, one charge a cycle. The counters are taken into a
  // register first, because they come from the far side of the engine. A count
  // reaches the credit flags 4 cycles later: sample, difference, sum, flag.
  logic [NUM_CTX-1:0][BYTE_COUNT_W-1:0] bytes_r;
  logic [NUM_CTX-1:0][BYTE_COUNT_W-1:0] bytes_q;
  logic [NUM_CTX-1:0][BYTE_COUNT_W-1:0] charge_r;

  always_ff @(posedge i_clk) begin
    bytes_r <= i_ctx_bytes;
    bytes_q <= bytes_r;
    for (int c = 0; c < NUM_CTX; c++) begin
      charge_r[c] <= select_count_sum(bytes_r[c], ~bytes_q[c], 1'b1);
    end
    if (!i_rst_n) begin
      bytes_q  <= i_ctx_bytes;
      charge_r <= '0;
    end
  end

  // Bound terms of each quantum, formed in a stage of their own so that the
  // loop below adds only registered offsets. The quantum is delayed with them.
  quantum_t [NUM_CTX-1:0] quantum_r;
  deficit_t [NUM_CTX-1:0] ceiling_r;
  deficit_t [NUM_CTX-1:0] ceiling_low_r;
  deficit_t [NUM_CTX-1:0] gain_ceiling_r;
  deficit_t [NUM_CTX-1:0] gain_floor_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      deficit_t quantum;
      quantum = DEFICIT_W'(i_quantum[c]);
      quantum_r[c] <= i_quantum[c];
      ceiling_r[c] <= quantum << BOUND_SHIFT;
      // 16 Q - 1, 15 Q and 17 Q - 1
      ceiling_low_r[c] <= (quantum << BOUND_SHIFT) - 1'b1;
      gain_ceiling_r[c] <= (quantum << BOUND_SHIFT) - quantum;
      gain_floor_r[c] <= (quantum << BOUND_SHIFT) + quantum - 1'b1;
    end
  end

  // Rounds, at most one every ROUND_SPACING cycles. The quantum and bounds of
  // a round are taken when it is accepted and applied in the next cycle.
  logic [1:0] spacing_r;
  logic round_accept;
  logic [NUM_CTX-1:0] stop_r;
  logic [NUM_CTX-1:0] class_r;
  logic [NUM_CTX-1:0] cleared_r;
  quantum_t [NUM_CTX-1:0] gain_r;
  deficit_t [NUM_CTX-1:0] bound_r;
  deficit_t [NUM_CTX-1:0] floor_r;
  deficit_t [NUM_CTX-1:0] bound_low_r;
  deficit_t [NUM_CTX-1:0] over_offset_r;
  deficit_t [NUM_CTX-1:0] under_offset_r;

  assign round_accept = i_round_request && (spacing_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spacing_r <= '0;
      stop_r <= '0;
      class_r <= '0;
      cleared_r <= '0;
      gain_r <= '0;
      bound_r <= {NUM_CTX{RESET_BOUND}};
      floor_r <= {NUM_CTX{-RESET_BOUND}};
      bound_low_r <= {NUM_CTX{RESET_BOUND - 1'b1}};
      over_offset_r <= {NUM_CTX{~RESET_BOUND}};
      under_offset_r <= {NUM_CTX{RESET_BOUND - 1'b1}};
    end else begin
      if (round_accept) begin
        spacing_r <= 2'(ROUND_SPACING - 1);
      end else if (spacing_r != '0) begin
        spacing_r <= spacing_r - 1'b1;
      end
      stop_r <= i_stop;
      class_r <= i_deadline_class;
      // A stop falls only when software resets the context
      cleared_r <= stop_r & ~i_stop;
      for (int c = 0; c < NUM_CTX; c++) begin
        logic gains;
        gains = round_accept && !i_deadline_class[c] && !i_stop[c];
        gain_r[c] <= gains ? quantum_r[c] : '0;
        // gain - bound - 1 and gain + bound - 1 of the cycle that follows
        if (gains) begin
          over_offset_r[c]  <= ~gain_ceiling_r[c];
          under_offset_r[c] <= gain_floor_r[c];
        end else if (round_accept) begin
          over_offset_r[c]  <= ~ceiling_r[c];
          under_offset_r[c] <= ceiling_low_r[c];
        end else begin
          over_offset_r[c]  <= ~bound_r[c];
          under_offset_r[c] <= bound_low_r[c];
        end
        if (round_accept) begin
          bound_r[c] <= ceiling_r[c];
          floor_r[c] <= ~ceiling_low_r[c];
          bound_low_r[c] <= ceiling_low_r[c];
        end
      end
    end
  end

  // Deficit update, one bounded sum a cycle. The sum and both bound tests
  // each take one carry-save step and one adder, so the loop holds one adder
  // depth.
  deficit_t [NUM_CTX-1:0] deficit_r;
  deficit_t [NUM_CTX-1:0] deficit_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [1:0][DEFICIT_W-1:0] sum_vectors;
      logic [1:0][DEFICIT_W-1:0] over_vectors;
      logic [1:0][DEFICIT_W-1:0] under_vectors;
      deficit_t sum;
      deficit_t over;
      deficit_t under;
      sum_vectors = save_carry(deficit_r[c], DEFICIT_W'(gain_r[c]), ~DEFICIT_W'(charge_r[c]));
      sum = select_sum(sum_vectors[0], sum_vectors[1], 1'b1);
      // sum - bound - 1, not negative when the sum is above the bound
      over_vectors = save_carry(deficit_r[c], over_offset_r[c], ~DEFICIT_W'(charge_r[c]));
      over = select_sum(over_vectors[0], over_vectors[1], 1'b1);
      // sum - floor - 1, negative when the sum is at or below the floor
      under_vectors = save_carry(deficit_r[c], under_offset_r[c], ~DEFICIT_W'(charge_r[c]));
      under = select_sum(under_vectors[0], under_vectors[1], 1'b1);
      if (!over[DEFICIT_W-1]) begin
        deficit_nxt[c] = bound_r[c];
      end else if (under[DEFICIT_W-1]) begin
        deficit_nxt[c] = floor_r[c];
      end else begin
        deficit_nxt[c] = sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        deficit_r[c] <= (class_r[c] || cleared_r[c]) ? '0 : deficit_nxt[c];
      end
    end
  end

  // Credit flags
  logic [NUM_CTX-1:0] credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        credit_r[c] <= !deficit_r[c][DEFICIT_W-1] && (deficit_r[c] != '0);
      end
    end
  end

  assign o_credit = credit_r;

  // Room of each deficit below its bound, scaled down by the largest power
  // of two in the weight, then the order of every pair by it. The lower
  // triangle is the mirror of the upper one, so every pair is ordered exactly
  // one way. The subtraction, the shift and the comparison take a stage each,
  // so the order lags the credit flags by two cycles.
  localparam int SHIFT_W = 3;

  logic [NUM_CTX-1:0][SHIFT_W-1:0] shift_r;
  deficit_t [NUM_CTX-1:0] room_r;
  deficit_t [NUM_CTX-1:0] scaled_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] ahead_r;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] equal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r  <= '0;
      room_r   <= {NUM_CTX{RESET_BOUND}};
      scaled_r <= {NUM_CTX{RESET_BOUND}};
      ahead_r  <= '0;
      equal_r  <= '1;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        shift_r[c] <= '0;
        for (int bit_index = 1; bit_index < $bits(weight_t); bit_index++) begin
          if (i_weight[c][bit_index]) begin
            shift_r[c] <= SHIFT_W'(bit_index);
          end
        end
        room_r[c]   <= bound_r[c] - deficit_r[c];
        scaled_r[c] <= $signed(room_r[c]) >>> shift_r[c];
      end
      for (int a = 0; a < NUM_CTX; a++) begin
        ahead_r[a][a] <= 1'b0;
        equal_r[a][a] <= 1'b1;
        for (int b = a + 1; b < NUM_CTX; b++) begin
          logic nearer;
          logic same;
          nearer = $signed(scaled_r[a]) < $signed(scaled_r[b]);
          same   = scaled_r[a] == scaled_r[b];
          ahead_r[a][b] <= nearer;
          ahead_r[b][a] <= !nearer && !same;
          equal_r[a][b] <= same;
          equal_r[b][a] <= same;
        end
      end
    end
  end

  assign o_ahead = ahead_r;
  assign o_equal = equal_r;

`ifndef SYNTHESIS
  logic [NUM_CTX-1:0] class_q;
  logic round_q;

  always_ff @(posedge i_clk) begin
    class_q <= class_r;
    round_q <= round_accept;
  end

  // New bounds of a round are met one cycle after they are taken
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_deficit_assert
    a_deficit_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !round_q |-> $signed(
        deficit_r[c]
    ) <= $signed(
        bound_r[c]
    ) && $signed(
        deficit_r[c]
    ) >= $signed(
        floor_r[c]
    ));

    a_deadline_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) class_q[c] |-> deficit_r[c] == '0);
  end

  // Exactly one of ahead, behind and equal for every pair
  for (genvar a = 0; a < NUM_CTX; a++) begin : g_order_assert
    for (genvar b = 0; b < NUM_CTX; b++) begin : g_pair
      a_order_exclusive :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
          {ahead_r[a][b], ahead_r[b][a], equal_r[a][b]}
      ));
    end
  end

  a_round_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      round_accept |=> !round_accept [* (ROUND_SPACING - 1)]);
`endif

endmodule
