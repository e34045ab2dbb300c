// Byte deficit of every best-effort context, shared by the four units.
//
// Each context's byte counter is differenced once a cycle, and the difference
// is charged to its deficit together with a refill round when one is applied,
// in a single bounded sum a cycle. Rounds are asked for by the units' choices
// and spaced so that every unit has seen the last one before the next is
// taken. The units read only the registered credit flags.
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
    input  logic                                     i_round_request,
    output logic     [NUM_CTX-1:0]                   o_credit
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
  // register first, because they come from the far side of the engine.
  logic [NUM_CTX-1:0][BYTE_COUNT_W-1:0] bytes_r;
  logic [NUM_CTX-1:0][BYTE_COUNT_W-1:0] bytes_q;
  logic [NUM_CTX-1:0][BYTE_COUNT_W-1:0] charge_r;

  always_ff @(posedge i_clk) begin
    bytes_r <= i_ctx_bytes;
    bytes_q <= bytes_r;
    for (int c = 0; c < NUM_CTX; c++) begin
      charge_r[c] <= bytes_r[c] - bytes_q[c];
    end
    if (!i_rst_n) begin
      bytes_q  <= i_ctx_bytes;
      charge_r <= '0;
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
        gain_r[c] <= (round_accept && !i_deadline_class[c] && !i_stop[c]) ? i_quantum[c] : '0;
        if (round_accept) begin
          bound_r[c] <= DEFICIT_W'(i_quantum[c]) << BOUND_SHIFT;
          floor_r[c] <= -(DEFICIT_W'(i_quantum[c]) << BOUND_SHIFT);
        end
      end
    end
  end

  // Deficit update, one bounded sum a cycle. The sum and both bound tests
  // share one carry-save stage, so the loop holds one adder depth.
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
      over_vectors = save_carry(sum_vectors[0], sum_vectors[1], ~bound_r[c]);
      over = select_sum(over_vectors[0], over_vectors[1], 1'b1);
      // sum - floor, negative when the sum is below the floor
      under_vectors = save_carry(sum_vectors[0], sum_vectors[1], ~floor_r[c]);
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

  a_round_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      round_accept |=> !round_accept [* (ROUND_SPACING - 1)]);
`endif

endmodule
