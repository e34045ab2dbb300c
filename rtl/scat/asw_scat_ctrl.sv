// Segment sequencer of the vector scatter.
//
// A segment splats one source row and then passes every destination row that
// no later source row can reach through the row fill, which is the row REACH
// behind it, or all remaining rows after the last source row. Each pass writes
// out the row before the one it fills, and one more pass after the last row
// writes the last. Each job gets the next of four
// tags, and ring entries of other tags read as empty, so a job starts at once
// even when a stopped or displaced job left rows behind. We track per ring row
// which tags it may still hold and scrub such rows while the unit is idle. A
// given-up job is dropped in mid-row like a stopped one, and its segment is
// released SEG_SUSPENDED once its reads have drained. The AXI engine may
// discard the context's requests only once the job is dropped and no row of
// the context that stands has a write left.
module asw_scat_ctrl
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_scat_pkg::*;
#(
    parameter int BEAT_DEPTH    = 64,
    parameter int BURST_DEPTH   = 16,
    parameter int BEAT_COUNT_W  = 7,
    parameter int BURST_COUNT_W = 5
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start_valid,
    output logic                             o_start_ready,
    // A given-up job restarts from row 0, so the resume fields stay unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_start_t                       i_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             i_give_up,
    input  logic                             i_reads_idle,
    input  logic                             i_request_abandoned,
    input  logic         [      NUM_CTX-1:0] i_ctx_live,
    output logic         [      NUM_CTX-1:0] o_discard_ready,
    output logic                             o_release_valid,
    output seg_release_t                     o_release,
    input  scatter_job_t [      NUM_CTX-1:0] i_scatter_job,
    input  logic         [      NUM_CTX-1:0] i_stop,
    output scat_job_t                        o_job,
    output logic                             o_job_start,
    // The last segment of the job is released SEG_DONE
    output logic                             o_job_done,
    output logic                             o_kill,
    output logic                             o_slot_release,
    output logic                             o_slot_release_index,
    input  logic         [    NUM_SLOTS-1:0] i_slot_ready,
    input  logic         [    NUM_SLOTS-1:0] i_slot_error,
    output logic                             o_feed_start,
    output logic                             o_feed_slot,
    input  logic                             i_feed_idle,
    output block_t                           o_row,
    output ring_row_t                        o_ring_row,
    input  logic                             i_splat_idle,
    input  logic                             i_splat_write,
    input  ring_row_t                        i_splat_write_row,
    output logic                             o_fill_start,
    output logic                             o_fill_flush,
    output logic                             o_fill_emit,
    output logic                             o_fill_above,
    output ring_row_t                        o_fill_ring_row,
    output addr_t                            o_fill_addr,
    output record_t                          o_record,
    output job_tag_t                         o_tag,
    input  logic                             i_fill_done,
    input  logic                             i_fill_idle,
    input  logic         [ BEAT_COUNT_W-1:0] i_beat_count,
    input  logic         [BURST_COUNT_W-1:0] i_burst_count,
    output logic                             o_record_open,
    output ctx_t                             o_record_ctx,
    output seg_index_t                       o_record_index,
    input  logic                             i_record_free,
    input  record_t                          i_record_next,
    output logic                             o_record_close,
    output record_t                          o_record_close_id,
    output logic                             o_record_silent,
    output logic                             o_record_kill,
    output logic                             o_record_abandon,
    output logic                             o_scrub_write,
    output ring_addr_t                       o_scrub_address
);

  localparam int ROW_BURSTS = 5;

  typedef enum logic [2:0] {
    ST_IDLE      = 3'd0,
    ST_SETUP     = 3'd1,
    ST_WAIT      = 3'd2,
    ST_SPLAT     = 3'd3,
    ST_FILL_WAIT = 3'd4,
    ST_FILL      = 3'd5,
    ST_DRAIN     = 3'd6
  } state_e;

  typedef logic signed [ROW_W:0] row_number_t;

  job_tag_t                                          tag_r;
  logic         [   RING_ROWS-1:0][NUM_JOB_TAGS-1:0] stale_r;
  logic         [NUM_JOB_TAGS-1:0]                   tag_stale;

  state_e                                            state_r;
  logic                                              active_r;
  scat_job_t                                         job_r;
  logic                                              live_r;
  ctx_t                                              seg_ctx_r;
  seg_index_t                                        seg_index_r;
  record_t                                           record_r;
  logic         [       ROW_W-1:0]                   row_r;
  ring_row_t                                         ring_row_r;
  logic         [       ROW_W-1:0]                   final_next_r;
  ring_row_t                                         final_ring_r;
  addr_t                                             final_addr_r;
  logic                                              final_carry_r;
  logic                                              upper_pending_r;
  logic         [            16:0]                   final_low;
  logic                                              release_valid_r;
  seg_release_t                                      release_r;
  logic                                              job_start_r;
  logic                                              kill_r;
  logic                                              feed_start_r;
  logic                                              slot_release_r;
  logic                                              slot_release_index_r;
  logic                                              segment_done;
  logic                                              fill_start_r;
  logic                                              record_open_r;
  logic                                              record_close_r;
  logic                                              record_silent_r;
  logic                                              record_kill_r;
  logic                                              giving_up_r;
  logic                                              give_up_stopped_r;
  logic         [     NUM_CTX-1:0]                   discard_ready_r;

  logic                                              start;
  logic                                              stop_start;
  logic                                              new_job;
  logic                                              in_order;
  logic                                              stop_segment;
  logic                                              stop_between;
  logic                                              read_failed;
  logic                                              give_up_segment;
  logic                                              give_up_drained;
  logic                                              slot;
  logic                                              last_row;
  row_number_t                                       final_limit;
  logic                                              fill_needed;
  logic                                              final_is_limit;
  logic                                              final_flush;
  logic                                              final_emit;
  logic                                              address_step;
  logic                                              room;
  logic         [  VEC_BEAT_W-1:0]                   row_beats;
  scatter_job_t                                      start_job;

  assign o_start_ready = i_rst_n && active_r && state_r == ST_IDLE && i_record_free;
  assign start = i_start_valid && o_start_ready;
  assign start_job = i_scatter_job[i_start.ctx];
  assign stop_start = i_stop[i_start.ctx];
  assign new_job = i_start.index == '0;
  assign in_order = live_r && i_start.ctx == job_r.ctx && i_start.index == seg_index_t'(row_r);
  assign stop_segment  = i_stop[seg_ctx_r] &&
      state_r inside {ST_SETUP, ST_WAIT, ST_SPLAT, ST_FILL_WAIT, ST_FILL};
  assign stop_between = state_r == ST_IDLE && live_r && i_stop[job_r.ctx];
  assign read_failed = state_r == ST_WAIT && i_slot_ready[slot] && i_slot_error[slot];
  // A segment that ends in the cycle in which give_up rises keeps its release
  assign give_up_segment = i_give_up && !segment_done && !read_failed &&
      state_r inside {ST_SETUP, ST_WAIT, ST_SPLAT, ST_FILL_WAIT, ST_FILL};
  assign give_up_drained = i_reads_idle && !i_request_abandoned;
  assign slot = row_r[0];
  assign last_row = row_r == ROW_W'(job_r.desc.blocks_high) - 1'b1;
  assign final_limit   = last_row ? row_number_t'(row_r) + 1'b1 :
      row_number_t'(row_r) - row_number_t'(REACH);
  assign fill_needed = row_number_t'(final_next_r) <= final_limit;
  assign segment_done  =
      (state_r == ST_SPLAT && !feed_start_r && i_feed_idle && i_splat_idle && !fill_needed) ||
      (state_r == ST_FILL && i_fill_done && final_is_limit);
  assign final_is_limit = row_number_t'(final_next_r) == final_limit;
  assign row_beats = VEC_BEAT_W'((10'(job_r.desc.blocks_wide) + 10'd7) >> 3);
  assign room = 32'(BEAT_DEPTH) - 32'(i_beat_count) >= 32'(row_beats) &&
      32'(BURST_DEPTH) - 32'(i_burst_count) >= 32'(ROW_BURSTS);

  assign final_low = 17'(final_addr_r[23:8]) + 17'(job_r.desc.dst_pitch[23:8]);
  assign final_flush = final_next_r == ROW_W'(job_r.desc.blocks_high);
  assign final_emit = final_next_r != '0;
  assign address_step = state_r == ST_FILL && i_fill_done && final_emit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_pending_r <= 1'b0;
    end else begin
      upper_pending_r <= address_step;
    end
  end

  // Sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_IDLE;
      active_r          <= 1'b0;
      live_r            <= 1'b0;
      release_valid_r   <= 1'b0;
      job_start_r       <= 1'b0;
      kill_r            <= 1'b0;
      feed_start_r      <= 1'b0;
      slot_release_r    <= 1'b0;
      fill_start_r      <= 1'b0;
      record_open_r     <= 1'b0;
      record_close_r    <= 1'b0;
      record_silent_r   <= 1'b0;
      record_kill_r     <= 1'b0;
      giving_up_r       <= 1'b0;
      give_up_stopped_r <= 1'b0;
    end else begin
      active_r        <= 1'b1;
      release_valid_r <= 1'b0;
      job_start_r     <= 1'b0;
      kill_r          <= 1'b0;
      feed_start_r    <= 1'b0;
      slot_release_r  <= 1'b0;
      fill_start_r    <= 1'b0;
      record_open_r   <= 1'b0;
      record_close_r  <= 1'b0;
      record_kill_r   <= 1'b0;

      unique case (state_r)
        ST_IDLE: begin
          if (start) begin
            if (stop_start) begin
              release_valid_r  <= 1'b1;
              release_r.status <= SEG_STOPPED;
            end else if (new_job) begin
              state_r       <= ST_SETUP;
              live_r        <= 1'b1;
              record_open_r <= 1'b1;
            end else if (in_order) begin
              state_r       <= ST_WAIT;
              record_open_r <= 1'b1;
            end else begin
              release_valid_r  <= 1'b1;
              release_r.status <= SEG_ERROR;
            end
          end else if (stop_between) begin
            live_r <= 1'b0;
            kill_r <= 1'b1;
          end
        end
        ST_SETUP: begin
          job_start_r <= 1'b1;
          state_r     <= ST_WAIT;
        end
        ST_WAIT: begin
          if (read_failed) begin
            state_r          <= ST_DRAIN;
            live_r           <= 1'b0;
            kill_r           <= 1'b1;
            release_valid_r  <= 1'b1;
            release_r.status <= SEG_ERROR;
          end else if (i_slot_ready[slot] && !job_start_r && (row_r != '0 || !tag_stale[tag_r])) begin
            state_r      <= ST_SPLAT;
            feed_start_r <= 1'b1;
          end
        end
        ST_SPLAT: begin
          if (!feed_start_r && i_feed_idle && i_splat_idle) begin
            slot_release_r <= 1'b1;
            state_r        <= fill_needed ? ST_FILL_WAIT : ST_IDLE;
          end
        end
        ST_FILL_WAIT: begin
          if (room && !upper_pending_r) begin
            fill_start_r <= 1'b1;
            state_r      <= ST_FILL;
          end
        end
        ST_FILL: begin
          if (i_fill_done) begin
            state_r <= final_is_limit ? ST_IDLE : ST_FILL_WAIT;
          end
        end
        // A given-up segment is released only once its reads have drained and no write of it
        // is presented, because the AXI engine discards them only until the release
        ST_DRAIN: begin
          if (giving_up_r && i_stop[seg_ctx_r]) give_up_stopped_r <= 1'b1;
          if (i_feed_idle && i_splat_idle && i_fill_idle && !fill_start_r &&
              (!giving_up_r || give_up_drained)) begin
            state_r         <= ST_IDLE;
            record_close_r  <= 1'b1;
            record_silent_r <= 1'b1;
            if (giving_up_r) begin
              giving_up_r <= 1'b0;
              release_valid_r <= 1'b1;
              release_r.status <= (give_up_stopped_r || i_stop[seg_ctx_r]) ? SEG_STOPPED :
                  SEG_SUSPENDED;
            end
          end
        end
        default: state_r <= ST_IDLE;
      endcase

      if (segment_done) begin
        release_valid_r  <= 1'b1;
        release_r.status <= SEG_DONE;
        record_close_r   <= 1'b1;
        record_silent_r  <= 1'b0;
        if (last_row) live_r <= 1'b0;
      end

      // A given-up job is dropped at once. The bursts of every record of the job that are not
      // requested yet are dropped, and the records of rows already released still complete.
      if (give_up_segment) begin
        state_r           <= ST_DRAIN;
        live_r            <= 1'b0;
        kill_r            <= 1'b1;
        giving_up_r       <= 1'b1;
        give_up_stopped_r <= 1'b0;
        record_close_r    <= 1'b0;
        feed_start_r      <= 1'b0;
        fill_start_r      <= 1'b0;
        job_start_r       <= 1'b0;
      end

      // The segment of a stopped context ends at once, and its record closes
      // once the pipelines have drained
      if (stop_segment) begin
        state_r          <= ST_DRAIN;
        live_r           <= 1'b0;
        kill_r           <= 1'b1;
        release_valid_r  <= 1'b1;
        release_r.status <= SEG_STOPPED;
        record_close_r   <= 1'b0;
        record_kill_r    <= 1'b1;
        giving_up_r      <= 1'b0;
        feed_start_r     <= 1'b0;
        fill_start_r     <= 1'b0;
        job_start_r      <= 1'b0;
      end
    end
  end

  // Discard gate. A row that ends as give_up rises stands, and so do the rows of an
  // earlier job of the context, so their requests must reach memory.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_ready_r <= '0;
    end else begin
      discard_ready_r <= '0;
      if (giving_up_r && !i_ctx_live[seg_ctx_r]) discard_ready_r[seg_ctx_r] <= 1'b1;
    end
  end

  // Segment and job fields
  always_ff @(posedge i_clk) begin
    if (start) begin
      seg_ctx_r     <= i_start.ctx;
      seg_index_r   <= i_start.index;
      release_r.ctx <= i_start.ctx;
      record_r      <= i_record_next;
    end
    release_r.resume_point <= '0;

    if (start && new_job && !stop_start) begin
      job_r.ctx    <= i_start.ctx;
      job_r.desc   <= start_job;
      row_r        <= '0;
      ring_row_r   <= '0;
      final_next_r <= '0;
      final_ring_r <= '0;
    end

    // The row address steps by the pitch in two halves on two cycles, and the
    // next final row waits for the upper half
    if (upper_pending_r) begin
      final_addr_r[ADDR_W-1:24] <= final_addr_r[ADDR_W-1:24] +
          (ADDR_W - 24)'(job_r.desc.dst_pitch[31:24]) + (ADDR_W - 24)'(final_carry_r);
    end

    if (state_r == ST_SETUP) begin
      final_addr_r <= job_r.desc.dst_base;
    end

    if (state_r == ST_SPLAT && !feed_start_r && i_feed_idle && i_splat_idle) begin
      slot_release_index_r <= slot;
    end

    if (segment_done) begin
      row_r      <= row_r + 1'b1;
      ring_row_r <= ring_row_r == ring_row_t'(RING_ROWS - 1) ? '0 : ring_row_r + 1'b1;
    end

    if (state_r == ST_FILL && i_fill_done) begin
      final_next_r <= final_next_r + 1'b1;
      final_ring_r <= final_ring_r == ring_row_t'(RING_ROWS - 1) ? '0 : final_ring_r + 1'b1;
    end

    if (address_step) begin
      final_addr_r[23:8] <= final_low[15:0];
      final_carry_r      <= final_low[16];
    end
  end

  // Job tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else if (start && new_job && !stop_start) begin
      tag_r <= tag_r + 1'b1;
    end
  end

  // Stale tags per ring row and their scrub
  logic                           scrub_enable;
  logic                           scrub_busy_r;
  ring_row_t                      scrub_row_r;
  block_t                         scrub_col_r;
  ring_addr_t                     scrub_addr_r;
  logic                           scrub_row_end;
  logic                           scrub_row_dirty;
  logic       [2**RING_ROW_W-1:0] dirty_rows;
  logic                           any_dirty;

  always_comb begin
    tag_stale  = '0;
    dirty_rows = '0;
    for (int r = 0; r < RING_ROWS; r++) begin
      tag_stale = tag_stale | stale_r[r];
      dirty_rows[r] = stale_r[r] != '0;
    end
  end

  assign scrub_enable = (state_r == ST_IDLE && !live_r && !start) ||
      (state_r == ST_WAIT && row_r == '0);
  assign scrub_row_end = scrub_busy_r && scrub_col_r == block_t'(RING_ROW_WORDS - 1);
  assign scrub_row_dirty = dirty_rows[scrub_row_r];
  assign any_dirty = dirty_rows != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      // The ring holds no known state after reset
      stale_r      <= '1;
      scrub_busy_r <= 1'b0;
      scrub_row_r  <= '0;
    end else begin
      if (scrub_enable) begin
        if (scrub_busy_r) begin
          if (scrub_row_end) begin
            scrub_busy_r <= 1'b0;
            stale_r[scrub_row_r] <= '0;
          end
        end else if (scrub_row_dirty) begin
          scrub_busy_r <= 1'b1;
        end else if (any_dirty) begin
          scrub_row_r <= scrub_row_r == ring_row_t'(RING_ROWS - 1) ? '0 : scrub_row_r + 1'b1;
        end
      end

      // A row scrub cut short by splats starts again from its first column,
      // or entries splatted behind it would be marked clean
      if (state_r == ST_SPLAT) scrub_busy_r <= 1'b0;

      if (i_splat_write) stale_r[i_splat_write_row][tag_r] <= 1'b1;
      if (state_r == ST_FILL && i_fill_done && !final_flush) stale_r[final_ring_r][tag_r] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!scrub_busy_r) begin
      scrub_col_r  <= '0;
      scrub_addr_r <= ring_base(scrub_row_r);
    end else if (scrub_enable) begin
      scrub_col_r  <= scrub_col_r + 1'b1;
      scrub_addr_r <= scrub_addr_r + 1'b1;
    end
  end

  // Outputs
  assign o_release_valid      = i_rst_n && release_valid_r;
  assign o_release            = release_r;
  assign o_job                = job_r;
  assign o_job_start          = job_start_r;
  assign o_job_done           = segment_done && last_row && !stop_segment;
  assign o_kill               = kill_r;
  assign o_slot_release       = slot_release_r;
  assign o_slot_release_index = slot_release_index_r;
  assign o_feed_start         = feed_start_r;
  assign o_feed_slot          = slot;
  assign o_row                = block_t'(row_r);
  assign o_ring_row           = ring_row_r;
  assign o_fill_start         = fill_start_r;
  assign o_fill_flush         = final_flush;
  assign o_fill_emit          = final_emit;
  assign o_fill_above         = final_next_r > ROW_W'(1);
  assign o_fill_ring_row      = final_ring_r;
  assign o_fill_addr          = final_addr_r;
  assign o_record             = record_r;
  assign o_tag                = tag_r;
  assign o_record_open        = record_open_r;
  assign o_record_ctx         = seg_ctx_r;
  assign o_record_index       = seg_index_r;
  assign o_record_close       = record_close_r;
  assign o_record_close_id    = record_r;
  assign o_record_silent      = record_silent_r;
  assign o_record_kill        = record_kill_r;
  // The records are marked in the cycle of the give-up, ahead of any discard that it causes
  assign o_record_abandon     = give_up_segment && !stop_segment;
  assign o_discard_ready      = discard_ready_r;
  assign o_scrub_write        = scrub_busy_r && scrub_enable;
  assign o_scrub_address      = scrub_addr_r;

`ifndef SYNTHESIS
  // Checks
  a_release_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid);

  a_suspend_only_given_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && o_release.status == SEG_SUSPENDED |-> $past(
      giving_up_r && give_up_drained
  ));

  a_discard_only_given_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_discard_ready != '0 |-> $onehot(
      o_discard_ready
  ) && (o_discard_ready & i_ctx_live) == '0);

  a_give_up_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) giving_up_r |-> state_r == ST_DRAIN);

  a_continuation_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && !new_job && !stop_start |-> in_order);

  a_splat_into_clean_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_start && row_r == '0 |-> !tag_stale[tag_r]);

  a_scrub_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scrub_write |-> i_splat_idle && i_fill_idle);

  a_final_rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_start |-> final_next_r <= ROW_W'(job_r.desc.blocks_high));
`endif

endmodule
