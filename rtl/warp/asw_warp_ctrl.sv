// Segment control of the warp pipeline. A start takes a free parameter slot,
// snapshots the homography (or reloads the context's snapshot on a resume) and
// works out the strip geometry and start point before the homography setup and
// the walk take over. We release the unit as soon as the walk stops issuing, so
// the next strip starts while the last one drains. A slot stays busy until its
// last beat has left the pixel port, and a context counts as busy while any
// slot of it holds a beat. A given-up strip is released only once its beats
// have left and the strip writer has named the restart row segment, and the
// engine may discard a context's reads only while no slot of another strip of
// it holds a beat. A strip suspended at a turn end can still have beats on
// their way out, and if the strip writer drops them the strip is resumed from
// the writer's redo point instead, once none of them is left.
module asw_warp_ctrl
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start_valid,
    output logic                              o_start_ready,
    input  seg_start_t                        i_start,
    input  logic                              i_give_up,
    output logic                              o_release_valid,
    output seg_release_t                      o_release,
    input  warp_job_t    [       NUM_CTX-1:0] i_warp_job,
    input  ctx_cfg_t     [       NUM_CTX-1:0] i_ctx_cfg,
    input  logic         [       NUM_CTX-1:0] i_stop,
    output logic                              o_invalidate_valid,
    output ctx_t                              o_invalidate_ctx,
    output slot_info_t   [     NUM_SLOTS-1:0] o_slot_info,
    output h_coeff_t     [      H_COEFFS-1:0] o_coeff,
    output logic                              o_setup_start,
    output logic         [   BLOCK_COL_W-1:0] o_setup_block,
    output coord_t                            o_setup_top,
    output logic         [ROW_IN_STRIP_W-1:0] o_setup_row,
    input  logic                              i_setup_done,
    output logic                              o_run_start,
    output run_t                              o_run,
    output logic                              o_stop_run,
    input  logic                              i_run_end,
    input  logic                              i_run_give_up,
    input  seg_status_e                       i_run_status,
    input  seg_index_t                        i_run_point,
    input  logic                              i_issue,
    input  logic                              i_retire,
    input  slot_t                             i_retire_slot,
    output logic         [       NUM_CTX-1:0] o_ctx_busy,
    output logic         [       NUM_CTX-1:0] o_discard_ready,
    output logic                              o_give_up_valid,
    output ctx_t                              o_give_up_ctx,
    output seg_index_t                        o_give_up_strip,
    input  logic                              i_restart_valid,
    input  seg_index_t                        i_restart_point,
    input  logic         [       NUM_CTX-1:0] i_input_held,
    output logic         [       NUM_CTX-1:0] o_suspended,
    output seg_index_t   [       NUM_CTX-1:0] o_suspended_strip,
    input  logic         [       NUM_CTX-1:0] i_redo_valid,
    input  logic         [       NUM_CTX-1:0] i_redo_busy,
    input  seg_index_t   [       NUM_CTX-1:0] i_redo_strip,
    input  seg_index_t   [       NUM_CTX-1:0] i_redo_point
);

  localparam int INFLIGHT_W = 12;
  localparam int QUOTIENT_BITS = BLOCK_COL_W;
  localparam int SNAPSHOT_W = H_COEFFS * COEFF_W;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GEOMETRY,
    ST_ROWS,
    ST_DIVIDE,
    ST_SETUP,
    ST_RUN,
    ST_GIVE_UP
  } state_e;

  state_e                                                   state_r;
  logic                                                     active_r;
  ctx_t                                                     ctx_r;
  coord_t                                                   strip_r;
  logic                                                     resume_r;
  seg_index_t                                               point_r;
  slot_t                                                    slot_r;
  coord_t                                                   width_r;
  coord_t                                                   height_r;
  logic         [               ROWS_W-1:0]                 strip_rows_r;
  coord_t                                                   top_r;
  logic         [               ROWS_W-1:0]                 rows_r;
  seg_index_t                                               remainder_r;
  logic         [        QUOTIENT_BITS-1:0]                 quotient_r;
  logic         [$clog2(QUOTIENT_BITS)-1:0]                 bit_r;
  h_coeff_t     [             H_COEFFS-1:0]                 coeff_r;
  slot_info_t   [            NUM_SLOTS-1:0]                 slot_info_r;
  logic         [            NUM_SLOTS-1:0][INFLIGHT_W-1:0] inflight_r;
  logic         [            NUM_SLOTS-1:0][INFLIGHT_W-1:0] inflight_nxt;
  logic         [              NUM_CTX-1:0]                 ctx_busy_nxt;
  logic         [              NUM_CTX-1:0]                 ctx_busy_r;
  logic         [              NUM_CTX-1:0]                 discard_ready_nxt;
  logic         [              NUM_CTX-1:0]                 discard_ready_r;
  logic         [              NUM_CTX-1:0]                 stop_seen_r;
  logic         [              NUM_CTX-1:0]                 invalidate_pending_r;
  logic                                                     invalidate_valid_r;
  ctx_t                                                     invalidate_ctx_r;
  logic                                                     release_valid_r;
  seg_release_t                                             release_r;
  logic                                                     setup_start_r;
  logic                                                     run_start_r;

  logic                                                     start;
  logic         [            NUM_SLOTS-1:0]                 slot_free;
  slot_t                                                    free_slot;
  logic                                                     stop_now;
  logic                                                     redo_start;
  logic                                                     redo_wait;
  logic         [              NUM_CTX-1:0]                 suspended_r;
  seg_index_t   [              NUM_CTX-1:0]                 suspended_strip_r;
  logic                                                     give_up_done;
  logic                                                     given_up_slot_live;
  logic         [            NUM_SLOTS-1:0]                 given_up_run;
  /* verilator lint_off UNUSEDSIGNAL */
  // The output surface of the job belongs to the strip writer
  warp_job_t                                                start_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [           SNAPSHOT_W-1:0]                 snapshot_read;
  seg_index_t                                               divisor;
  logic                                                     divide_fits;

  // Slots and start handshake
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_free[s] = inflight_r[s] == '0 && !(state_r != ST_IDLE && slot_r == slot_t'(s));
    end
  end

  assign free_slot     = slot_free[0] ? slot_t'(0) : slot_t'(1);
  assign o_start_ready = active_r && state_r == ST_IDLE && |slot_free && !redo_wait;
  assign start         = i_start_valid && o_start_ready;
  assign start_job     = i_warp_job[i_start.ctx];
  assign stop_now      = i_stop[ctx_r];

  // The strip writer may still hold beats of the context in its input buffer
  assign give_up_done  = i_restart_valid && !ctx_busy_r[ctx_r] && !i_input_held[ctx_r];

  // Homography snapshot per context
  asw_ram_1p #(
      .WORDS(NUM_CTX),
      .WIDTH(SNAPSHOT_W)
  ) u_snapshot (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (start),
      .i_write     (!i_start.resume),
      .i_address   (i_start.ctx),
      .i_write_data(i_ctx_cfg[i_start.ctx].homography),
      .o_read_data (snapshot_read)
  );

  // Restoring division of the start point by the strip rows
  assign divisor     = seg_index_t'(rows_r) << bit_r;
  assign divide_fits = remainder_r >= divisor;

  // Sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      active_r        <= 1'b0;
      release_valid_r <= 1'b0;
      setup_start_r   <= 1'b0;
      run_start_r     <= 1'b0;
    end else begin
      active_r        <= 1'b1;
      release_valid_r <= 1'b0;
      setup_start_r   <= 1'b0;
      run_start_r     <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (start) state_r <= ST_GEOMETRY;
        end
        ST_GEOMETRY: begin
          state_r <= ST_ROWS;
        end
        ST_ROWS: begin
          state_r <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          if (bit_r == '0) begin
            state_r       <= ST_SETUP;
            setup_start_r <= 1'b1;
          end
        end
        ST_SETUP: begin
          if (i_setup_done && !setup_start_r && invalidate_pending_r == '0) begin
            state_r     <= ST_RUN;
            run_start_r <= 1'b1;
          end
        end
        ST_RUN: begin
          if (i_run_end && i_run_give_up) begin
            state_r <= ST_GIVE_UP;
          end else if (i_run_end) begin
            state_r         <= ST_IDLE;
            release_valid_r <= 1'b1;
          end
        end
        ST_GIVE_UP: begin
          if (stop_now || give_up_done) begin
            state_r         <= ST_IDLE;
            release_valid_r <= 1'b1;
          end
        end
        default: state_r <= ST_IDLE;
      endcase

      // A stop or a give-up before the walk has started ends the run here
      if (state_r inside {ST_GEOMETRY, ST_ROWS, ST_DIVIDE, ST_SETUP} && (stop_now || i_give_up)) begin
        state_r         <= stop_now ? ST_IDLE : ST_GIVE_UP;
        release_valid_r <= stop_now;
        setup_start_r   <= 1'b0;
        run_start_r     <= 1'b0;
      end
    end
  end

  // Run parameters
  always_ff @(posedge i_clk) begin
    if (start) begin
      ctx_r <= i_start.ctx;
      strip_r <= i_start.index[COORD_W-1:0];
      resume_r <= i_start.resume;
      point_r      <= i_start.resume ? (redo_start ? i_redo_point[i_start.ctx] :
          i_start.resume_point) : '0;
      slot_r <= free_slot;
      width_r <= start_job.width;
      height_r <= start_job.height;
      strip_rows_r <= start_job.strip_rows;
      if (!i_start.resume) begin
        coeff_r <= i_ctx_cfg[i_start.ctx].homography;
      end
    end

    if (state_r == ST_GEOMETRY) begin
      top_r <= coord_t'(strip_r * strip_rows_r);
      if (resume_r) begin
        coeff_r <= snapshot_read;
      end
    end

    if (state_r == ST_ROWS) begin
      rows_r      <= (32'(height_r) - 32'(top_r) < 32'(strip_rows_r)) ?
          ROWS_W'(height_r - top_r) : strip_rows_r;
      remainder_r <= point_r;
      quotient_r <= '0;
      bit_r <= '1;
    end

    if (state_r == ST_DIVIDE) begin
      if (divide_fits) begin
        remainder_r       <= remainder_r - divisor;
        quotient_r[bit_r] <= 1'b1;
      end
      bit_r <= bit_r - 1'b1;
    end
  end

  // Release
  always_ff @(posedge i_clk) begin
    if (state_r == ST_RUN && i_run_end) begin
      release_r.ctx          <= ctx_r;
      release_r.status       <= i_run_status;
      release_r.resume_point <= i_run_status == SEG_SUSPENDED ? i_run_point : '0;
    end else if (state_r != ST_IDLE && state_r != ST_RUN && stop_now) begin
      release_r.ctx          <= ctx_r;
      release_r.status       <= SEG_STOPPED;
      release_r.resume_point <= '0;
    end else if (state_r == ST_GIVE_UP && give_up_done) begin
      release_r.ctx          <= ctx_r;
      release_r.status       <= SEG_SUSPENDED;
      release_r.resume_point <= i_restart_point;
    end
  end

  // Strips suspended at a turn end, whose last beats may still be dropped by
  // the strip writer. A start of a strip whose beats were dropped waits until
  // none of them is left, so that the writer drops nothing of the redo, and
  // until the writer's bursts of it have completed, so that the point is final.
  assign redo_start = i_start.resume && i_redo_valid[i_start.ctx]
      && i_redo_strip[i_start.ctx] == i_start.index;
  assign redo_wait = i_redo_valid[i_start.ctx]
      && (ctx_busy_r[i_start.ctx] || i_input_held[i_start.ctx] || i_redo_busy[i_start.ctx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      suspended_r <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_stop[ctx] || (start && i_start.ctx == CTX_W'(ctx))) begin
          suspended_r[ctx] <= 1'b0;
        end else if (state_r == ST_RUN && i_run_end && i_run_status == SEG_SUSPENDED
            && ctx_r == CTX_W'(ctx)) begin
          suspended_r[ctx] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_RUN && i_run_end) suspended_strip_r[ctx_r] <= slot_info_r[slot_r].strip;
  end

  assign o_suspended = suspended_r;
  assign o_suspended_strip = suspended_strip_r;

  // Slot table
  always_ff @(posedge i_clk) begin
    if (start) begin
      slot_info_r[free_slot].ctx         <= i_start.ctx;
      slot_info_r[free_slot].strip       <= i_start.index;
      slot_info_r[free_slot].width       <= start_job.width;
      slot_info_r[free_slot].height      <= start_job.height;
      slot_info_r[free_slot].blocks_wide <= BLOCK_W'((start_job.width + coord_t'(7)) >> 3);
      slot_info_r[free_slot].blocks_high <= BLOCK_W'((start_job.height + coord_t'(7)) >> 3);
      slot_info_r[free_slot].format      <= start_job.format;
      slot_info_r[free_slot].zero_field  <= start_job.zero_field;
      slot_info_r[free_slot].field_base  <= start_job.field_base;
      slot_info_r[free_slot].field_pitch <= start_job.field_pitch;
      slot_info_r[free_slot].src_base    <= start_job.src_base;
      slot_info_r[free_slot].src_pitch   <= start_job.src_pitch;
    end
  end

  // Beats in flight per slot and per context
  always_comb begin
    ctx_busy_nxt = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      inflight_nxt[s] = inflight_r[s] + INFLIGHT_W'(i_issue && slot_r == slot_t'(s))
          - INFLIGHT_W'(i_retire && i_retire_slot == slot_t'(s));
      if (inflight_nxt[s] != '0) begin
        ctx_busy_nxt[slot_info_r[s].ctx] = 1'b1;
      end
    end
  end

  // Discard readiness per context. Only the slots of a strip whose walk has
  // stopped for a give-up are left out. The running strip's own beats count
  // until then, because a release that meets the give-up stands and its reads
  // must not be lost. A strip suspended at a turn end and resumed at once can
  // still have its earlier run in the other slot. That run's beats are dropped
  // by the strip writer and redone with the strip, so its reads are discarded
  // too rather than waited for behind the context's tokens.
  assign given_up_slot_live = (state_r == ST_GIVE_UP && !stop_now) || (state_r == ST_RUN
      && i_run_end && i_run_give_up);

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      given_up_run[s] = given_up_slot_live && slot_info_r[s].ctx == ctx_r
          && slot_info_r[s].strip == slot_info_r[slot_r].strip;
    end
  end

  always_comb begin
    discard_ready_nxt = '1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (inflight_nxt[s] != '0 && !given_up_run[s]) begin
        discard_ready_nxt[slot_info_r[s].ctx] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r      <= '0;
      ctx_busy_r      <= '0;
      discard_ready_r <= '0;
    end else begin
      inflight_r      <= inflight_nxt;
      ctx_busy_r      <= ctx_busy_nxt;
      discard_ready_r <= discard_ready_nxt;
    end
  end

  // Cache invalidation at a job's first strip and when a context stops
  logic [NUM_CTX-1:0] invalidate_next;
  logic [NUM_CTX-1:0] invalidate_first;

  assign invalidate_first = invalidate_pending_r & (~invalidate_pending_r + 1'b1);

  always_comb begin
    invalidate_next = (invalidate_pending_r & ~invalidate_first) | (i_stop & ~stop_seen_r);
    if (start && i_start.index == '0 && !i_start.resume) begin
      invalidate_next[i_start.ctx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_seen_r          <= '0;
      invalidate_pending_r <= '0;
      invalidate_valid_r   <= 1'b0;
      invalidate_ctx_r     <= '0;
    end else begin
      stop_seen_r          <= i_stop;
      invalidate_pending_r <= invalidate_next;
      invalidate_valid_r   <= invalidate_pending_r != '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (invalidate_first[c]) invalidate_ctx_r <= ctx_t'(c);
      end
    end
  end

  // Outputs
  assign o_release_valid    = release_valid_r;
  assign o_release          = release_r;
  assign o_invalidate_valid = invalidate_valid_r;
  assign o_invalidate_ctx   = invalidate_ctx_r;
  assign o_slot_info        = slot_info_r;
  assign o_coeff            = coeff_r;
  assign o_setup_start      = setup_start_r;
  assign o_setup_block      = quotient_r;
  assign o_setup_top        = top_r;
  assign o_setup_row        = ROW_IN_STRIP_W'(remainder_r);
  assign o_run_start        = run_start_r;
  assign o_stop_run         = state_r == ST_RUN && stop_now;
  assign o_ctx_busy         = ctx_busy_r;
  assign o_discard_ready    = discard_ready_r;
  assign o_give_up_valid    = state_r == ST_GIVE_UP;
  assign o_give_up_ctx      = ctx_r;
  assign o_give_up_strip    = slot_info_r[slot_r].strip;

  logic [BLOCK_COL_W-1:0] last_block_less_one;

  assign last_block_less_one = BLOCK_COL_W'(width_r - 1'b1);

  always_comb begin
    o_run            = '0;
    o_run.slot       = slot_r;
    o_run.top        = top_r;
    o_run.rows       = rows_r;
    o_run.blocks     = BLOCK_COL_W'((width_r + coord_t'(SEGMENT_PIXELS - 1)) >> 6);
    o_run.last_beats = (BEAT_W + 1)'(({1'b0, last_block_less_one} + 7'd4) >> 2);
    for (int l = 0; l < LANES; l++) begin
      o_run.last_lanes[l] = 2'(l) <= last_block_less_one[1:0];
    end
    o_run.block   = quotient_r;
    o_run.row     = ROW_IN_STRIP_W'(remainder_r);
    o_run.segment = point_r;
  end

