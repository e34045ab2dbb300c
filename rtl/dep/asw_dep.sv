// Depth unit. Each segment reads one block row of a full-resolution depth
// buffer, finds the nearest sample of every 8x8 tile inside the frame at one
// beat a clock, converts it to a block depth code at one block a clock and
// writes the row's codes. No state crosses a block row, so a row end is the
// preemption point, and the next row's reads start before its start.
module asw_dep
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_dep_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Segment port
    input  logic                        i_start_valid,
    output logic                        o_start_ready,
    input  seg_start_t                  i_start,
    // Preempt only holds back the reads of the next row
    input  logic                        i_preempt,
    // Give the running row up, until its release
    input  logic                        i_give_up,
    output logic                        o_release_valid,
    output seg_release_t                o_release,
    output logic                        o_complete_valid,
    output seg_complete_t               o_complete,
    // Jobs and contexts
    input  depth_job_t    [NUM_CTX-1:0] i_depth_job,
    input  logic          [NUM_CTX-1:0] i_stop,
    output logic          [NUM_CTX-1:0] o_ctx_pending,
    // Depth surface reads, read port RP_DEPTH
    output logic                        o_rd_req_valid,
    input  logic                        i_rd_req_ready,
    output mem_req_t                    o_rd_req,
    input  logic                        i_rd_cpl_valid,
    input  rd_cpl_t                     i_rd_cpl,
    // Block depth writes, stream WS_DEPTH
    output logic                        o_wr_req_valid,
    input  logic                        i_wr_req_ready,
    output mem_req_t                    o_wr_req,
    output logic                        o_wr_beat_valid,
    input  logic                        i_wr_beat_ready,
    output wr_beat_t                    o_wr_beat,
    input  logic                        i_wr_cpl_valid,
    input  wr_cpl_t                     i_wr_cpl
);

  dep_job_t          job;
  logic              abort;
  logic              plan_start;
  dep_row_t          plan_row;
  logic              plan_active;
  logic              plan_hold;
  logic              plan_done;
  logic              track_load;
  logic              slot_claim;
  logic              claim_slot;
  logic              row_start;
  dep_row_t          row;
  logic              reads_idle;
  logic              read_busy;
  logic              convert_busy;
  logic              read_error;
  logic              read_discard;
  logic              ahead_held;
  logic              row_written;
  logic              write_flushed;
  logic        [1:0] slot_free;
  logic        [1:0] slot_idle;
  logic        [1:0] slot_error;
  ctx_t              traffic_ctx;
  logic              segment_held;

  logic              sample_valid;
  key_t              sample;
  block_tag_t        sample_tag;
  logic              code_valid;
  depth_code_t       code;
  block_tag_t        code_tag;

  asw_dep_ctrl u_ctrl (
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
      .i_depth_job     (i_depth_job),
      .i_stop          (i_stop),
      .o_job           (job),
      .o_abort         (abort),
      .o_plan_start    (plan_start),
      .o_plan_row      (plan_row),
      .o_plan_active   (plan_active),
      .o_plan_hold     (plan_hold),
      .i_plan_done     (plan_done),
      .o_track_load    (track_load),
      .o_slot_claim    (slot_claim),
      .o_claim_slot    (claim_slot),
      .o_row_start     (row_start),
      .o_row           (row),
      .i_read_presented(o_rd_req_valid),
      .i_reads_idle    (reads_idle),
      .i_busy          (read_busy || convert_busy),
      .i_read_error    (read_error),
      .i_read_discard  (read_discard),
      .i_row_written   (row_written),
      .i_flushed       (write_flushed),
      .i_slot_idle     (slot_idle),
      .i_slot_error    (slot_error),
      .o_traffic_ctx   (traffic_ctx),
      .o_segment_held  (segment_held),
      .o_ahead_held    (ahead_held)
  );

  // Reads and reduction
  asw_dep_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job         (job),
      .i_abort       (abort),
      .i_stop        (i_stop[traffic_ctx]),
      .i_plan_start  (plan_start),
      .i_plan_row    (plan_row),
      .i_plan_active (plan_active),
      .i_plan_hold   (plan_hold),
      .o_plan_done   (plan_done),
      .i_track_load  (track_load),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_cpl_valid(i_rd_cpl_valid),
      .i_rd_cpl      (i_rd_cpl),
      .o_sample_valid(sample_valid),
      .o_sample      (sample),
      .o_sample_tag  (sample_tag),
      .o_reads_idle  (reads_idle),
      .o_busy        (read_busy),
      .o_error       (read_error),
      .o_discard     (read_discard)
  );

  // Conversion to the block depth code
  asw_dep_convert u_convert (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_job   (job),
      .i_abort (abort),
      .i_valid (sample_valid),
      .i_sample(sample),
      .i_tag   (sample_tag),
      .o_valid (code_valid),
      .o_code  (code),
      .o_tag   (code_tag),
      .o_busy  (convert_busy)
  );

  // Row code buffer and writes
  asw_dep_write u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job),
      .i_stop         (i_stop),
      .i_abort        (abort),
      .i_slot_claim   (slot_claim),
      .i_claim_slot   (claim_slot),
      .i_row_start    (row_start),
      .i_row          (row),
      .i_code_valid   (code_valid),
      .i_code         (code),
      .i_code_tag     (code_tag),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_beat_valid(o_wr_beat_valid),
      .i_wr_beat_ready(i_wr_beat_ready),
      .o_wr_beat      (o_wr_beat),
      .i_wr_cpl_valid (i_wr_cpl_valid),
      .i_wr_cpl       (i_wr_cpl),
      .o_row_written  (row_written),
      .o_flushed      (write_flushed),
      .o_slot_free    (slot_free),
      .o_slot_idle    (slot_idle),
      .o_slot_error   (slot_error)
  );

  // Pending: the segment's context while a segment or the next row's reads ahead are held, and
  // the context of the reads and writes while any of them is presented, in flight or queued
  logic traffic;

  assign traffic = !reads_idle || read_busy || convert_busy || !write_flushed || slot_idle != 2'b11;

  always_comb begin
    o_ctx_pending = '0;
    if (segment_held || ahead_held) o_ctx_pending[row.ctx] = 1'b1;
    if (traffic) o_ctx_pending[traffic_ctx] = 1'b1;
  end

`ifndef SYNTHESIS
  // Checks
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_start_ready && !o_rd_req_valid &&
      !o_wr_req_valid && !o_wr_beat_valid);

  a_slot_claimed_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_claim |-> slot_free[claim_slot]);

  a_reads_of_traffic_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> o_rd_req.ctx == traffic_ctx && o_ctx_pending[o_rd_req.ctx]);

  a_writes_of_row_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> o_wr_req.ctx == row.ctx && o_ctx_pending[o_wr_req.ctx]);

  a_no_read_at_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && o_release.status == SEG_DONE |-> !o_rd_req_valid);

  a_quiet_after_give_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && o_release.status == SEG_SUSPENDED |-> !o_rd_req_valid &&
      !o_wr_req_valid && !o_wr_beat_valid && reads_idle);

  a_request_planned_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_valid && !$past(
      o_rd_req_valid
  ) |-> $past(
      plan_active
  ));
`endif

endmodule
