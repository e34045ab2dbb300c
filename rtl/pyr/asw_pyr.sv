// Pyramid builder. Each segment builds one strip of 8 output rows of one level
// of luma: the strip is read column by column of 8 input pixels, 19 rows deep,
// filtered with the 5-tap binomial kernel in both directions and decimated
// 2:1, and written as 8x8 luma tiles. No filter state crosses a strip, so a
// strip end is the unit's preemption point. Reads of the next strip of a level
// start before its own start unless the running strip is preempted. A given-up
// strip drops its reads ahead, drains and is redone later from its first row.
module asw_pyr
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_pyr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Segment port
    input  logic                        i_start_valid,
    output logic                        o_start_ready,
    input  seg_start_t                  i_start,
    // Preempt only holds back the reads of the next strip
    input  logic                        i_preempt,
    // Give the running strip up, until its release
    input  logic                        i_give_up,
    output logic                        o_release_valid,
    output seg_release_t                o_release,
    output logic                        o_complete_valid,
    output seg_complete_t               o_complete,
    // Jobs and contexts
    input  pyramid_job_t  [NUM_CTX-1:0] i_pyramid_job,
    input  logic          [NUM_CTX-1:0] i_stop,
    // Frame and level reads, stream 4
    output logic                        o_rd_req_valid,
    input  logic                        i_rd_req_ready,
    output mem_req_t                    o_rd_req,
    input  logic                        i_rd_cpl_valid,
    input  rd_cpl_t                     i_rd_cpl,
    // Level writes, stream 3
    output logic                        o_wr_req_valid,
    input  logic                        i_wr_req_ready,
    output mem_req_t                    o_wr_req,
    output logic                        o_wr_beat_valid,
    input  logic                        i_wr_beat_ready,
    output wr_beat_t                    o_wr_beat,
    input  logic                        i_wr_cpl_valid,
    input  wr_cpl_t                     i_wr_cpl
);

  strip_t                 strip;
  strip_t                 plan_strip;
  logic                   plan_start;
  logic                   plan_done;
  logic                   tail_done;
  logic                   ahead_hold;
  logic                   strip_start;
  logic                   strip_active;
  logic                   abort;
  logic                   read_error;
  logic                   reads_idle;
  logic                   write_flushed;
  logic                   slot;
  logic      [       1:0] slot_idle;
  logic      [       1:0] slot_error;
  logic                   feed_done;
  logic                   filter_busy;
  logic                   tile_room;

  logic                   feed_valid;
  luma_row_t              feed_row;
  logic      [FEED_W-1:0] feed_index;
  column_t                feed_column;

  logic                   tile_valid;
  out_tile_t              tile;

  logic                   strip_done;
  logic                   drained;

  // Control. Once the last column is fed, every read of the running strip has completed and
  // only reads made ahead can be outstanding.
  assign tail_done = feed_done && !filter_busy && write_flushed;
  assign strip_done = tail_done && !o_rd_req_valid;
  assign drained = reads_idle && write_flushed && slot_idle[slot];

  asw_pyr_ctrl u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start_valid   (i_start_valid),
      .o_start_ready   (o_start_ready),
      .i_start         (i_start),
      .i_preempt       (i_preempt),
      .i_give_up       (i_give_up),
      .o_release_valid (o_release_valid),
      .o_release       (o_release),
      .o_complete_valid(o_complete_valid),
      .o_complete      (o_complete),
      .i_pyramid_job   (i_pyramid_job),
      .i_stop          (i_stop),
      .o_strip_start   (strip_start),
      .o_strip_active  (strip_active),
      .o_abort         (abort),
      .o_strip         (strip),
      .o_slot          (slot),
      .i_strip_done    (strip_done),
      .i_error         (read_error || slot_error[slot]),
      .i_drained       (drained),
      .o_plan_start    (plan_start),
      .o_plan_hold     (ahead_hold),
      .o_plan_strip    (plan_strip),
      .i_plan_done     (plan_done),
      .i_reads_idle    (reads_idle),
      .i_slot_idle     (slot_idle),
      .i_slot_error    (slot_error)
  );

  // Reads and feed
  asw_pyr_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_strip       (strip),
      .i_plan_strip  (plan_strip),
      .i_strip_start (strip_start),
      .i_strip_active(strip_active),
      .i_abort       (abort),
      .i_plan_start  (plan_start),
      .i_plan_hold   (tail_done || ahead_hold),
      .o_plan_done   (plan_done),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_cpl_valid(i_rd_cpl_valid),
      .i_rd_cpl      (i_rd_cpl),
      .i_tile_room   (tile_room),
      .o_feed_valid  (feed_valid),
      .o_feed_row    (feed_row),
      .o_feed_index  (feed_index),
      .o_feed_column (feed_column),
      .o_feed_done   (feed_done),
      .o_reads_idle  (reads_idle),
      .o_error       (read_error)
  );

  // Filter and tiles
  asw_pyr_filter u_filter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_strip      (strip),
      .i_strip_start(strip_start),
      .i_abort      (abort),
      .i_feed_valid (feed_valid),
      .i_feed_row   (feed_row),
      .i_feed_index (feed_index),
      .i_feed_column(feed_column),
      .o_tile_valid (tile_valid),
      .o_tile       (tile),
      .o_busy       (filter_busy)
  );

  // Writes
  asw_pyr_write u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx          (strip.ctx),
      .i_stop         (i_stop),
      .i_slot         (slot),
      .i_strip_start  (strip_start),
      .i_abort        (abort),
      .i_tile_valid   (tile_valid),
      .i_tile         (tile),
      .o_tile_room    (tile_room),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_beat_valid(o_wr_beat_valid),
      .i_wr_beat_ready(i_wr_beat_ready),
      .o_wr_beat      (o_wr_beat),
      .i_wr_cpl_valid (i_wr_cpl_valid),
      .i_wr_cpl       (i_wr_cpl),
      .o_flushed      (write_flushed),
      .o_slot_idle    (slot_idle),
      .o_slot_error   (slot_error)
  );

`ifndef SYNTHESIS
  // Checks
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_start_ready && !o_rd_req_valid &&
      !o_wr_req_valid && !o_wr_beat_valid);

  // A burst planned in the cycle in which a stop or an error is seen is still presented in
  // the first cycle of the drain, and the release waits until the AXI engine has taken it.
  a_no_request_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_valid |-> strip_active || abort);

  a_request_planned_in_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_valid && !$past(
      o_rd_req_valid
  ) |-> $past(
      strip_active
  ));

  a_no_read_presented_at_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && o_release.status == SEG_DONE |-> !o_rd_req_valid);

  a_reads_of_strip_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> o_rd_req.ctx == plan_strip.ctx);

  a_quiet_after_give_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && o_release.status == SEG_SUSPENDED |-> !o_rd_req_valid && !o_wr_req_valid &&
      !o_wr_beat_valid && reads_idle);

  a_writes_inside_strip_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> o_wr_req.ctx == strip.ctx);
`endif

endmodule
