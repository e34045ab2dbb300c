// Running segment of one scheduler unit: charge, give-way and inheritance.
//
// We follow the bytes that the running context has moved since its start, both
// for the charge at its release and for the warp unit's give-way to other
// best-effort work. While deadline work waits, a best-effort segment is told to
// stop at its next preemption point and its context is boosted, and a context
// that left work draining on the unit keeps a boost of its own.
module asw_sched_running
  import asw_pkg::*;
  import asw_sched_pkg::*;
#(
    parameter int UNIT = UNIT_WARP
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic     [     NUM_CTX-1:0][BYTE_COUNT_W-1:0] i_ctx_bytes,
    input  logic     [     NUM_CTX-1:0]                   i_deadline_class,
    input  logic     [     NUM_CTX-1:0]                   i_ctx_draining,
    input  logic                                          i_accept,
    input  ctx_t                                          i_start_ctx,
    input  logic                                          i_release_valid,
    input  logic                                          i_running,
    input  ctx_t                                          i_run_ctx,
    input  logic                                          i_run_best_effort,
    input  logic                                          i_run_stream,
    input  logic                                          i_deadline_waits,
    input  logic                                          i_others_wait,
    input  deficit_t                                      i_live_deficit,
    input  logic                                          i_turn_expired,
    output logic                                          o_contested,
    output logic                                          o_charge_valid,
    output logic     [BYTE_COUNT_W-1:0]                   o_charge_bytes,
    output logic                                          o_preempt,
    output logic                                          o_boost,
    output logic     [     NUM_CTX-1:0]                   o_drain_boost
);

  localparam bit IS_WARP = (UNIT == int'(UNIT_WARP));
  localparam bit IS_SCAT = (UNIT == int'(UNIT_SCAT));
  localparam int DELTA_HALF_W = BYTE_COUNT_W / 2;
  localparam int AGE_W = 3;
  // Cycles from a start until the byte difference of the new segment reaches
  // the exhausted flag
  localparam int LIVE_AGE = 4;

  logic [       AGE_W-1:0] run_age_r;
  logic [BYTE_COUNT_W-1:0] start_bytes_r;
  logic [BYTE_COUNT_W-1:0] bytes_now_r;
  logic [  DELTA_HALF_W:0] delta_low_r;
  logic [DELTA_HALF_W-1:0] now_high_r;
  logic [DELTA_HALF_W-1:0] start_high_r;
  logic [BYTE_COUNT_W-1:0] delta_r;
  logic                    exhausted_r;
  logic                    charge_first_r;
  logic                    charge_second_r;
  logic                    charge_third_r;
  logic                    preempt_r;
  logic                    boost_r;
  logic [     NUM_CTX-1:0] leftover_r;
  logic [     NUM_CTX-1:0] drain_boost_r;

  // Age of the segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_age_r <= '0;
    end else if (i_accept) begin
      run_age_r <= '0;
    end else if (!i_release_valid && (run_age_r != AGE_W'(LIVE_AGE))) begin
      run_age_r <= run_age_r + 1'b1;
    end
  end

  // Bytes moved since the start, for the charge and the live deficit. The
  // difference is formed in two 16-bit halves over two cycles, because a 32-bit
  // carry chain does not fit the cycle at the slow corner.
  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      start_bytes_r <= i_ctx_bytes[i_start_ctx];
    end
    bytes_now_r <= i_ctx_bytes[i_run_ctx];
    delta_low_r <= {1'b0, bytes_now_r[DELTA_HALF_W-1:0]} +
        {1'b0, ~start_bytes_r[DELTA_HALF_W-1:0]} + (DELTA_HALF_W + 1)'(1);
    now_high_r <= bytes_now_r[BYTE_COUNT_W-1:DELTA_HALF_W];
    start_high_r <= start_bytes_r[BYTE_COUNT_W-1:DELTA_HALF_W];
    delta_r <= {
      now_high_r + ~start_high_r + DELTA_HALF_W'(delta_low_r[DELTA_HALF_W]),
      delta_low_r[DELTA_HALF_W-1:0]
    };
    exhausted_r <= $signed({2'b00, delta_r}) >= i_live_deficit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_first_r  <= 1'b0;
      charge_second_r <= 1'b0;
      charge_third_r  <= 1'b0;
    end else begin
      charge_first_r  <= i_release_valid && i_run_best_effort;
      charge_second_r <= charge_first_r;
      charge_third_r  <= charge_second_r;
    end
  end

  assign o_charge_valid = charge_third_r;
  assign o_charge_bytes = delta_r;

  // A scatter job keeps the unit by its lock, so its turn is not timed
  assign o_contested = !IS_SCAT && i_running && i_run_best_effort && i_others_wait;

  // Preemption and inheritance, held until the release
  logic give_way;

  assign give_way = IS_WARP && !i_run_stream && i_others_wait &&
      (i_turn_expired || ((run_age_r == AGE_W'(LIVE_AGE)) && exhausted_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preempt_r <= 1'b0;
      boost_r   <= 1'b0;
    end else if (i_release_valid || !i_running) begin
      preempt_r <= 1'b0;
      boost_r   <= 1'b0;
    end else if (i_run_best_effort) begin
      if (i_deadline_waits) begin
        boost_r <= 1'b1;
      end
      if ((!i_run_stream && i_deadline_waits) || give_way) begin
        preempt_r <= 1'b1;
      end
    end
  end

  assign o_preempt = preempt_r;
  assign o_boost   = boost_r;

  // A unit can hold requests of a context after its release, ahead of the
  // deadline work that takes the unit next. Such a context is boosted while
  // deadline work waits, and keeps the boost until its work has drained or it
  // starts again. Only a context that ran here since its draining bit last fell
  // counts, so traffic of other units does not earn a boost on this one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leftover_r <= '0;
      drain_boost_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        leftover_r[c] <= (i_accept && (i_start_ctx == CTX_W'(c))) ||
            (i_running && (i_run_ctx == CTX_W'(c))) || (leftover_r[c] && i_ctx_draining[c]);
        drain_boost_r[c] <= leftover_r[c] && i_ctx_draining[c] && !i_deadline_class[c] &&
            (i_deadline_waits || drain_boost_r[c]) && !(i_accept && (i_start_ctx == CTX_W'(c)));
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

  a_boost_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) boost_wait_r <= 8'(BOOST_BOUND));
`endif

endmodule
