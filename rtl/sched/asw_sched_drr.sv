// Deficit round robin among the best-effort candidates of one unit
module asw_sched_drr
  import asw_pkg::*;
  import asw_sched_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  quantum_t [     NUM_CTX-1:0] i_quantum,
    input  logic     [     NUM_CTX-1:0] i_candidates,
    input  logic     [     NUM_CTX-1:0] i_offered,
    input  logic                        i_choose,
    input  logic                        i_take,
    input  logic                        i_charge_valid,
    input  ctx_t                        i_charge_ctx,
    input  logic     [BYTE_COUNT_W-1:0] i_charge_bytes,
    input  ctx_t                        i_live_ctx,
    output deficit_t                    o_live_deficit,
    output logic                        o_choice_valid,
    output ctx_t                        o_choice_ctx
);

  deficit_t [NUM_CTX-1:0] deficit_r;
  ctx_t turn_r;
  deficit_t live_deficit_r;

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
  logic [NUM_CTX-1:0] refill_members_r;

  assign ready  = i_candidates & positive;
  assign refill = i_choose && !refill_r && (i_candidates != '0) && (ready == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= 1'b0;
      refill_members_r <= '0;
    end else begin
      refill_r <= refill;
      refill_members_r <= i_candidates;
    end
  end

  // Turn holder first, then upward from the turn pointer
  always_comb begin
    o_choice_valid = 1'b0;
    o_choice_ctx   = turn_r;
    if (refill_r) begin
      o_choice_valid = 1'b0;
    end else if (ready[turn_r]) begin
      o_choice_valid = 1'b1;
    end else begin
      for (int step = NUM_CTX - 1; step >= 1; step--) begin
        if (ready[CTX_W'(turn_r+CTX_W'(step))]) begin
          o_choice_valid = 1'b1;
          o_choice_ctx   = CTX_W'(turn_r + CTX_W'(step));
        end
      end
    end
  end

  // Deficit sums in two halves. The upper half is built for both carries and
  // picked by the lower half's carry, which halves the carry chain into the
  // deficit registers.
  localparam int LOW_W = DEFICIT_W / 2;
  localparam int HIGH_W = DEFICIT_W - LOW_W;

  function automatic deficit_t split_add(deficit_t base, deficit_t step);
    logic [ LOW_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_carry;
    low = {1'b0, base[LOW_W-1:0]} + {1'b0, step[LOW_W-1:0]};
    high = base[DEFICIT_W-1:LOW_W] + step[DEFICIT_W-1:LOW_W];
    high_carry = base[DEFICIT_W-1:LOW_W] + step[DEFICIT_W-1:LOW_W] + HIGH_W'(1);
    return {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};
  endfunction

  function automatic deficit_t split_subtract(deficit_t base, deficit_t step);
    logic [ LOW_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_borrow;
    low = {1'b0, base[LOW_W-1:0]} - {1'b0, step[LOW_W-1:0]};
    high = base[DEFICIT_W-1:LOW_W] - step[DEFICIT_W-1:LOW_W];
    high_borrow = base[DEFICIT_W-1:LOW_W] - step[DEFICIT_W-1:LOW_W] - HIGH_W'(1);
    return {low[LOW_W] ? high_borrow : high, low[LOW_W-1:0]};
  endfunction

  // Charge, refill round and forfeit of unused credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_charge_valid && (i_charge_ctx == CTX_W'(c))) begin
          deficit_r[c] <= split_subtract(deficit_r[c], DEFICIT_W'(i_charge_bytes));
        end else if (refill_r && refill_members_r[c]) begin
          deficit_r[c] <= split_add(deficit_r[c], DEFICIT_W'(i_quantum[c]));
        end else if (!i_offered[c] && positive[c]) begin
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

  always_ff @(posedge i_clk) begin
    live_deficit_r <= deficit_r[i_live_ctx];
  end

  assign o_live_deficit = live_deficit_r;

`ifndef SYNTHESIS
  // A charge lands two cycles after a release and a choice waits longer
  a_charge_not_in_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_charge_valid && refill_r));

  a_take_has_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_choice_valid);

  // A context is charged only after it was chosen with credit
  a_deficit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deficit_r[i_live_ctx][DEFICIT_W-1] == deficit_r[i_live_ctx][DEFICIT_W-2]);
`endif

endmodule
