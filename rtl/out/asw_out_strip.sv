// Strip writer. Pixel beats pass a two-beat input buffer and are collected
// into 256-byte buffers, one a row segment, and each closed buffer is written
// as one burst to its context's output surface (asw_out_strip_fill and
// asw_out_strip_issue). The tracker completes each strip once every segment of
// it has been acknowledged or dropped. While the warp gives a strip up, its
// beats and unrequested segments are dropped, and the count of its requested
// segments goes back to the warp as the restart point.
module asw_out_strip
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int NUM_BUFFERS     = 8,
    parameter int NUM_STRIPS      = 4,
    parameter int RESERVE_BUFFERS = 3,
    parameter int CONTEXT_RESERVE = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_pixel_valid,
    output logic                        o_pixel_ready,
    input  pixel_beat_t                 i_pixel,
    input  warp_job_t     [NUM_CTX-1:0] i_warp_job,
    input  logic          [NUM_CTX-1:0] i_stop,
    input  logic          [NUM_CTX-1:0] i_deadline_class,
    input  logic          [NUM_CTX-1:0] i_wr_eligible,
    output logic                        o_wr_req_valid,
    input  logic                        i_wr_req_ready,
    output mem_req_t                    o_wr_req,
    output logic                        o_wr_beat_valid,
    input  logic                        i_wr_beat_ready,
    output wr_beat_t                    o_wr_beat,
    input  logic                        i_wr_cpl_valid,
    input  wr_cpl_t                     i_wr_cpl,
    output logic                        o_complete_valid,
    output seg_complete_t               o_complete,
    output logic          [NUM_CTX-1:0] o_ctx_pending,
    output logic          [NUM_CTX-1:0] o_ctx_stalled,
    input  logic                        i_give_up_valid,
    input  ctx_t                        i_give_up_ctx,
    input  seg_index_t                  i_give_up_strip,
    output logic                        o_restart_valid,
    output seg_index_t                  o_restart_point,
    output logic          [NUM_CTX-1:0] o_discard_ready,
    output logic          [NUM_CTX-1:0] o_input_held,
    input  logic          [NUM_CTX-1:0] i_suspended,
    input  seg_index_t    [NUM_CTX-1:0] i_suspended_strip,
    input  logic                        i_run_start_valid,
    input  ctx_t                        i_run_start_ctx,
    output logic          [NUM_CTX-1:0] o_redo_valid,
    output logic          [NUM_CTX-1:0] o_redo_busy,
    output seg_index_t    [NUM_CTX-1:0] o_redo_strip,
    output seg_index_t    [NUM_CTX-1:0] o_redo_point
);

  localparam int NUM_SLOTS = MAX_WRITES;
  localparam int BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int RECORD_W = $clog2(NUM_STRIPS);
  localparam int RAM_ADDRESS_W = $clog2(NUM_BUFFERS * MAX_BEATS);
  localparam int RAM_W = BEAT_BYTES / 4 + AXI_DATA_W;
  // Segments of one strip between their close and their acknowledgement
  localparam int STRIP_COUNT_W = $clog2(NUM_BUFFERS + NUM_SLOTS + 1);
  localparam int DROP_COUNT_W = $clog2(NUM_BUFFERS + 1) + 1;

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [RECORD_W-1:0] record_t;

  // Pixel input buffer
  logic                      pixel_valid;
  logic                      pixel_ready;
  pixel_beat_t               pixel;
  logic        [NUM_CTX-1:0] input_held;

  asw_out_pixel_input u_input (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pixel_valid(i_pixel_valid),
      .o_pixel_ready(o_pixel_ready),
      .i_pixel      (i_pixel),
      .o_pixel_valid(pixel_valid),
      .i_pixel_ready(pixel_ready),
      .o_pixel      (pixel),
      .o_ctx_held   (input_held)
  );

  // Segment collection
  logic                           pixel_room;
  record_t                        pixel_record;
  logic                           accept;
  logic                           beat_drop;
  logic                           close;
  buffer_t                        close_buffer;
  logic       [        LEN_W-1:0] close_len;
  coord_t                         close_x;
  coord_t                         close_y;
  logic                           buffer_write;
  logic       [RAM_ADDRESS_W-1:0] buffer_write_address;
  logic       [        RAM_W-1:0] buffer_write_data;
  logic       [  NUM_BUFFERS-1:0] buffer_free;
  logic       [  NUM_BUFFERS-1:0] buffer_release;
  logic       [      NUM_CTX-1:0] fill_held;
  logic                           head_wait;
  logic       [      NUM_CTX-1:0] tail_drop;
  seg_index_t [      NUM_CTX-1:0] tail_strip;
  logic       [      NUM_CTX-1:0] tail_busy;

  asw_out_strip_fill #(
      .NUM_BUFFERS    (NUM_BUFFERS),
      .RESERVE_BUFFERS(RESERVE_BUFFERS),
      .CONTEXT_RESERVE(CONTEXT_RESERVE)
  ) u_fill (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_pixel_valid         (pixel_valid),
      .o_pixel_ready         (pixel_ready),
      .i_pixel               (pixel),
      .i_warp_job            (i_warp_job),
      .i_stop                (i_stop),
      .i_give_up_valid       (i_give_up_valid),
      .i_give_up_ctx         (i_give_up_ctx),
      .i_give_up_strip       (i_give_up_strip),
      .i_tail_drop           (tail_drop),
      .i_tail_strip          (tail_strip),
      .i_deadline_class      (i_deadline_class),
      .i_pixel_room          (pixel_room),
      .i_buffer_release      (buffer_release),
      .o_accept              (accept),
      .o_beat_drop           (beat_drop),
      .o_close               (close),
      .o_close_buffer        (close_buffer),
      .o_close_len           (close_len),
      .o_close_x             (close_x),
      .o_close_y             (close_y),
      .o_buffer_write        (buffer_write),
      .o_buffer_write_address(buffer_write_address),
      .o_buffer_write_data   (buffer_write_data),
      .o_buffer_free         (buffer_free),
      .o_fill_held           (fill_held),
      .o_head_wait           (head_wait)
  );

  // Strip records
  logic                       segment_drop;
  ctx_t                       segment_drop_ctx;
  record_t                    segment_drop_record;
  logic                       burst_done_valid;
  ctx_t                       burst_done_ctx;
  record_t                    burst_done_record;
  logic                       burst_failed;
  logic                       cut_drop_valid;
  ctx_t                       cut_drop_ctx;
  record_t                    cut_drop_record;
  logic    [DROP_COUNT_W-1:0] cut_drop_count;
  logic                       append_drop_valid;
  ctx_t                       append_drop_ctx;
  record_t                    append_drop_record;
  logic                       complete_valid;
  logic    [     NUM_CTX-1:0] tracker_held;

  asw_out_tracker #(
      .NUM_STRIPS(NUM_STRIPS),
      .COUNT_W   (STRIP_COUNT_W)
  ) u_tracker (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_stop               (i_stop),
      .i_pixel_ctx          (pixel.ctx),
      .o_pixel_room         (pixel_room),
      .o_pixel_record       (pixel_record),
      .i_pixel_accept       (accept),
      .i_pixel_drop         (beat_drop),
      .i_segment_close      (close),
      .i_strip_last         (pixel.strip_last),
      .i_strip              (pixel.strip),
      .i_segment_drop_valid (segment_drop),
      .i_segment_drop_ctx   (segment_drop_ctx),
      .i_segment_drop_record(segment_drop_record),
      .i_cut_drop_valid     (cut_drop_valid),
      .i_cut_drop_ctx       (cut_drop_ctx),
      .i_cut_drop_record    (cut_drop_record),
      .i_cut_drop_count     (STRIP_COUNT_W'(cut_drop_count)),
      .i_append_drop_valid  (append_drop_valid),
      .i_append_drop_ctx    (append_drop_ctx),
      .i_append_drop_record (append_drop_record),
      .i_burst_done_valid   (burst_done_valid),
      .i_burst_done_ctx     (burst_done_ctx),
      .i_burst_done_record  (burst_done_record),
      .i_burst_failed       (burst_failed),
      .o_complete_valid     (complete_valid),
      .o_complete           (o_complete),
      .o_ctx_held           (tracker_held)
  );

  // Burst issue
  logic [NUM_CTX-1:0] sender_held;
  logic [NUM_CTX-1:0] ctx_stalled;
  logic               restart_valid;
  logic [NUM_CTX-1:0] discard_ready;

  asw_out_strip_issue #(
      .NUM_BUFFERS(NUM_BUFFERS),
      .NUM_STRIPS (NUM_STRIPS)
  ) u_issue (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_warp_job            (i_warp_job),
      .i_stop                (i_stop),
      .i_wr_eligible         (i_wr_eligible),
      .i_close               (close),
      .i_close_buffer        (close_buffer),
      .i_close_ctx           (pixel.ctx),
      .i_close_strip         (pixel.strip),
      .i_close_strip_last    (pixel.strip_last),
      .i_close_len           (close_len),
      .i_close_record        (pixel_record),
      .i_close_x             (close_x),
      .i_close_y             (close_y),
      .i_buffer_write        (buffer_write),
      .i_buffer_write_address(buffer_write_address),
      .i_buffer_write_data   (buffer_write_data),
      .o_buffer_release      (buffer_release),
      .o_segment_drop_valid  (segment_drop),
      .o_segment_drop_ctx    (segment_drop_ctx),
      .o_segment_drop_record (segment_drop_record),
      .o_burst_done_valid    (burst_done_valid),
      .o_burst_done_ctx      (burst_done_ctx),
      .o_burst_done_record   (burst_done_record),
      .o_burst_failed        (burst_failed),
      .o_cut_drop_valid      (cut_drop_valid),
      .o_cut_drop_ctx        (cut_drop_ctx),
      .o_cut_drop_record     (cut_drop_record),
      .o_cut_drop_count      (cut_drop_count),
      .o_append_drop_valid   (append_drop_valid),
      .o_append_drop_ctx     (append_drop_ctx),
      .o_append_drop_record  (append_drop_record),
      .o_sender_held         (sender_held),
      .o_ctx_stalled         (ctx_stalled),
      .i_give_up_valid       (i_give_up_valid),
      .i_give_up_ctx         (i_give_up_ctx),
      .i_give_up_strip       (i_give_up_strip),
      .o_restart_valid       (restart_valid),
      .o_restart_point       (o_restart_point),
      .o_discard_ready       (discard_ready),
      .i_deadline_class      (i_deadline_class),
      .i_head_wait           (head_wait),
      .i_head_ctx            (pixel.ctx),
      .i_head_strip          (pixel.strip),
      .i_suspended           (i_suspended),
      .i_suspended_strip     (i_suspended_strip),
      .i_run_start_valid     (i_run_start_valid),
      .i_run_start_ctx       (i_run_start_ctx),
      .o_tail_drop           (tail_drop),
      .o_tail_strip          (tail_strip),
      .o_tail_point          (o_redo_point),
      .o_tail_busy           (tail_busy),
      .o_wr_req_valid        (o_wr_req_valid),
      .i_wr_req_ready        (i_wr_req_ready),
      .o_wr_req              (o_wr_req),
      .o_wr_beat_valid       (o_wr_beat_valid),
      .i_wr_beat_ready       (i_wr_beat_ready),
      .o_wr_beat             (o_wr_beat),
      .i_wr_cpl_valid        (i_wr_cpl_valid),
      .i_wr_cpl              (i_wr_cpl),
      .i_buffer_free         (buffer_free),
      .i_ctx_pending         (o_ctx_pending)
  );

  // Pending contexts. Everything held in a cycle was held in the cycle before
  // or arrived at the port then, so the registered bit is never late.
  logic [NUM_CTX-1:0] port_arrival;
  logic [NUM_CTX-1:0] ctx_held;
  logic [NUM_CTX-1:0] ctx_pending_r;

  assign port_arrival = (i_pixel_valid && o_pixel_ready) ? NUM_CTX'(1) << i_pixel.ctx : '0;
  assign ctx_held     = input_held | tracker_held | fill_held | sender_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_pending_r <= '0;
    end else begin
      ctx_pending_r <= ctx_held | port_arrival;
    end
  end

  assign o_complete_valid = complete_valid && i_rst_n;
  assign o_ctx_pending = ctx_pending_r & {NUM_CTX{i_rst_n}};
  assign o_ctx_stalled = ctx_stalled & {NUM_CTX{i_rst_n}};

  // The warp releases a given-up strip once none of its beats is left here.
  // Like the pending bits, the register covers the beats taken in its cycle.
  logic [NUM_CTX-1:0] input_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_held_r <= '0;
    end else begin
      input_held_r <= input_held | port_arrival;
    end
  end

  assign o_restart_valid = restart_valid && i_rst_n;
  assign o_discard_ready = discard_ready & {NUM_CTX{i_rst_n}};
  assign o_redo_valid = tail_drop & {NUM_CTX{i_rst_n}};
  assign o_redo_strip = tail_strip;
  assign o_redo_busy = tail_busy & {NUM_CTX{i_rst_n}};
  assign o_input_held = input_held_r & {NUM_CTX{i_rst_n}};

`ifndef SYNTHESIS
  // Pending contexts against the state they are derived from
  a_pending_covers_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ctx_held & ~o_ctx_pending) == '0);

  a_pending_covers_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_complete_valid || o_ctx_pending[o_complete.ctx])
      && (!i_wr_cpl_valid || o_ctx_pending[i_wr_cpl.ctx])
      && (!o_wr_req_valid || o_ctx_pending[o_wr_req.ctx]));

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_pixel_ready && !o_wr_req_valid && !o_wr_beat_valid && !o_complete_valid
      && o_ctx_pending == '0 && o_ctx_stalled == '0 && !o_restart_valid);

  // Stalled contexts
  a_pending_covers_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ctx_stalled & ~o_ctx_pending) == '0);
`endif

endmodule
