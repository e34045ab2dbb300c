// Vector scatter (unit 7).
//
// One job at a time: each segment reads a source row of vectors and depth,
// scales every vector by the phase, adds the block's parallax and splats it
// into an on-chip ring of destination rows, then writes out the rows that are
// final, filled along and between rows. The
// ring RAM is shared in time by the splat pipeline, the final-row pass and the
// idle scrub, which the sequencer never runs together. A given-up job is
// dropped in mid-row and restarts from row 0 under a new job tag, and the AXI
// engine sees the give-up only through o_discard_ready.
module asw_scat
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_scat_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start_valid,
    output logic                        o_start_ready,
    input  seg_start_t                  i_start,
    // Every segment ends at its row, which is the scatter's preemption point
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        i_preempt,
    /* verilator lint_on UNUSEDSIGNAL */
    // Give the running job up, until the release
    input  logic                        i_give_up,
    // Contexts whose requests the AXI engine may discard for the give-up
    output logic          [NUM_CTX-1:0] o_discard_ready,
    output logic                        o_release_valid,
    output seg_release_t                o_release,
    output logic                        o_complete_valid,
    output seg_complete_t               o_complete,
    // Saturated and near blocks of a parallax job, once its last segment completes
    output logic                        o_count_valid,
    output ctx_t                        o_count_ctx,
    output logic          [       31:0] o_count_saturated,
    output logic          [       31:0] o_count_near,
    input  scatter_job_t  [NUM_CTX-1:0] i_scatter_job,
    input  logic          [NUM_CTX-1:0] i_stop,
    output logic                        o_rd_req_valid,
    input  logic                        i_rd_req_ready,
    output mem_req_t                    o_rd_req,
    input  logic                        i_rd_cpl_valid,
    input  rd_cpl_t                     i_rd_cpl,
    output logic                        o_wr_req_valid,
    input  logic                        i_wr_req_ready,
    output mem_req_t                    o_wr_req,
    output logic                        o_wr_beat_valid,
    input  logic                        i_wr_beat_ready,
    output wr_beat_t                    o_wr_beat,
    input  logic                        i_wr_cpl_valid,
    input  wr_cpl_t                     i_wr_cpl,
    output logic          [NUM_CTX-1:0] o_ctx_pending
);

  localparam int BEAT_DEPTH = 64;
  localparam int BURST_DEPTH = 16;
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int BURST_COUNT_W = $clog2(BURST_DEPTH + 1);

  // Sequencer and fetch
  scat_job_t                      job;
  logic                           job_start;
  logic                           kill;
  logic                           slot_release;
  logic                           slot_release_index;
  logic       [    NUM_SLOTS-1:0] slot_ready;
  logic       [    NUM_SLOTS-1:0] slot_error;
  logic                           feed_start;
  logic                           feed_slot;
  logic                           feed_idle;
  logic                           block_valid;
  block_in_t                      block;
  logic                           moved_valid;
  block_in_t                      moved_block;
  parallax_t                      du;
  parallax_t                      dv;
  logic                           held;
  logic                           near_block;
  logic                           parallax_idle;
  logic                           splat_pipe_idle;
  logic                           job_done;
  logic       [             31:0] count_saturated;
  logic       [             31:0] count_near;
  record_t                        complete_record;
  block_t                         row;
  ring_row_t                      ring_row;
  job_tag_t                       tag;

  // Ring users
  logic                           splat_idle;
  logic                           splat_read;
  ring_addr_t                     splat_read_address;
  logic                           splat_write;
  ring_addr_t                     splat_write_address;
  ring_word_t                     splat_write_data;
  ring_row_t                      splat_write_row;
  logic                           fill_start;
  logic                           fill_flush;
  logic                           fill_emit;
  logic                           fill_above;
  ring_row_t                      fill_ring_row;
  addr_t                          fill_addr;
  logic                           fill_read;
  ring_addr_t                     fill_read_address;
  logic                           fill_write;
  ring_addr_t                     fill_write_address;
  logic                           fill_done;
  logic                           fill_idle;
  logic                           scrub_write;
  ring_addr_t                     scrub_address;
  ring_word_t                     ring_read_data;

  // Write path
  logic                           beat_push;
  wr_beat_t                       beat;
  logic                           burst_push;
  burst_t                         burst;
  logic       [ BEAT_COUNT_W-1:0] beat_count;
  logic       [BURST_COUNT_W-1:0] burst_count;
  record_t                        record;
  logic                           record_open;
  ctx_t                           record_ctx;
  seg_index_t                     record_index;
  logic                           record_free;
  record_t                        record_next;
  logic                           record_close;
  record_t                        record_close_id;
  logic                           record_silent;
  logic                           record_kill;
  logic                           record_abandon;
  logic                           request_abandoned;
  logic                           reads_idle;
  logic       [      NUM_CTX-1:0] write_pending;
  logic       [      NUM_CTX-1:0] read_pending;
  logic       [      NUM_CTX-1:0] ctx_live;

  asw_scat_ctrl #(
      .BEAT_DEPTH   (BEAT_DEPTH),
      .BURST_DEPTH  (BURST_DEPTH),
      .BEAT_COUNT_W (BEAT_COUNT_W),
      .BURST_COUNT_W(BURST_COUNT_W)
  ) u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start_valid       (i_start_valid),
      .o_start_ready       (o_start_ready),
      .i_start             (i_start),
      .i_give_up           (i_give_up),
      .i_reads_idle        (reads_idle),
      .i_request_abandoned (request_abandoned),
      .i_ctx_live          (ctx_live),
      .o_discard_ready     (o_discard_ready),
      .o_release_valid     (o_release_valid),
      .o_release           (o_release),
      .i_scatter_job       (i_scatter_job),
      .i_stop              (i_stop),
      .o_job               (job),
      .o_job_start         (job_start),
      .o_job_done          (job_done),
      .o_kill              (kill),
      .o_slot_release      (slot_release),
      .o_slot_release_index(slot_release_index),
      .i_slot_ready        (slot_ready),
      .i_slot_error        (slot_error),
      .o_feed_start        (feed_start),
      .o_feed_slot         (feed_slot),
      .i_feed_idle         (feed_idle),
      .o_row               (row),
      .o_ring_row          (ring_row),
      .i_splat_idle        (splat_idle),
      .i_splat_write       (splat_write),
      .i_splat_write_row   (splat_write_row),
      .o_fill_start        (fill_start),
      .o_fill_flush        (fill_flush),
      .o_fill_emit         (fill_emit),
      .o_fill_above        (fill_above),
      .o_fill_ring_row     (fill_ring_row),
      .o_fill_addr         (fill_addr),
      .o_record            (record),
      .o_tag               (tag),
      .i_fill_done         (fill_done),
      .i_fill_idle         (fill_idle),
      .i_beat_count        (beat_count),
      .i_burst_count       (burst_count),
      .o_record_open       (record_open),
      .o_record_ctx        (record_ctx),
      .o_record_index      (record_index),
      .i_record_free       (record_free),
      .i_record_next       (record_next),
      .o_record_close      (record_close),
      .o_record_close_id   (record_close_id),
      .o_record_silent     (record_silent),
      .o_record_kill       (record_kill),
      .o_record_abandon    (record_abandon),
      .o_scrub_write       (scrub_write),
      .o_scrub_address     (scrub_address)
  );

  asw_scat_fetch u_fetch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_start         (job_start),
      .i_kill              (kill),
      .i_job               (job),
      .i_slot_release      (slot_release),
      .i_slot_release_index(slot_release_index),
      .o_slot_ready        (slot_ready),
      .o_slot_error        (slot_error),
      .i_feed_start        (feed_start),
      .i_feed_slot         (feed_slot),
      .o_block_valid       (block_valid),
      .o_block             (block),
      .o_feed_idle         (feed_idle),
      .o_rd_req_valid      (o_rd_req_valid),
      .i_rd_req_ready      (i_rd_req_ready),
      .o_rd_req            (o_rd_req),
      .i_rd_cpl_valid      (i_rd_cpl_valid),
      .i_rd_cpl            (i_rd_cpl),
      .o_ctx_pending       (read_pending),
      .o_reads_idle        (reads_idle)
  );

  asw_scat_parallax u_parallax (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (job.desc.parallax_enable && job.desc.depth_enable),
      .i_tx         (job.desc.tx),
      .i_ty         (job.desc.ty),
      .i_tz         (job.desc.tz),
      .i_focal      (job.desc.focal),
      .i_cx         (job.desc.cx),
      .i_cy         (job.desc.cy),
      .i_row        (row),
      .i_block_valid(block_valid),
      .i_block      (block),
      .o_block_valid(moved_valid),
      .o_block      (moved_block),
      .o_du         (du),
      .o_dv         (dv),
      .o_held       (held),
      .o_near       (near_block),
      .o_idle       (parallax_idle)
  );

  asw_scat_splat u_splat (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_phase             (job.desc.phase),
      .i_depth_enable      (job.desc.depth_enable),
      .i_tag               (tag),
      .i_blocks_wide       (job.desc.blocks_wide),
      .i_blocks_high       (job.desc.blocks_high),
      .i_row               (row),
      .i_ring_row          (ring_row),
      .i_job_start         (job_start),
      .i_block_valid       (moved_valid),
      .i_block             (moved_block),
      .i_du                (du),
      .i_dv                (dv),
      .i_held              (held),
      .i_near              (near_block),
      .o_count_saturated   (count_saturated),
      .o_count_near        (count_near),
      .o_ring_read         (splat_read),
      .o_ring_read_address (splat_read_address),
      .i_ring_read_data    (ring_read_data),
      .o_ring_write        (splat_write),
      .o_ring_write_address(splat_write_address),
      .o_ring_write_data   (splat_write_data),
      .o_write_row         (splat_write_row),
      .o_idle              (splat_pipe_idle)
  );

  assign splat_idle = splat_pipe_idle && parallax_idle;

  asw_scat_fill u_fill (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_row_start         (fill_start),
      .i_flush             (fill_flush),
      .i_emit              (fill_emit),
      .i_above             (fill_above),
      .i_ring_row          (fill_ring_row),
      .i_row_addr          (fill_addr),
      .i_blocks_wide       (job.desc.blocks_wide),
      .i_depth_enable      (job.desc.depth_enable),
      .i_tag               (tag),
      .i_ctx               (job.ctx),
      .i_record            (record),
      .o_ring_read         (fill_read),
      .o_ring_read_address (fill_read_address),
      .i_ring_read_data    (ring_read_data),
      .o_ring_write        (fill_write),
      .o_ring_write_address(fill_write_address),
      .o_beat_push         (beat_push),
      .o_beat              (beat),
      .o_burst_push        (burst_push),
      .o_burst             (burst),
      .o_row_done          (fill_done),
      .o_idle              (fill_idle)
  );

  asw_scat_write #(
      .BEAT_DEPTH (BEAT_DEPTH),
      .BURST_DEPTH(BURST_DEPTH)
  ) u_write (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_stop             (i_stop),
      .i_beat_push        (beat_push),
      .i_beat             (beat),
      .i_burst_push       (burst_push),
      .i_burst            (burst),
      .o_beat_count       (beat_count),
      .o_burst_count      (burst_count),
      .i_record_open      (record_open),
      .i_record_ctx       (record_ctx),
      .i_record_index     (record_index),
      .o_record_free      (record_free),
      .o_record_next      (record_next),
      .i_record_close     (record_close),
      .i_record_close_id  (record_close_id),
      .i_record_silent    (record_silent),
      .i_record_kill      (record_kill),
      .i_record_kill_id   (record_close_id),
      .i_tag              (tag),
      .i_record_abandon   (record_abandon),
      .o_request_abandoned(request_abandoned),
      .o_ctx_live         (ctx_live),
      .o_wr_req_valid     (o_wr_req_valid),
      .i_wr_req_ready     (i_wr_req_ready),
      .o_wr_req           (o_wr_req),
      .o_wr_beat_valid    (o_wr_beat_valid),
      .i_wr_beat_ready    (i_wr_beat_ready),
      .o_wr_beat          (o_wr_beat),
      .i_wr_cpl_valid     (i_wr_cpl_valid),
      .i_wr_cpl           (i_wr_cpl),
      .o_complete_valid   (o_complete_valid),
      .o_complete         (o_complete),
      .o_complete_record  (complete_record),
      .o_ctx_pending      (write_pending)
  );

  // Counts of a parallax job, kept with the record of its last segment until that
  // segment completes
  logic [NUM_RECORDS-1:0]       count_armed_r;
  logic [NUM_RECORDS-1:0][31:0] saturated_r;
  logic [NUM_RECORDS-1:0][31:0] near_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_armed_r <= '0;
    end else begin
      if (o_complete_valid) count_armed_r[complete_record] <= 1'b0;
      if (record_open) count_armed_r[record_next] <= 1'b0;
      if (job_done) count_armed_r[record] <= job.desc.parallax_enable && job.desc.depth_enable;
    end
    if (job_done) begin
      saturated_r[record]  <= count_saturated;
      near_count_r[record] <= count_near;
    end
  end

  assign o_count_valid = o_complete_valid && o_complete.status == SEG_DONE &&
      count_armed_r[complete_record];
  assign o_count_ctx = o_complete.ctx;
  assign o_count_saturated = saturated_r[complete_record];
  assign o_count_near = near_count_r[complete_record];

  // Pending work per context
  assign o_ctx_pending = (write_pending | read_pending) & {NUM_CTX{i_rst_n}};

  // Destination ring
  logic       ring_read;
  ring_addr_t ring_read_address;
  logic       ring_write;
  ring_addr_t ring_write_address;
  ring_word_t ring_write_data;

  assign ring_read = splat_read || fill_read;
  assign ring_read_address = splat_read ? splat_read_address : fill_read_address;
  assign ring_write = splat_write || fill_write || scrub_write;
  assign ring_write_address = splat_write ? splat_write_address :
      fill_write ? fill_write_address : scrub_address;
  assign ring_write_data = splat_write ? splat_write_data : '0;

  asw_ram_1r1w #(
      .WORDS(RING_WORDS),
      .WIDTH($bits(ring_word_t))
  ) u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (ring_read),
      .i_read_address (ring_read_address),
      .o_read_data    (ring_read_data),
      .i_write_enable (ring_write),
      .i_write_address(ring_write_address),
      .i_write_data   (ring_write_data)
  );

`ifndef SYNTHESIS
  // Checks
  a_one_ring_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(splat_read && fill_read));

  a_one_ring_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {splat_write, fill_write, scrub_write}
  ));

  a_read_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> o_ctx_pending[o_rd_req.ctx]);

  a_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> o_ctx_pending[o_wr_req.ctx]);

  a_count_armed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_done |-> !count_armed_r[record]);

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !(o_start_ready || o_release_valid || o_complete_valid || o_rd_req_valid
      || o_wr_req_valid || o_wr_beat_valid));
`endif

endmodule
