// Warp pipeline, tile cache, strip writer and stream output of the core. The
// warp's pixel beats go to the stream when their job says so and the build has
// one, and to the strip writer otherwise, and the two share the warp unit's
// completion port. We also gate the warp unit's give-up towards the AXI engine.
module asw_core_warp_path
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_out_stream_pkg::channel_t;
  import asw_out_stream_pkg::lines_t;
  import asw_out_stream_pkg::stream_data_t;
#(
    parameter bit STREAM = 1'b0,
    localparam int STREAM_CHANNELS = asw_out_stream_pkg::STREAM_CHANNELS,
    localparam int WATCHDOG_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Segment port of the warp unit
    input  logic          i_start_valid,
    output logic          o_start_ready,
    input  seg_start_t    i_start,
    input  logic          i_preempt,
    input  logic          i_give_up,
    output logic          o_release_valid,
    output seg_release_t  o_release,
    output logic          o_complete_valid,
    output seg_complete_t o_complete,

    // Give-up of the warp unit's contexts at the AXI engine
    input  logic [NUM_CTX-1:0] i_give_up_ctx,
    output logic [NUM_CTX-1:0] o_axi_give_up,

    // Jobs and contexts
    input  warp_job_t [NUM_CTX-1:0] i_warp_job,
    input  ctx_cfg_t  [NUM_CTX-1:0] i_ctx_cfg,
    input  logic      [NUM_CTX-1:0] i_stop,
    input  logic      [NUM_CTX-1:0] i_output_eligible,
    output logic      [NUM_CTX-1:0] o_warp_ctx_busy,
    output logic      [NUM_CTX-1:0] o_out_ctx_pending,
    output logic      [NUM_CTX-1:0] o_out_ctx_stalled,
    output logic      [NUM_CTX-1:0] o_stream_ctx_busy,

    // Read streams 1 and 2
    output logic     [RS_VECTOR:RS_TEXEL] o_rd_req_valid,
    input  logic     [RS_VECTOR:RS_TEXEL] i_rd_req_ready,
    output mem_req_t [RS_VECTOR:RS_TEXEL] o_rd_req,
    input  logic     [RS_VECTOR:RS_TEXEL] i_rd_cpl_valid,
    input  rd_cpl_t  [RS_VECTOR:RS_TEXEL] i_rd_cpl,

    // Write stream 1
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output mem_req_t o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_cpl_valid,
    input  wr_cpl_t  i_wr_cpl,

    // Display stream
    output logic                               o_tvalid,
    input  logic                               i_tready,
    output stream_data_t                       o_tdata,
    output logic                               o_tuser,
    output logic                               o_tlast,
    output channel_t                           o_tdest,
    input  logic                               i_grant_valid,
    output logic                               o_grant_ready,
    input  channel_t                           i_grant_channel,
    output logic         [STREAM_CHANNELS-1:0] o_stream_grant,
    output logic                               o_hdr_valid,
    input  logic                               i_hdr_ready,
    output channel_t                           o_hdr_channel,
    output seg_index_t                         o_hdr_strip,
    output lines_t                             o_hdr_lines,
    output coord_t                             o_hdr_width,
    output logic                               o_hdr_error,
    input  logic         [     WATCHDOG_W-1:0] i_stream_watchdog,
    output logic                               o_stream_watchdog_event
);

  // Warp to tile cache and strip writer
  logic                          tc_invalidate_valid;
  ctx_t                          tc_invalidate_ctx;
  logic                          tc_req_valid;
  logic                          tc_req_ready;
  tc_req_t                       tc_req;
  logic          [TC_USER_W-1:0] tc_req_user;
  logic                          tc_rsp_valid;
  logic                          tc_rsp_ready;
  tc_texels_t                    tc_rsp_texels;
  logic          [TC_USER_W-1:0] tc_rsp_user;
  logic                          pix_valid;
  logic                          pix_ready;
  pixel_beat_t                   pix;
  logic                          pix_to_stream;
  logic                          strip_pix_ready;
  logic                          stream_pix_ready;
  logic                          strip_complete_valid;
  seg_complete_t                 strip_complete;
  logic                          stream_complete_valid;
  seg_complete_t                 stream_complete;
  logic          [  NUM_CTX-1:0] warp_discard_ready;
  logic          [  NUM_CTX-1:0] out_discard_ready;
  logic          [  NUM_CTX-1:0] warp_suspended;
  seg_index_t    [  NUM_CTX-1:0] warp_suspended_strip;
  logic          [  NUM_CTX-1:0] out_redo_valid;
  logic          [  NUM_CTX-1:0] out_redo_busy;
  seg_index_t    [  NUM_CTX-1:0] out_redo_strip;
  seg_index_t    [  NUM_CTX-1:0] out_redo_point;
  logic                          out_give_up_valid;
  ctx_t                          out_give_up_ctx;
  seg_index_t                    out_give_up_strip;
  logic                          out_restart_valid;
  seg_index_t                    out_restart_point;
  logic          [  NUM_CTX-1:0] out_input_held;

  // The give-up reaches the engine only while the warp unit and the strip writer
  // are ready for the discard, because the context's earlier strip may still wait
  // for its reads or its writes. A suspended strip whose tail the strip writer
  // drops has its reads and writes discarded in the same way.
  assign o_axi_give_up = (i_give_up_ctx & warp_discard_ready | out_redo_valid) & out_discard_ready;

  // Warp pipeline
  asw_warp u_warp (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start_valid        (i_start_valid),
      .o_start_ready        (o_start_ready),
      .i_start              (i_start),
      .i_preempt            (i_preempt),
      .i_give_up            (i_give_up),
      .o_release_valid      (o_release_valid),
      .o_release            (o_release),
      .i_warp_job           (i_warp_job),
      .i_ctx_cfg            (i_ctx_cfg),
      .i_stop               (i_stop),
      .o_tc_invalidate_valid(tc_invalidate_valid),
      .o_tc_invalidate_ctx  (tc_invalidate_ctx),
      .o_tc_req_valid       (tc_req_valid),
      .i_tc_req_ready       (tc_req_ready),
      .o_tc_req             (tc_req),
      .o_tc_req_user        (tc_req_user),
      .i_tc_rsp_valid       (tc_rsp_valid),
      .o_tc_rsp_ready       (tc_rsp_ready),
      .i_tc_rsp_texels      (tc_rsp_texels),
      .i_tc_rsp_user        (tc_rsp_user),
      .o_rd_req_valid       (o_rd_req_valid[RS_VECTOR]),
      .i_rd_req_ready       (i_rd_req_ready[RS_VECTOR]),
      .o_rd_req             (o_rd_req[RS_VECTOR]),
      .i_rd_cpl_valid       (i_rd_cpl_valid[RS_VECTOR]),
      .i_rd_cpl             (i_rd_cpl[RS_VECTOR]),
      .o_pix_valid          (pix_valid),
      .i_pix_ready          (pix_ready),
      .o_pix                (pix),
      .o_ctx_busy           (o_warp_ctx_busy),
      .o_discard_ready      (warp_discard_ready),
      .o_give_up_valid      (out_give_up_valid),
      .o_give_up_ctx        (out_give_up_ctx),
      .o_give_up_strip      (out_give_up_strip),
      .i_restart_valid      (out_restart_valid),
      .i_restart_point      (out_restart_point),
      .i_input_held         (out_input_held),
      .o_suspended          (warp_suspended),
      .o_suspended_strip    (warp_suspended_strip),
      .i_redo_valid         (out_redo_valid),
      .i_redo_busy          (out_redo_busy),
      .i_redo_strip         (out_redo_strip),
      .i_redo_point         (out_redo_point)
  );

  // Tile cache
  asw_tc u_tc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_invalidate_valid(tc_invalidate_valid),
      .i_invalidate_ctx  (tc_invalidate_ctx),
      .i_stop            (i_stop),
      .i_req_valid       (tc_req_valid),
      .o_req_ready       (tc_req_ready),
      .i_req             (tc_req),
      .i_req_user        (tc_req_user),
      .o_rsp_valid       (tc_rsp_valid),
      .i_rsp_ready       (tc_rsp_ready),
      .o_rsp_texels      (tc_rsp_texels),
      .o_rsp_user        (tc_rsp_user),
      .o_rd_req_valid    (o_rd_req_valid[RS_TEXEL]),
      .i_rd_req_ready    (i_rd_req_ready[RS_TEXEL]),
      .o_rd_req          (o_rd_req[RS_TEXEL]),
      .i_rd_cpl_valid    (i_rd_cpl_valid[RS_TEXEL]),
      .i_rd_cpl          (i_rd_cpl[RS_TEXEL])
  );

  // Strip writer
  logic [NUM_CTX-1:0] deadline_class;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) deadline_class[ctx] = i_ctx_cfg[ctx].deadline_class;
  end

  asw_out_strip u_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pixel_valid    (pix_valid && !pix_to_stream),
      .o_pixel_ready    (strip_pix_ready),
      .i_pixel          (pix),
      .i_wr_eligible    (i_output_eligible),
      .i_warp_job       (i_warp_job),
      .i_stop           (i_stop),
      .i_deadline_class (deadline_class),
      .o_wr_req_valid   (o_wr_req_valid),
      .i_wr_req_ready   (i_wr_req_ready),
      .o_wr_req         (o_wr_req),
      .o_wr_beat_valid  (o_wr_beat_valid),
      .i_wr_beat_ready  (i_wr_beat_ready),
      .o_wr_beat        (o_wr_beat),
      .i_wr_cpl_valid   (i_wr_cpl_valid),
      .i_wr_cpl         (i_wr_cpl),
      .o_complete_valid (strip_complete_valid),
      .o_complete       (strip_complete),
      .o_ctx_pending    (o_out_ctx_pending),
      .o_ctx_stalled    (o_out_ctx_stalled),
      .i_give_up_valid  (out_give_up_valid),
      .i_give_up_ctx    (out_give_up_ctx),
      .i_give_up_strip  (out_give_up_strip),
      .o_restart_valid  (out_restart_valid),
      .o_restart_point  (out_restart_point),
      .o_discard_ready  (out_discard_ready),
      .o_input_held     (out_input_held),
      .i_suspended      (warp_suspended),
      .i_suspended_strip(warp_suspended_strip),
      .i_run_start_valid(i_start_valid && o_start_ready),
      .i_run_start_ctx  (i_start.ctx),
      .o_redo_valid     (out_redo_valid),
      .o_redo_busy      (out_redo_busy),
      .o_redo_strip     (out_redo_strip),
      .o_redo_point     (out_redo_point)
  );

  // Beats and completions shared by the strip writer and the stream
  assign pix_to_stream = STREAM && i_warp_job[pix.ctx].to_stream;
  assign pix_ready = pix_to_stream ? stream_pix_ready : strip_pix_ready;
  assign o_complete_valid = strip_complete_valid || stream_complete_valid;
  assign o_complete = strip_complete_valid ? strip_complete : stream_complete;

  // Stream output
  if (STREAM) begin : g_stream
    asw_out_stream u_stream (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_grant_valid   (i_grant_valid),
        .o_grant_ready   (o_grant_ready),
        .i_grant_channel (i_grant_channel),
        .o_stream_grant  (o_stream_grant),
        .i_start_valid   (i_start_valid),
        .i_start_ready   (o_start_ready),
        .i_start         (i_start),
        .i_warp_job      (i_warp_job),
        .i_stop          (i_stop),
        .i_pixel_valid   (pix_valid && pix_to_stream),
        .o_pixel_ready   (stream_pix_ready),
        .i_pixel         (pix),
        .o_hdr_valid     (o_hdr_valid),
        .i_hdr_ready     (i_hdr_ready),
        .o_hdr_channel   (o_hdr_channel),
        .o_hdr_strip     (o_hdr_strip),
        .o_hdr_lines     (o_hdr_lines),
        .o_hdr_width     (o_hdr_width),
        .o_hdr_error     (o_hdr_error),
        .o_tvalid        (o_tvalid),
        .i_tready        (i_tready),
        .o_tdata         (o_tdata),
        .o_tuser         (o_tuser),
        .o_tlast         (o_tlast),
        .o_tdest         (o_tdest),
        .i_other_complete(strip_complete_valid),
        .o_complete_valid(stream_complete_valid),
        .o_complete      (stream_complete),
        .o_ctx_busy      (o_stream_ctx_busy),
        .i_watchdog      (i_stream_watchdog),
        .o_watchdog_event(o_stream_watchdog_event)
    );
  end else begin : g_no_stream
    logic unused_stream;
    assign unused_stream = ^{i_stream_watchdog, i_tready, i_grant_valid, i_grant_channel, i_hdr_ready};

    assign o_stream_grant = '0;
    assign stream_pix_ready = 1'b0;
    assign stream_complete_valid = 1'b0;
    assign stream_complete = '0;
    assign o_stream_ctx_busy = '0;
    assign o_stream_watchdog_event = 1'b0;
    assign o_tvalid = 1'b0;
    assign o_tdata = '0;
    assign o_tuser = 1'b0;
    assign o_tlast = 1'b0;
    assign o_tdest = '0;
    assign o_grant_ready = 1'b0;
    assign o_hdr_valid = 1'b0;
    assign o_hdr_channel = '0;
    assign o_hdr_strip = '0;
    assign o_hdr_lines = '0;
    assign o_hdr_width = '0;
    assign o_hdr_error = 1'b0;
  end

`ifndef SYNTHESIS
  // Completion merge
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(strip_complete_valid && stream_complete_valid));
`endif

endmodule
