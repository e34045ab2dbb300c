// Deficit round robin among the best-effort candidates of one unit
module asw_sched_drr
  import asw_pkg::*;
  import asw_sched_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  quantum_t [     NUM_CTX-1:0] i_quantum,
    input  weight_t  [     NUM_CTX-1:0] i_weight,
    input  logic     [     NUM_CTX-1:0] i_candidates,
    input  logic     [     NUM_CTX-1:0] i_offered,
    input  logic                        i_choose,
    input  logic                        i_take,
    input  logic                        i_contested,
    input  logic                        i_charge_valid,
    input  ctx_t                        i_charge_ctx,
    input  logic     [BYTE_COUNT_W-1:0] i_charge_bytes,
    input  ctx_t                        i_live_ctx,
    output deficit_t                    o_live_deficit,
    output logic                        o_turn_expired,
    output logic                        o_choice_valid,
    output ctx_t                        o_choice_ctx
);

  deficit_t [NUM_CTX-1:0] deficit_r;
  ctx_t turn_r;
  deficit_t live_deficit_r;

  // Halves of a deficit sum. The upper half is built for both carries and
  // picked by the lower half's carry, which halves the carry chain. A
  // difference is the sum with the inverted step and a carry in.
  function automatic deficit_halves_t split_sum(deficit_t base, deficit_t step, logic subtract);
    deficit_t operand;
    deficit_halves_t halves;
    operand = subtract ? ~step : step;
    halves.low = {1'b0, base[DEFICIT_LOW_W-1:0]} + {1'b0, operand[DEFICIT_LOW_W-1:0]} +
        (DEFICIT_LOW_W + 1)'(subtract);
    halves.high = base[DEFICIT_W-1:DEFICIT_LOW_W] + operand[DEFICIT_W-1:DEFICIT_LOW_W];
    halves.high_carry = base[DEFICIT_W-1:DEFICIT_LOW_W] + operand[DEFICIT_W-1:DEFICIT_LOW_W] +
        DEFICIT_HIGH_W'(1);
    return halves;
  endfunction

  function automatic deficit_t join_sum(deficit_halves_t halves);
    return {
      halves.low[DEFICIT_LOW_W] ? halves.high_carry : halves.high, halves.low[DEFICIT_LOW_W-1:0]
    };
  endfunction

  // Turn length while other best-effort work waits
  logic [TURN_COUNT_W-1:0] turn_cycles_r;
  logic expired_r;
  logic [NUM_CTX-1:0] turn_onehot;
  logic pass_over;

  assign turn_onehot = NUM_CTX'(1) << turn_r;

  // An expired turn is passed over only when another candidate can take it
  assign pass_over = expired_r && ((i_candidates & ~turn_onehot) != '0);
  assign o_turn_expired = expired_r && (i_live_ctx == turn_r);

  // Candidates with credit left
  logic [NUM_CTX-1:0] positive;
  logic [NUM_CTX-1:0] ready;
  logic refill;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      positive[c] = !deficit_r[c][DEFICIT_W-1] && (deficit_r[c] != '0);
    end
  end

  // A refill round is registered first and applied in the next cycle, which
  // keeps the deficit adders off the choice logic. No choice is made meanwhile.
  logic refill_r;
  logic refilled_r;
  logic [NUM_CTX-1:0] refill_members_r;

  assign ready  = i_candidates & positive & ~(pass_over ? turn_onehot : '0);
  assign refill = i_choose && !refill_r && (i_candidates != '0) && (ready == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= 1'b0;
      refill_members_r <= '0;
    end else begin
      refill_r <= refill;
      refill_members_r <= i_candidates & ~positive;
    end
  end

  // A refill round passes the turn on, so the turn holder is searched last in
  // the choice after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refilled_r <= 1'b0;
    end else if (refill_r) begin
      refilled_r <= 1'b1;
    end else if (i_take) begin
      refilled_r <= 1'b0;
    end
  end

  // Turn holder first, then upward from the turn pointer
  always_comb begin
    o_choice_valid = 1'b0;
    o_choice_ctx   = turn_r;
    if (refill_r) begin
      o_choice_valid = 1'b0;
    end else if (ready[turn_r] && !refilled_r) begin
      o_choice_valid = 1'b1;
    end else begin
      for (int step = NUM_CTX; step >= 1; step--) begin
        if (ready[CTX_W'(turn_r+CTX_W'(step))]) begin
          o_choice_valid = 1'b1;
          o_choice_ctx   = CTX_W'(turn_r + CTX_W'(step));
        end
      end
    end
  end

  // Charge in two stages, halves first and the pick in the next cycle
  logic charge_r;
  ctx_t charge_ctx_r;
  deficit_halves_t charge_halves_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r <= 1'b0;
    end else begin
      charge_r <= i_charge_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    charge_ctx_r <= i_charge_ctx;
    charge_halves_r <= split_sum(deficit_r[i_charge_ctx], DEFICIT_W'(i_charge_bytes), 1'b1);
  end

  // Charge, refill round and forfeit of unused credit. The context being
  // charged keeps its deficit until the charge lands. A holder passed over
  // with credit left keeps it and gains nothing in the refill round, so it
  // never holds more than one quantum.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (charge_r && (charge_ctx_r == CTX_W'(c))) begin
          deficit_r[c] <= join_sum(charge_halves_r);
        end else if (i_charge_valid && (i_charge_ctx == CTX_W'(c))) begin
          deficit_r[c] <= deficit_r[c];
        end else if (refill_r && refill_members_r[c]) begin
          deficit_r[c] <= join_sum(split_sum(deficit_r[c], DEFICIT_W'(i_quantum[c]), 1'b0));
        end else if (positive[c] && !i_offered[c]) begin
          deficit_r[c] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= CTX_W'(NUM_CTX - 1);
    end else if (i_take) begin
      turn_r <= o_choice_ctx;
    end
  end

  // The count restarts whenever the turn passes to another context or a
  // refill round begins a new one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_cycles_r <= '0;
      expired_r <= 1'b0;
    end else if ((i_take && (o_choice_ctx != turn_r)) || refill_r) begin
      turn_cycles_r <= '0;
      expired_r <= 1'b0;
    end else begin
      if (i_contested && (i_live_ctx == turn_r) && !expired_r) begin
        turn_cycles_r <= turn_cycles_r + 1'b1;
      end
      if (turn_cycles_r[TURN_COUNT_W-1:TURN_SHIFT] >= i_weight[turn_r]) begin
        expired_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    live_deficit_r <= deficit_r[i_live_ctx];
  end

  assign o_live_deficit = live_deficit_r;

`ifndef SYNTHESIS
  // A charge reaches the deficit five cycles after a release and a choice waits longer
  a_charge_not_in_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_charge_valid || charge_r) && (refill_r || i_choose)));

  a_take_has_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_choice_valid);

  a_pass_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && pass_over |-> o_choice_ctx != turn_r);

  // A context is charged only after it was chosen with credit
  a_deficit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deficit_r[i_live_ctx][DEFICIT_W-1] == deficit_r[i_live_ctx][DEFICIT_W-2]);
`endif

endmodule
