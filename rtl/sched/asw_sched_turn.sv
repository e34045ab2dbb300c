// Best-effort turn of one unit: the round-robin choice and the turn's end.
//
// The turn holder keeps the unit while it has credit and its turn has not run
// out of time, otherwise the turn passes upward to the next candidate with
// credit. When no candidate has credit we ask for refill rounds and then search
// with the holder last. On the flow unit a turn lasts at least the flow
// quantum in bytes of the flow streams, because a switch there is costly.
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

  // An expired turn is passed over only when another candidate can take it
  logic pass_over;
  logic [NUM_CTX-1:0] members;
  logic [NUM_CTX-1:0] ready;
  logic keep;
  logic starved_r;

  assign pass_over = expired_r && ((i_candidates & ~turn_onehot) != '0);
  assign members = i_candidates & ~(pass_over ? turn_onehot : '0);
  assign ready = members & i_credit;
  assign keep = !starved_r && i_candidates[turn_r] && !expired_r &&
      (i_credit[turn_r] || flow_short);

  // Turn holder first, then upward from the turn pointer
  always_comb begin
    o_choice_valid = 1'b0;
    o_choice_ctx   = turn_r;
    if (keep) begin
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

  a_choice_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_choice_valid |-> i_candidates[o_choice_ctx]);

  if (IS_SCAT) begin : g_scat_assert
    a_scatter_untimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !expired_r);
  end
`endif

endmodule
