// Running segment of one scheduler unit: give-way, give-up and inheritance.
//
// While deadline work waits, a best-effort segment is told to stop at its next
// preemption point and its context is boosted, and a context that left work
// draining on the unit keeps a boost of its own while the unit is needed by
// others. A best-effort segment whose turn has ended is told to give way, and
// given up once it has been stalled for GIVE_UP_CYCLES.
module asw_sched_running
  import asw_pkg::*;
  import asw_sched_pkg::*;
#(
    parameter int UNIT = UNIT_WARP
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [NUM_CTX-1:0] i_deadline_class,
    input  logic [NUM_CTX-1:0] i_ctx_draining,
    input  logic [NUM_CTX-1:0] i_unit_waiting,
    input  logic [NUM_CTX-1:0] i_unit_issued,
    input  logic [NUM_CTX-1:0] i_blocked,
    input  logic [NUM_CTX-1:0] i_stopped_busy,
    input  logic               i_accept,
    input  logic               i_offer_waits,
    input  ctx_t               i_start_ctx,
    input  logic               i_release_valid,
    input  logic               i_running,
    input  ctx_t               i_run_ctx,
    input  logic               i_run_best_effort,
    input  logic               i_run_stream,
    input  logic               i_run_redo,
    input  logic               i_deadline_waits,
    input  logic               i_others_wait,
    input  logic               i_turn_ended,
    output logic               o_contested,
    output logic               o_preempt,
    output logic               o_give_up,
    output logic               o_boost,
    output logic [NUM_CTX-1:0] o_drain_boost
);

  localparam bit IS_SCAT = (UNIT == int'(UNIT_SCAT));

  logic               preempt_r;
  logic               boost_r;
  logic [NUM_CTX-1:0] leftover_r;
  logic [NUM_CTX-1:0] drain_boost_r;

  // A scatter job keeps the unit by its lock, so its turn is not timed
  assign o_contested = !IS_SCAT && i_running && i_run_best_effort && i_others_wait;

  // Preemption and inheritance, held until the release. A scatter job whose
  // turn ends keeps its lock, so only the give-up acts on it. A best-effort
  // stream strip cannot be given up, so once it has stalled as long as a
  // give-up waits with its context blocked, it is boosted instead, and the
  // candidates behind it wait at most for the rest of the strip.
  logic                     give_way;
  logic                     stream_stuck;
  logic [STALL_COUNT_W-1:0] stall_count_r;

  assign stream_stuck = i_run_stream && (stall_count_r == STALL_COUNT_W'(GIVE_UP_CYCLES))
      && i_turn_ended && i_blocked[i_run_ctx];

  assign give_way = !IS_SCAT && !i_run_stream && i_turn_ended;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preempt_r <= 1'b0;
      boost_r   <= 1'b0;
    end else if (i_release_valid || !i_running) begin
      preempt_r <= 1'b0;
      boost_r   <= 1'b0;
    end else if (i_run_best_effort) begin
      if (i_deadline_waits || stream_stuck) begin
        boost_r <= 1'b1;
      end
      if ((!i_run_stream && i_deadline_waits) || give_way) begin
        preempt_r <= 1'b1;
      end
    end
  end

  assign o_preempt = preempt_r;
  assign o_boost   = boost_r;

  // Stalled cycles of the running best-effort context. A redo is given up
  // again only while its context is blocked, so a slow context finishes it.
  logic                     give_up_r;
  logic                     stalled;
  logic                     give_up_due;

  assign stalled = i_unit_waiting[i_run_ctx] && !i_unit_issued[i_run_ctx];
  assign give_up_due = i_running && i_run_best_effort && !i_run_stream &&
      (stall_count_r == STALL_COUNT_W'(GIVE_UP_CYCLES)) && i_turn_ended && !i_deadline_waits &&
      (!i_run_redo || i_blocked[i_run_ctx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_count_r <= '0;
      give_up_r <= 1'b0;
    end else if (i_release_valid || !i_running || !i_run_best_effort) begin
      stall_count_r <= '0;
      give_up_r <= 1'b0;
    end else begin
      if (!stalled) begin
        stall_count_r <= '0;
      end else if (stall_count_r != STALL_COUNT_W'(GIVE_UP_CYCLES)) begin
        stall_count_r <= stall_count_r + 1'b1;
      end
      if (give_up_due) begin
        give_up_r <= 1'b1;
      end
    end
  end

  assign o_give_up = give_up_r;

  // A unit can hold requests of a context after its release, ahead of the
  // work that takes the unit next. Such a context is boosted while deadline
  // work waits, or while it is blocked and another context runs here or waits
  // here after a stop, and keeps the boost until its work has drained or it
  // starts again. Without the second term a blocked context's leftovers would
  // hold every later segment of the unit, and the drain of an aborted context
  // that no segment follows, for as long as it stays blocked. A context that is
  // only slow is not boosted for another best-effort context, so its bucket and
  // the best-effort cap still hold for its leftovers. Only a context that ran
  // here since its draining bit last fell counts, so traffic of other units
  // does not earn a boost on this one.
  //
  // A blocked context whose own segment is being given up is boosted as well.
  // The warp unit's discard gate waits for the context's earlier strips, and
  // their reads would otherwise wait for its tokens with the unit held. So is
  // a blocked context while a start waits to be taken, its own next strip
  // included, because the unit may take it only once the leftovers drain.
  logic [NUM_CTX-1:0] other_runs;
  logic [NUM_CTX-1:0] other_stops;
  logic [NUM_CTX-1:0] own_give_up;
  logic [NUM_CTX-1:0] start_waits;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      other_runs[c] = i_running && (i_run_ctx != CTX_W'(c)) && i_blocked[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      other_stops[c] = ((i_stopped_busy & ~(NUM_CTX'(1) << c)) != '0) && i_blocked[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      own_give_up[c] = give_up_r && (i_run_ctx == CTX_W'(c)) && i_blocked[c];
      start_waits[c] = i_offer_waits && i_blocked[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leftover_r <= '0;
      drain_boost_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        leftover_r[c] <= (i_accept && (i_start_ctx == CTX_W'(c))) ||
            (i_running && (i_run_ctx == CTX_W'(c))) || (leftover_r[c] && i_ctx_draining[c]);
        drain_boost_r[c] <= leftover_r[c] && i_ctx_draining[c] && !i_deadline_class[c] &&
            (i_deadline_waits || other_runs[c] || other_stops[c] || own_give_up[c] ||
             start_waits[c] || drain_boost_r[c]) &&
            !(i_accept && (i_start_ctx == CTX_W'(c)));
      end
    end
  end

  assign o_drain_boost = drain_boost_r;

`ifndef SYNTHESIS
  logic [7:0] boost_wait_r;
  logic [NUM_CTX-1:0] draining_q;
  logic [NUM_CTX-1:0] leftover_q;

  always_ff @(posedge i_clk) begin
    draining_q <= i_ctx_draining;
    leftover_q <= leftover_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boost_wait_r <= '0;
    end else begin
      boost_wait_r <= (i_running && i_run_best_effort && i_deadline_waits && !boost_r) ?
          boost_wait_r + 1'b1 : '0;
    end
  end

  a_preempt_best_effort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      preempt_r |-> i_running && i_run_best_effort && !i_run_stream);

  a_boost_best_effort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      boost_r |-> i_running && i_run_best_effort);

  a_drain_boost_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (drain_boost_r & ~draining_q) == '0 && (drain_boost_r & ~leftover_q) == '0);

  a_give_up_best_effort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      give_up_r |-> i_running && i_run_best_effort && !i_run_stream);

  a_give_up_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      give_up_r && !i_release_valid |=> give_up_r);

  a_boost_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) boost_wait_r <= 8'(BOOST_BOUND));
`endif

endmodule
