// Best-effort turn of one unit: the choice by deficit and the turn's end.
//
// The turn holder keeps the unit while it has credit and its turn has not run
// out of time. Otherwise the turn passes to the candidate with credit whose
// room below its upper bound, in quanta, is least, ties in round-robin order,
// but a context whose last turn here ran out of time waits until every other
// one with credit has had a turn since. When no candidate has credit we ask
// for refill rounds, and on the flow unit a turn lasts at least the flow
// quantum, because a switch there is costly.
module asw_sched_turn
  import asw_pkg::*;
  import asw_sched_pkg::*;
#(
    parameter int UNIT = UNIT_WARP
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  weight_t  [NUM_CTX-1:0]                   i_weight,
    input  logic     [NUM_CTX-1:0]                   i_credit,
    input  logic     [NUM_CTX-1:0][     NUM_CTX-1:0] i_ahead,
    input  logic     [NUM_CTX-1:0][     NUM_CTX-1:0] i_equal,
    // Only the flow unit's turn counts flow bytes
    /* verilator lint_off UNUSEDSIGNAL */
    input  quantum_t [NUM_CTX-1:0]                   i_flow_quantum,
    input  logic     [NUM_CTX-1:0][BYTE_COUNT_W-1:0] i_flow_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_CTX-1:0]                   i_candidates,
    input  logic                                     i_choose,
    input  logic                                     i_take,
    input  logic                                     i_contested,
    input  logic                                     i_running_best_effort,
    input  ctx_t                                     i_live_ctx,
    input  logic                                     i_others_wait,
    input  logic                                     i_other_offers,
    output logic                                     o_round_request,
    output logic                                     o_turn_ended,
    output logic                                     o_choice_valid,
    output ctx_t                                     o_choice_ctx
);

  localparam bit IS_FLOW = (UNIT == int'(UNIT_FLOW));
  localparam bit IS_SCAT = (UNIT == int'(UNIT_SCAT));
  localparam int DELTA_HALF_W = BYTE_COUNT_W / 2;
  localparam int AGE_W = 3;
  // Cycles from a turn's start until its flow byte count reaches the flag
  localparam int FLOW_AGE = 5;

  ctx_t turn_r;
  logic [NUM_CTX-1:0] turn_onehot;
  logic passed;

  assign turn_onehot = NUM_CTX'(1) << turn_r;
  assign passed = i_take && (o_choice_ctx != turn_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= CTX_W'(NUM_CTX - 1);
    end else if (i_take) begin
      turn_r <= o_choice_ctx;
    end
  end

  // Turn length while other best-effort work waits
  logic [TURN_COUNT_W-1:0] turn_cycles_r;
  logic expired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_cycles_r <= '0;
      expired_r <= 1'b0;
    end else if (passed) begin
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

  // Flow bytes of the turn, differenced in two 16-bit halves
  logic flow_short;

  if (IS_FLOW) begin : g_flow_turn
    logic [       AGE_W-1:0] flow_age_r;
    logic                    sample_r;
    logic                    flow_turn_r;
    logic [BYTE_COUNT_W-1:0] flow_start_r;
    logic [BYTE_COUNT_W-1:0] flow_now_r;
    logic [  DELTA_HALF_W:0] moved_low_r;
    logic [DELTA_HALF_W-1:0] now_high_r;
    logic [DELTA_HALF_W-1:0] start_high_r;
    logic [BYTE_COUNT_W-1:0] moved_r;
    logic                    flow_met_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flow_age_r  <= '0;
        sample_r    <= 1'b0;
        flow_turn_r <= 1'b0;
      end else begin
        sample_r <= passed;
        if (sample_r) begin
          flow_turn_r <= 1'b1;
        end
        if (sample_r) begin
          flow_age_r <= '0;
        end else if (flow_age_r != AGE_W'(FLOW_AGE)) begin
          flow_age_r <= flow_age_r + 1'b1;
        end
      end
    end

    // The holder cannot move flow bytes before its segment is accepted, so
    // the count is sampled in the cycle after the turn passes.
    always_ff @(posedge i_clk) begin
      if (sample_r) begin
        flow_start_r <= i_flow_bytes[turn_r];
      end
      flow_now_r <= i_flow_bytes[turn_r];
      moved_low_r <= {1'b0, flow_now_r[DELTA_HALF_W-1:0]} +
          {1'b0, ~flow_start_r[DELTA_HALF_W-1:0]} + (DELTA_HALF_W + 1)'(1);
      now_high_r <= flow_now_r[BYTE_COUNT_W-1:DELTA_HALF_W];
      start_high_r <= flow_start_r[BYTE_COUNT_W-1:DELTA_HALF_W];
      moved_r <= {
        now_high_r + ~start_high_r + DELTA_HALF_W'(moved_low_r[DELTA_HALF_W]),
        moved_low_r[DELTA_HALF_W-1:0]
      };
      flow_met_r <= moved_r >= i_flow_quantum[turn_r];
    end

    // The turn pointer after reset holds no turn that counts
    assign flow_short = flow_turn_r && ((flow_age_r != AGE_W'(FLOW_AGE)) || !flow_met_r);
  end else begin : g_no_flow_turn
    assign flow_short = 1'b0;
  end

  // Turns owed before a timed-out holder goes again. When a turn that ended
  // by time passes on, its row lists every other context, and a context's
  // column is cleared when it is chosen. The rows are written in the cycle
  // after the choice to keep them off its path, which is safe because a unit
  // chooses at most once in three cycles.
  logic [NUM_CTX-1:0][NUM_CTX-1:0] owed_r;
  logic taken_r;
  logic timed_pass_r;
  ctx_t taken_ctx_r;
  ctx_t timed_holder_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
      timed_pass_r <= 1'b0;
    end else begin
      taken_r <= i_take;
      timed_pass_r <= passed && expired_r;
    end
    taken_ctx_r <= o_choice_ctx;
    timed_holder_r <= turn_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else if (taken_r) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        owed_r[c][taken_ctx_r] <= 1'b0;
      end
      owed_r[taken_ctx_r] <= '0;
      if (timed_pass_r) begin
        owed_r[timed_holder_r] <= ~((NUM_CTX'(1) << timed_holder_r) | (NUM_CTX'(1) << taken_ctx_r));
      end
    end
  end

  // An expired turn is passed over only when another candidate can take it.
  // A context whose last turn ended by time sits out while one that it owes a
  // turn has credit, because a slow context keeps the least room and would
  // otherwise win every turn.
  logic pass_over;
  logic [NUM_CTX-1:0] eligible;
  logic [NUM_CTX-1:0] deferred;
  logic [NUM_CTX-1:0] members;
  logic [NUM_CTX-1:0] ready;
  logic keep;
  logic starved_r;

  assign pass_over = expired_r && ((i_candidates & ~turn_onehot) != '0);
  assign eligible  = i_candidates & ~(pass_over ? turn_onehot : '0);

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      deferred[c] = (owed_r[c] & eligible & i_credit) != '0;
    end
  end

  assign members = eligible & ~deferred;
  assign ready = members & i_credit;
  assign keep = !starved_r && i_candidates[turn_r] && !expired_r &&
      (i_credit[turn_r] || flow_short);

  // Round-robin order from the turn pointer, the holder last
  logic [NUM_CTX-1:0][NUM_CTX-1:0] earlier;

  always_comb begin
    for (int a = 0; a < NUM_CTX; a++) begin
      for (int b = 0; b < NUM_CTX; b++) begin
        earlier[a][b] = CTX_W'(CTX_W'(a) - turn_r - 1'b1) < CTX_W'(CTX_W'(b) - turn_r - 1'b1);
      end
    end
  end

  // Nearest its bound among the members with credit. A context is best when
  // no other ready one is ahead of it, or equal and earlier in the rotation.
  logic [NUM_CTX-1:0] best;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      best[c] = ready[c];
      for (int o = 0; o < NUM_CTX; o++) begin
        if (o != c && ready[o] && !(i_ahead[c][o] || (i_equal[c][o] && earlier[c][o]))) begin
          best[c] = 1'b0;
        end
      end
    end
  end

  // Turn holder first, then the best
  always_comb begin
    o_choice_valid = keep || (best != '0);
    o_choice_ctx   = '0;
    if (keep) begin
      o_choice_ctx = turn_r;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        o_choice_ctx = o_choice_ctx | (best[c] ? CTX_W'(c) : '0);
      end
    end
  end

  // No member has credit. Refill rounds follow until one has, and the choice
  // after them searches with the holder last.
  assign o_round_request = i_choose && (members != '0) && (ready == '0) && !keep;

  // A choice that deadline work interrupts starts afresh
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starved_r <= 1'b0;
    end else if (i_take || !i_choose) begin
      starved_r <= 1'b0;
    end else if (o_round_request) begin
      starved_r <= 1'b1;
    end
  end

  // Turn ended for the running holder
  logic ended_by_credit;

  // Whether the others have credit does not matter, because the choice after
  // the turn asks for rounds when none of them has
  assign ended_by_credit = !i_credit[turn_r] && !flow_short;
  assign o_turn_ended = i_running_best_effort && (i_live_ctx == turn_r) &&
      ((i_others_wait && (expired_r || ended_by_credit)) || (IS_SCAT && i_other_offers));

`ifndef SYNTHESIS
  a_take_has_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_choice_valid);

  a_pass_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && pass_over |-> o_choice_ctx != turn_r);

  a_best_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ready != '0) |-> $onehot(best));

  // Debts cannot form a circle, so some context with credit always owes
  // nothing
  a_owed_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((eligible & i_credit) != '0) |-> (ready != '0));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_owed_assert
    a_owed_not_self :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_r[c][c]);
  end

  a_owed_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r |-> !i_take);

  a_choice_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_choice_valid |-> i_candidates[o_choice_ctx]);

  if (IS_SCAT) begin : g_scat_assert
    a_scatter_untimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !expired_r);
  end
`endif

endmodule
