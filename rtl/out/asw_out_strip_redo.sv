// Give-up, restart and redo bookkeeping of the strip writer. We count the
// segments requested of each context's current strip, which gives a given-up
// strip its restart point and a dropped tail its redo point, and a discarded
// burst moves that point back. The tail of a suspended strip that holds up the
// pixel port for TAIL_WAIT_CYCLES is cut here as well.
module asw_out_strip_redo
  import asw_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int NUM_SLOTS = 16
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic       [          NUM_CTX-1:0] i_stop,
    input  logic       [          NUM_CTX-1:0] i_wr_eligible,
    input  logic       [          NUM_CTX-1:0] i_listed,
    input  logic       [          NUM_CTX-1:0] i_deadline_class,
    input  logic                               i_give_up_valid,
    input  ctx_t                               i_give_up_ctx,
    input  seg_index_t                         i_give_up_strip,
    input  logic                               i_head_wait,
    input  ctx_t                               i_head_ctx,
    input  seg_index_t                         i_head_strip,
    input  logic       [          NUM_CTX-1:0] i_suspended,
    input  seg_index_t [          NUM_CTX-1:0] i_suspended_strip,
    input  logic                               i_run_start_valid,
    input  ctx_t                               i_run_start_ctx,
    input  logic                               i_append_drop,
    input  logic                               i_load,
    input  ctx_t                               i_request_ctx,
    input  logic       [$clog2(NUM_SLOTS)-1:0] i_request_slot,
    input  seg_index_t                         i_request_strip,
    input  logic                               i_request_strip_last,
    input  logic       [        NUM_SLOTS-1:0] i_slot_busy,
    input  ctx_t       [        NUM_SLOTS-1:0] i_slot_ctx,
    input  seg_index_t [        NUM_SLOTS-1:0] i_slot_strip,
    input  logic                               i_completion_valid,
    input  logic                               i_completion_discard,
    input  logic       [$clog2(NUM_SLOTS)-1:0] i_completion_slot,
    input  ctx_t                               i_completion_ctx,
    input  seg_index_t                         i_completion_strip,
    output logic                               o_cut,
    output ctx_t                               o_cut_ctx,
    output seg_index_t                         o_cut_strip,
    output logic       [          NUM_CTX-1:0] o_give_up_hold,
    output logic                               o_discard_redo,
    output logic                               o_discard_tail,
    output logic                               o_restart_valid,
    output seg_index_t                         o_restart_point,
    output logic       [          NUM_CTX-1:0] o_discard_ready,
    output logic       [          NUM_CTX-1:0] o_tail_drop,
    output seg_index_t [          NUM_CTX-1:0] o_tail_strip,
    output seg_index_t [          NUM_CTX-1:0] o_tail_point,
    output logic       [          NUM_CTX-1:0] o_tail_busy
);

  // Cycles from a give-up until a segment closed before it has left the
  // address stages, so it is dropped rather than listed
  localparam int SETTLE_CYCLES = 4;
  // Cycles that a suspended strip's beat must hold up the pixel port before
  // the strip's tail is dropped, the same as the scheduler's give-up count
  localparam int TAIL_WAIT_CYCLES = 1024;
  localparam int TAIL_COUNT_W = $clog2(TAIL_WAIT_CYCLES + 1);

  // First cycle of a give-up
  logic give_up_seen_r;
  logic cut_give_up;

  assign cut_give_up = i_give_up_valid && !give_up_seen_r;

  // Segments requested of each context's current strip. Those of a strip are
  // requested in walk order from its first, so their count is the restart
  // point of a given-up strip. The count follows the request register a cycle
  // after the pick, to keep the compare off the arbiter's path, and is read a
  // cycle after the give-up, once a pick just before it has been counted.
  logic                           loaded_r;
  logic                           cut_r;
  logic       [      NUM_CTX-1:0] requested_valid_r;
  seg_index_t                     requested_strip_r    [  NUM_CTX];
  seg_index_t                     requested_count_r    [  NUM_CTX];
  seg_index_t                     restart_point_r;
  logic       [SETTLE_CYCLES-1:0] settle_r;
  seg_index_t                     slot_segment_r       [NUM_SLOTS];
  logic                           discard_redo;
  logic                           discard_tail;
  logic                           given_up_outstanding;
  logic       [      NUM_CTX-1:0] earlier_outstanding;
  logic       [      NUM_CTX-1:0] tail_outstanding;
  logic       [      NUM_CTX-1:0] discard_ready_r;
  logic                           tail_wait;
  logic                           tail_cut;
  logic       [ TAIL_COUNT_W-1:0] tail_count_r;
  logic       [      NUM_CTX-1:0] tail_drop_r;
  seg_index_t [      NUM_CTX-1:0] tail_strip_r;
  seg_index_t [      NUM_CTX-1:0] tail_point_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      requested_valid_r <= '0;
      give_up_seen_r    <= 1'b0;
      settle_r          <= '0;
      loaded_r          <= 1'b0;
      cut_r             <= 1'b0;
    end else begin
      give_up_seen_r <= i_give_up_valid;
      settle_r       <= {settle_r[SETTLE_CYCLES-2:0], i_give_up_valid};
      loaded_r       <= i_load;
      cut_r          <= cut_give_up;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_stop[ctx]) begin
          requested_valid_r[ctx] <= 1'b0;
        end else if (loaded_r && i_request_ctx == CTX_W'(ctx)) begin
          requested_valid_r[ctx] <= !i_request_strip_last;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (loaded_r) begin
      slot_segment_r[i_request_slot] <= (requested_valid_r[i_request_ctx]
          && requested_strip_r[i_request_ctx] == i_request_strip) ?
          requested_count_r[i_request_ctx] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (loaded_r) begin
      requested_strip_r[i_request_ctx] <= i_request_strip;
      if (requested_valid_r[i_request_ctx]
          && requested_strip_r[i_request_ctx] == i_request_strip) begin
        requested_count_r[i_request_ctx] <= requested_count_r[i_request_ctx] + 1'b1;
      end else begin
        requested_count_r[i_request_ctx] <= seg_index_t'(1);
      end
    end

    // A discarded burst was never written, so the count goes back to it and a
    // later give-up of the redo restarts no later than that segment
    if ((discard_redo || discard_tail) && requested_valid_r[i_completion_ctx]
        && requested_strip_r[i_completion_ctx] == i_completion_strip
        && slot_segment_r[i_completion_slot] < requested_count_r[i_completion_ctx]) begin
      requested_count_r[i_completion_ctx] <= slot_segment_r[i_completion_slot];
    end

    if (cut_r) begin
      restart_point_r <= (requested_valid_r[i_give_up_ctx]
          && requested_strip_r[i_give_up_ctx] == i_give_up_strip) ?
          requested_count_r[i_give_up_ctx] : '0;
    end else if (discard_redo && slot_segment_r[i_completion_slot] < restart_point_r) begin
      restart_point_r <= slot_segment_r[i_completion_slot];
    end
  end

  // Bursts of the given-up strip, or of a dropped tail, that the engine
  // discards are redone, so the restart or redo point is final only once every
  // requested burst of the strip has completed. The discard of a context waits
  // until it has no burst of an earlier strip in the engine, because those are
  // not redone.
  assign discard_redo = i_completion_valid && i_completion_discard && i_give_up_valid
      && !i_stop[i_give_up_ctx] && i_completion_ctx == i_give_up_ctx
      && i_completion_strip == i_give_up_strip;
  assign discard_tail = i_completion_valid && i_completion_discard
      && !i_stop[i_completion_ctx] && tail_drop_r[i_completion_ctx]
      && i_completion_strip == tail_strip_r[i_completion_ctx];

  always_comb begin
    given_up_outstanding = 1'b0;
    earlier_outstanding  = '0;
    tail_outstanding     = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (i_slot_busy[slot]) begin
        if (i_give_up_valid && i_slot_ctx[slot] == i_give_up_ctx) begin
          if (i_slot_strip[slot] == i_give_up_strip) given_up_outstanding = 1'b1;
          else earlier_outstanding[i_slot_ctx[slot]] = 1'b1;
        end else if (i_slot_strip[slot] == tail_strip_r[i_slot_ctx[slot]]) begin
          tail_outstanding[i_slot_ctx[slot]] = 1'b1;
        end else begin
          earlier_outstanding[i_slot_ctx[slot]] = 1'b1;
        end
      end
    end
  end

  // A context that may write and still lists segments of an earlier strip
  // has them requested before its discard opens. Its earlier strip's beats
  // can wait behind them at the pixel port, and the warp releases the given-up
  // strip only once those beats have left. A pick is counted as listed in its
  // own cycle, so the discard stays closed until its burst shows in a slot.
  logic [NUM_CTX-1:0] discarding;
  logic [NUM_CTX-1:0] flushing;

  assign discarding = (i_give_up_valid ? NUM_CTX'(1) << i_give_up_ctx : '0) | tail_drop_r;
  assign flushing   = i_listed & i_wr_eligible;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_ready_r <= '0;
    end else begin
      discard_ready_r <= discarding & ~earlier_outstanding & ~flushing;
    end
  end

  // Tail of a suspended strip. A strip released at a turn end still has beats
  // on their way to us, and if its context may not write they wait at the
  // head of the input buffer once its buffers are full, in front of every
  // other context's beats. After TAIL_WAIT_CYCLES of that we cut its listed
  // segments and drop its beats until the warp resumes it from the first
  // segment that we have not requested. The context has not been eligible for
  // the whole wait, so no pick of it is still to be counted.
  // The suspended strip's number comes from the warp unit through a register,
  // because its compare sat on a block port-to-port path into the tracker
  logic       [NUM_CTX-1:0] suspended_r;
  seg_index_t [NUM_CTX-1:0] suspended_strip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      suspended_r <= '0;
    end else begin
      suspended_r <= i_suspended;
    end
  end

  always_ff @(posedge i_clk) begin
    suspended_strip_r <= i_suspended_strip;
  end

  assign tail_wait = i_head_wait && !i_deadline_class[i_head_ctx] && !i_stop[i_head_ctx]
      && !i_wr_eligible[i_head_ctx] && suspended_r[i_head_ctx] && i_suspended[i_head_ctx]
      && suspended_strip_r[i_head_ctx] == i_head_strip && !tail_drop_r[i_head_ctx];
  assign tail_cut = tail_wait && 32'(tail_count_r) == TAIL_WAIT_CYCLES && !cut_give_up
      && !(i_run_start_valid && i_run_start_ctx == i_head_ctx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_count_r <= '0;
      tail_drop_r  <= '0;
    end else begin
      if (!tail_wait || tail_cut) begin
        tail_count_r <= '0;
      end else if (32'(tail_count_r) < TAIL_WAIT_CYCLES) begin
        tail_count_r <= tail_count_r + 1'b1;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_stop[ctx] || (i_run_start_valid && i_run_start_ctx == CTX_W'(ctx))) begin
          tail_drop_r[ctx] <= 1'b0;
        end else if (tail_cut && i_head_ctx == CTX_W'(ctx)) begin
          tail_drop_r[ctx] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_cut) begin
      tail_strip_r[i_head_ctx] <= i_head_strip;
      tail_point_r[i_head_ctx] <= (requested_valid_r[i_head_ctx]
          && requested_strip_r[i_head_ctx] == i_head_strip) ? requested_count_r[i_head_ctx] : '0;
    end
    if (discard_tail && slot_segment_r[i_completion_slot] < tail_point_r[i_completion_ctx]) begin
      tail_point_r[i_completion_ctx] <= slot_segment_r[i_completion_slot];
    end
  end

  // Cut of the listed segments, in the cycle after the first cycle of a
  // give-up or after a tail drop. The cut leaves from a register, because the
  // give-up comes straight from the warp unit, and its compare with every
  // listed segment fed the segment counts on a block port-to-register path.
  logic       cut_valid_r;
  ctx_t       cut_ctx_r;
  seg_index_t cut_strip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_valid_r <= 1'b0;
    end else begin
      cut_valid_r <= cut_give_up || tail_cut;
    end
  end

  always_ff @(posedge i_clk) begin
    cut_ctx_r   <= tail_cut ? i_head_ctx : i_give_up_ctx;
    cut_strip_r <= tail_cut ? i_head_strip : i_give_up_strip;
  end

  assign o_cut = cut_valid_r;
  assign o_cut_ctx = cut_ctx_r;
  assign o_cut_strip = cut_strip_r;

  // The engine discards the bursts of a given-up context, and of one whose
  // suspended strip's tail we drop, at the port head while our discard bit is
  // high, so its earlier strips' segments wait in the list meanwhile rather
  // than be requested into the discard. The first cycle of a give-up is held
  // as well, because its strip's listed segments are cut only in the next. A
  // stopped context still drops its segments.
  assign o_give_up_hold = (discard_ready_r | (cut_give_up ? NUM_CTX'(1) << i_give_up_ctx : '0))
      & ~i_stop;

  // Outputs
  assign o_discard_redo = discard_redo;
  assign o_discard_tail = discard_tail;
  // Restart report from a register, because the give-up comes straight from
  // the warp unit and the report goes straight back to it
  logic restart_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_valid_r <= 1'b0;
    end else begin
      restart_valid_r <= i_give_up_valid && settle_r[SETTLE_CYCLES-1] && !given_up_outstanding;
    end
  end

  assign o_restart_valid = restart_valid_r && i_give_up_valid;
  assign o_restart_point = restart_point_r;
  assign o_discard_ready = discard_ready_r;
  assign o_tail_drop = tail_drop_r;
  // The busy report leaves from a register, because the give-up input feeds the
  // slot scan. In the first cycle of a drop the register has not seen the new
  // strip yet, so the drop itself counts as busy then.
  logic [NUM_CTX-1:0] tail_outstanding_r;
  logic [NUM_CTX-1:0] tail_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_outstanding_r <= '0;
      tail_new_r <= '0;
    end else begin
      tail_outstanding_r <= tail_outstanding;
      tail_new_r <= tail_cut ? NUM_CTX'(1) << i_head_ctx : '0;
    end
  end

  assign o_tail_busy  = tail_drop_r & (tail_outstanding_r | tail_new_r);
  assign o_tail_strip = tail_strip_r;
  assign o_tail_point = tail_point_r;

`ifndef SYNTHESIS
  a_discard_meets_no_earlier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (discard_ready_r & discarding & earlier_outstanding) == '0);

  a_tail_cut_not_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_cut |-> !(loaded_r && i_request_ctx == i_head_ctx));

  a_discard_not_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (discard_redo || discard_tail) |-> !(loaded_r && i_request_ctx == i_completion_ctx));

  a_tail_discard_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_tail |-> !(tail_cut && i_head_ctx == i_completion_ctx));

  a_tail_drop_not_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_cut |-> !(i_give_up_valid && i_give_up_ctx == i_head_ctx));

  a_discard_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard_redo |-> settle_r[1] && !cut_r);

  a_append_drop_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_drop |-> !settle_r[SETTLE_CYCLES-1]);
`endif

endmodule