`ifndef SYNTHESIS
  // Checks
  a_start_in_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> state_r == ST_IDLE);

  a_release_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid);

  a_release_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid |-> o_release.status != SEG_ERROR);

  a_start_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_ROWS |-> top_r < height_r);

  a_point_inside_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SETUP |-> remainder_r < seg_index_t'(rows_r)
      && 32'(quotient_r) < 32'(o_run.blocks));

  a_issue_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> state_r == ST_RUN);

  a_retire_has_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire |-> inflight_r[i_retire_slot] != '0);

  a_inflight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inflight_r[0] != '1 && inflight_r[1] != '1);

  // A slot changes context only while it is empty, so the busy flags follow the counts
  a_busy_matches_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_busy_r == (((inflight_r[0] != '0) ? NUM_CTX'(1) << slot_info_r[0].ctx : '0)
      | ((inflight_r[1] != '0) ? NUM_CTX'(1) << slot_info_r[1].ctx : '0)));

  // Beats of another strip of the context keep its reads from being discarded
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_discard
    a_discard_only_given_up_strip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_r[s] != '0 && discard_ready_r[slot_info_r[s].ctx] |-> state_r == ST_GIVE_UP
        && slot_info_r[s].ctx == ctx_r && slot_info_r[s].strip == slot_info_r[slot_r].strip);
  end

  // The discard gate takes a busy slot of the given-up context and strip index
  // for an earlier run of that strip. A fresh start never meets such a slot,
  // because a context's next job is offered only once its last strip has been
  // completed or its stop has drained the pipeline.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_fresh_strip
    a_fresh_strip_not_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        start && !i_start.resume && inflight_r[s] != '0 && slot_info_r[s].ctx == i_start.ctx
        |-> slot_info_r[s].strip != i_start.index);
  end

  a_run_end_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_end |-> state_r == ST_RUN);

  // A given-up strip restarts inside its strip, and nothing of it is issued meanwhile
  // The strip's rows are known once the walk has started
  logic walked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) walked_r <= 1'b0;
    else if (state_r == ST_RUN) walked_r <= 1'b1;
  end

  a_restart_inside_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_GIVE_UP && i_restart_valid && walked_r |-> i_restart_point
      < seg_index_t'(rows_r) * seg_index_t'(o_run.blocks));

  a_quiet_while_given_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_GIVE_UP |-> !i_issue);
`endif

endmodule
