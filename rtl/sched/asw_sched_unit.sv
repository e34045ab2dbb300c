// Segment choice for one unit. Deadline candidates are ordered by pipelined
// pairwise comparators and best-effort candidates by the shared credit flags and
// deficit order, and the job state behind them is kept in asw_sched_jobs.
// A choice is made once the unit has been free long enough for the comparators
// to see the state left by the release, so every start uses a settled snapshot.
module asw_sched_unit
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_sched_pkg::*;
#(
    parameter int UNIT    = UNIT_WARP,
    parameter int VARIANT = VARIANT_FLOW
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  time_t                                         i_time,
    input  job_info_t     [NUM_CTX-1:0]                   i_job_info,
    input  logic          [NUM_CTX-1:0]                   i_deadline_class,
    input  weight_t       [NUM_CTX-1:0]                   i_weight,
    input  logic          [NUM_CTX-1:0]                   i_credit,
    input  logic          [NUM_CTX-1:0][     NUM_CTX-1:0] i_ahead,
    input  logic          [NUM_CTX-1:0][     NUM_CTX-1:0] i_equal,
    input  quantum_t      [NUM_CTX-1:0]                   i_flow_quantum,
    input  logic          [NUM_CTX-1:0][BYTE_COUNT_W-1:0] i_flow_bytes,
    input  logic          [NUM_CTX-1:0]                   i_stop,
    input  logic          [        3:0]                   i_stream_grant,
    output logic          [NUM_CTX-1:0]                   o_cfg_load,
    output logic                                          o_start_valid,
    input  logic                                          i_start_ready,
    output seg_start_t                                    o_start,
    output logic                                          o_preempt,
    output logic                                          o_give_up,
    output logic          [NUM_CTX-1:0]                   o_give_up_ctx,
    output logic                                          o_round_request,
    input  logic                                          i_release_valid,
    input  seg_release_t                                  i_release,
    input  logic                                          i_complete_valid,
    input  seg_complete_t                                 i_complete,
    input  logic          [NUM_CTX-1:0]                   i_ctx_draining,
    input  logic          [NUM_CTX-1:0]                   i_unit_waiting,
    input  logic          [NUM_CTX-1:0]                   i_unit_issued,
    input  logic          [NUM_CTX-1:0]                   i_blocked,
    input  logic          [NUM_CTX-1:0]                   i_held,
    output logic          [NUM_CTX-1:0]                   o_boost,
    output logic          [NUM_CTX-1:0]                   o_done_request,
    output logic          [NUM_CTX-1:0]                   o_done_error,
    input  logic          [NUM_CTX-1:0]                   i_done_ack,
    output logic                                          o_late_valid,
    output ctx_t                                          o_late_ctx,
    output logic          [NUM_CTX-1:0]                   o_busy
);

  localparam bit IS_WARP = (UNIT == int'(UNIT_WARP));
  localparam bit IS_SCAT = (UNIT == int'(UNIT_SCAT));
  localparam bit HAS_STREAM = IS_WARP && (VARIANT == VARIANT_MV);
  localparam int EDF_DEPTH = 2;

  // Per-context job state
  logic       [     NUM_CTX-1:0]              job_open;
  seg_index_t [     NUM_CTX-1:0]              job_index;
  logic       [     NUM_CTX-1:0]              job_suspended;
  seg_index_t [     NUM_CTX-1:0]              resume_point;
  logic       [     NUM_CTX-1:0]              job_ended;
  logic       [     NUM_CTX-1:0]              wait_low;
  logic       [     NUM_CTX-1:0]              job_redo;
  logic       [     NUM_CTX-1:0]              done_pending;
  logic       [     NUM_CTX-1:0]              step_busy;

  // Unit state
  logic                                       running_r;
  ctx_t                                       run_ctx_r;
  logic                                       run_best_effort_r;
  logic                                       run_stream_r;
  logic                                       choice_r;
  logic                                       offer_r;
  seg_start_t                                 start_r;
  logic                                       holder_valid_r;
  ctx_t                                       holder_r;
  logic       [FREE_COUNT_W-1:0]              free_count_r;
  logic       [   EDF_DEPTH-1:0][NUM_CTX-1:0] dl_history_r;
  logic       [     NUM_CTX-1:0]              dl_candidates_r;
  logic       [     NUM_CTX-1:0]              dl_steady;
  logic       [     NUM_CTX-1:0]              be_candidates_r;
  logic                                       lock_pick_r;
  logic                                       lock_dropped_r;
  logic                                       skip_valid_r;
  ctx_t                                       skip_ctx_r;

  logic                                       accept;
  logic                                       release_suspended;
  logic                                       release_given_up;
  logic                                       give_up;
  ctx_t                                       start_ctx;

  assign accept = offer_r && i_start_ready;
  assign release_suspended = i_release_valid && (i_release.status == SEG_SUSPENDED);
  assign start_ctx = start_r.ctx;
  assign release_given_up = release_suspended && give_up;

  // Candidates
  logic [NUM_CTX-1:0] on_unit;
  logic [NUM_CTX-1:0] has_work;
  logic [NUM_CTX-1:0] grant_ok;
  logic [NUM_CTX-1:0] available;
  logic [NUM_CTX-1:0] dl_candidates;
  logic [NUM_CTX-1:0] be_candidates;
  logic lock_active;
  time_t [NUM_CTX-1:0] deadline;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      on_unit[c] = (running_r && (run_ctx_r == CTX_W'(c))) ||
          ((choice_r || offer_r) && (start_ctx == CTX_W'(c)));
      has_work[c] = job_suspended[c] || (job_index[c] < i_job_info[c].num_segments);
      grant_ok[c] = !IS_WARP || !i_job_info[c].to_stream ||
          (HAS_STREAM && i_stream_grant[i_job_info[c].channel]);
      available[c] = i_job_info[c].valid && !i_stop[c] && !wait_low[c] &&
          !done_pending[c] && !job_ended[c] && has_work[c] && !on_unit[c] && grant_ok[c] &&
          !step_busy[c];
    end
  end

  // The scatter unit stays with a job until it ends, unless a deadline job
  // displaces a best-effort one or the job is given up.
  assign lock_active = IS_SCAT && holder_valid_r && job_open[holder_r] && !job_ended[holder_r] &&
      has_work[holder_r] && !i_stop[holder_r] && !lock_dropped_r;

  logic [NUM_CTX-1:0] be_open;
  logic [NUM_CTX-1:0] skip_onehot;
  logic [NUM_CTX-1:0] sit_out_r;
  logic [NUM_CTX-1:0] left_out;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      dl_candidates[c] = available[c] && i_deadline_class[c] &&
          !(lock_active && (holder_r != CTX_W'(c)) && i_deadline_class[holder_r]);
      be_open[c] = available[c] && !i_deadline_class[c] && !i_held[c] &&
          !(lock_active && (holder_r != CTX_W'(c)));
    end
  end

  // A given-up scatter job sits out the next choice if another job waits
  assign skip_onehot   = (IS_SCAT && skip_valid_r) ? (NUM_CTX'(1) << skip_ctx_r) : '0;
  assign left_out      = skip_onehot | sit_out_r;
  assign be_candidates = ((be_open & ~left_out) != '0) ? (be_open & ~left_out) : be_open;

  // A context whose warp strip was given up sits out the next choice too, and
  // the ones after it while it stays blocked, if another candidate waits. A
  // blocked context spends no credit, so the deficits alone would hand the
  // unit back to it, or to another blocked context, ahead of one that can run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sit_out_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!IS_WARP || i_stop[c] || (accept && (start_ctx == CTX_W'(c)))) begin
          sit_out_r[c] <= 1'b0;
        end else if (release_given_up && (i_release.ctx == CTX_W'(c))) begin
          sit_out_r[c] <= 1'b1;
        end else if (accept && !i_blocked[c]) begin
          sit_out_r[c] <= 1'b0;
        end
      end
    end
  end

  // The comparators see the deadlines of EDF_DEPTH cycles ago. A context takes
  // part only if it has been a candidate in every cycle since, because one that
  // dropped out and came back may have a new job and deadline. In the cycle of
  // the choice only its stop, class and stream grant are looked at again, which
  // keeps the rest of the candidate logic off the choice path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_history_r <= '0;
      be_candidates_r <= '0;
      lock_pick_r <= 1'b0;
      lock_dropped_r <= 1'b0;
      skip_valid_r <= 1'b0;
      skip_ctx_r <= '0;
    end else begin
      if (IS_SCAT && release_suspended) begin
        lock_dropped_r <= 1'b1;
        skip_valid_r <= 1'b1;
        skip_ctx_r <= run_ctx_r;
      end else if (accept) begin
        lock_dropped_r <= 1'b0;
        skip_valid_r   <= 1'b0;
      end
      dl_history_r <= {dl_history_r[EDF_DEPTH-2:0], dl_candidates};
      be_candidates_r <= be_candidates;
      lock_pick_r <= lock_active && be_candidates[holder_r];
    end
  end

  assign dl_candidates_r = dl_history_r[0];

  always_comb begin
    dl_steady = i_deadline_class & ~i_stop & grant_ok;
    for (int d = 0; d < EDF_DEPTH; d++) begin
      dl_steady = dl_steady & dl_history_r[d];
    end
  end

  // Earliest deadline
  logic winner_valid;
  ctx_t winner_ctx;

  asw_sched_edf u_edf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_deadline    (deadline),
      .i_member      (dl_steady),
      .i_holder_valid(holder_valid_r),
      .i_holder      (holder_r),
      .o_valid       (winner_valid),
      .o_ctx         (winner_ctx)
  );

  // Choice
  logic free;
  logic settled;
  logic choose_deadline;
  logic choose_lock;
  logic drr_choose;
  logic drr_valid;
  ctx_t drr_ctx;
  logic choose_best_effort;
  logic take;
  ctx_t take_ctx;
  logic turn_ended;
  logic contested;

  assign free = !running_r && !choice_r && !offer_r;
  assign settled = free_count_r >= FREE_COUNT_W'(SETTLE_CYCLES);
  assign choose_deadline = free && settled && winner_valid;
  assign choose_lock = free && settled && (dl_candidates_r == '0) && lock_pick_r;
  assign drr_choose = free && settled && (dl_candidates_r == '0) && !lock_pick_r;
  assign choose_best_effort = drr_choose && drr_valid;

  always_comb begin
    if (choose_deadline) begin
      take_ctx = winner_ctx;
    end else if (choose_lock) begin
      take_ctx = holder_r;
    end else begin
      take_ctx = drr_ctx;
    end
  end

  // A context stopped in the cycle of its choice is not started, because its
  // job ends in that same cycle.
  assign take = (choose_deadline || choose_lock || choose_best_effort) && !i_stop[take_ctx];

  // Give-way, give-up and inheritance of the running segment
  logic preempt;
  logic boost;
  logic [NUM_CTX-1:0] drain_boost;
  logic deadline_waits;
  logic others_wait;

  assign deadline_waits = dl_candidates_r != '0;
  assign others_wait = be_candidates_r != '0;

  // Another best-effort context offers a job, which ends a scatter turn
  logic other_offers_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      other_offers_r <= 1'b0;
    end else begin
      other_offers_r <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_job_info[c].valid && !i_deadline_class[c] && !i_stop[c] && !on_unit[c]) begin
          other_offers_r <= 1'b1;
        end
      end
    end
  end

  asw_sched_turn #(
      .UNIT(UNIT)
  ) u_turn (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_weight             (i_weight),
      .i_credit             (i_credit),
      .i_ahead              (i_ahead),
      .i_equal              (i_equal),
      .i_flow_quantum       (i_flow_quantum),
      .i_flow_bytes         (i_flow_bytes),
      .i_candidates         (be_candidates_r),
      .i_choose             (drr_choose),
      .i_take               (choose_best_effort && !i_stop[take_ctx]),
      .i_contested          (contested),
      .i_running_best_effort(running_r && run_best_effort_r),
      .i_live_ctx           (run_ctx_r),
      .i_others_wait        (others_wait),
      .i_other_offers       (other_offers_r),
      .o_round_request      (o_round_request),
      .o_turn_ended         (turn_ended),
      .o_choice_valid       (drr_valid),
      .o_choice_ctx         (drr_ctx)
  );

  // Start offer, one cycle after the configuration load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choice_r <= 1'b0;
      offer_r  <= 1'b0;
    end else begin
      choice_r <= take;
      if (choice_r) begin
        offer_r <= 1'b1;
      end else if (accept) begin
        offer_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      start_r.ctx <= take_ctx;
      start_r.index <= job_index[take_ctx];
      start_r.resume <= job_suspended[take_ctx];
      start_r.resume_point <= resume_point[take_ctx];
    end
  end

  // Running segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      run_ctx_r <= '0;
      run_best_effort_r <= 1'b0;
      run_stream_r <= 1'b0;
      holder_valid_r <= 1'b0;
      holder_r <= '0;
      free_count_r <= '0;
    end else begin
      if (accept) begin
        running_r <= 1'b1;
        run_ctx_r <= start_ctx;
        run_best_effort_r <= !i_deadline_class[start_ctx];
        run_stream_r <= HAS_STREAM && i_job_info[start_ctx].to_stream;
        holder_valid_r <= 1'b1;
        holder_r <= start_ctx;
      end else if (i_release_valid) begin
        running_r <= 1'b0;
      end

      if (i_release_valid) begin
        free_count_r <= '0;
      end else if (!running_r && !settled) begin
        free_count_r <= free_count_r + 1'b1;
      end
    end
  end

  asw_sched_running #(
      .UNIT(UNIT)
  ) u_running (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_deadline_class (i_deadline_class),
      .i_ctx_draining   (i_ctx_draining),
      .i_unit_waiting   (i_unit_waiting),
      .i_unit_issued    (i_unit_issued),
      .i_blocked        (i_blocked),
      .i_stopped_busy   (i_stop & (i_ctx_draining | o_busy)),
      .i_accept         (accept),
      .i_offer_waits    (offer_r && !i_start_ready),
      .i_start_ctx      (start_ctx),
      .i_release_valid  (i_release_valid),
      .i_running        (running_r),
      .i_run_ctx        (run_ctx_r),
      .i_run_best_effort(run_best_effort_r),
      .i_run_stream     (run_stream_r),
      .i_run_redo       (job_redo[run_ctx_r]),
      .i_deadline_waits (deadline_waits),
      .i_others_wait    (others_wait),
      .i_turn_ended     (turn_ended),
      .o_contested      (contested),
      .o_preempt        (preempt),
      .o_give_up        (give_up),
      .o_boost          (boost),
      .o_drain_boost    (drain_boost)
  );

  always_comb begin
    o_give_up_ctx = '0;
    if (o_give_up) begin
      o_give_up_ctx[run_ctx_r] = 1'b1;
    end
  end

  assign o_give_up = give_up && i_rst_n;

  // Job bookkeeping
  logic [NUM_CTX-1:0] displaced;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      displaced[c] = IS_SCAT && accept && holder_valid_r && (holder_r == CTX_W'(c)) &&
          (start_ctx != CTX_W'(c)) && job_open[c] && !job_ended[c] && has_work[c];
    end
  end

  asw_sched_jobs #(
      .UNIT(UNIT)
  ) u_jobs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_job_info            (i_job_info),
      .i_stop                (i_stop),
      .i_accept              (accept),
      .i_start_ctx           (start_ctx),
      .i_release_valid       (i_release_valid),
      .i_release_status      (i_release.status),
      .i_release_resume_point(i_release.resume_point),
      .i_release_given_up    (release_given_up),
      .i_run_ctx             (run_ctx_r),
      .i_complete_valid      (i_complete_valid),
      .i_complete            (i_complete),
      .i_on_unit             (on_unit),
      .i_displaced           (displaced),
      .i_done_ack            (i_done_ack),
      .o_open                (job_open),
      .o_index               (job_index),
      .o_suspended           (job_suspended),
      .o_resume_point        (resume_point),
      .o_ended               (job_ended),
      .o_wait_low            (wait_low),
      .o_redo                (job_redo),
      .o_done_pending        (done_pending),
      .o_done_error          (o_done_error),
      .o_deadline            (deadline),
      .o_step_busy           (step_busy)
  );

  // Deadline check at completion
  asw_sched_late u_late (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid   (i_complete_valid && (i_complete.status == SEG_DONE) && !i_stop[i_complete.ctx] &&
                i_job_info[i_complete.ctx].valid),
      .i_ctx(i_complete.ctx),
      .i_index(i_complete.index),
      .i_deadline(i_job_info[i_complete.ctx].deadline),
      .i_interval(IS_WARP ? i_job_info[i_complete.ctx].strip_interval : 32'd0),
      .i_time(i_time),
      .o_late_valid(o_late_valid),
      .o_late_ctx(o_late_ctx)
  );

  // Valid outputs are gated with the reset so that they are low from its first cycle
  always_comb begin
    o_cfg_load = '0;
    o_boost = '0;
    if (choice_r && i_rst_n) begin
      o_cfg_load[start_ctx] = 1'b1;
    end
    if (boost && i_rst_n) begin
      o_boost[run_ctx_r] = 1'b1;
    end
    if (i_rst_n) begin
      o_boost = o_boost | drain_boost;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      o_busy[c] = job_open[c] || done_pending[c] ||
          ((choice_r || offer_r) && (start_ctx == CTX_W'(c)));
    end
  end

  assign o_start_valid = offer_r && i_rst_n;
  assign o_start = start_r;
  assign o_preempt = preempt && i_rst_n;
  assign o_done_request = done_pending;

`ifndef SYNTHESIS
  // Progress counters for the bounds below
  logic [7:0] deadline_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_wait_r <= '0;
    end else begin
      deadline_wait_r <= (free && deadline_waits && !take) ? deadline_wait_r + 1'b1 : '0;
    end
  end

  a_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start_valid && !i_start_ready |=> o_start_valid && $stable(
      o_start
  ));

  a_load_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_start_valid
  ) |-> $past(
      o_cfg_load
  ) == (NUM_CTX'(1) << o_start.ctx));

  a_release_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> running_r && (i_release.ctx == run_ctx_r));

  a_suspend_memory_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_suspended |-> !run_stream_r);

  // Units other than the warp suspend a segment only when it is given up
  if (!IS_WARP) begin : g_suspend_assert
    a_suspend_given_up :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_suspended |-> run_best_effort_r);
  end

  // Jobs are dropped in the cycle in which reset is asserted, as below
  a_start_has_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && choice_r |-> start_r.resume ||
      (start_r.index < i_job_info[start_ctx].num_segments));

  a_deadline_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deadline_wait_r <= 8'(DEADLINE_START_BOUND));
`endif

endmodule
