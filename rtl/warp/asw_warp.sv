// Warp pipeline, four output pixels a clock. The walk, homography, projection
// and vector prep advance together up to the tag stage of the vector cache. A
// deep FIFO behind the tag stage hides vector misses, and the interpolation and
// sample stages advance together up to the tile cache request FIFO. The texel
// filter sits behind the tile cache and stalls only on the pixel port.
module asw_warp
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Segment port
    input  logic                         i_start_valid,
    output logic                         o_start_ready,
    input  seg_start_t                   i_start,
    input  logic                         i_preempt,
    input  logic                         i_give_up,
    output logic                         o_release_valid,
    output seg_release_t                 o_release,
    output logic         [  NUM_CTX-1:0] o_ctx_busy,
    output logic         [  NUM_CTX-1:0] o_discard_ready,
    // Jobs and contexts
    input  warp_job_t    [  NUM_CTX-1:0] i_warp_job,
    input  ctx_cfg_t     [  NUM_CTX-1:0] i_ctx_cfg,
    input  logic         [  NUM_CTX-1:0] i_stop,
    // Tile cache
    output logic                         o_tc_invalidate_valid,
    output ctx_t                         o_tc_invalidate_ctx,
    output logic                         o_tc_req_valid,
    input  logic                         i_tc_req_ready,
    output tc_req_t                      o_tc_req,
    output logic         [TC_USER_W-1:0] o_tc_req_user,
    input  logic                         i_tc_rsp_valid,
    output logic                         o_tc_rsp_ready,
    input  tc_texels_t                   i_tc_rsp_texels,
    input  logic         [TC_USER_W-1:0] i_tc_rsp_user,
    // Vector field reads, stream 2
    output logic                         o_rd_req_valid,
    input  logic                         i_rd_req_ready,
    output mem_req_t                     o_rd_req,
    input  logic                         i_rd_cpl_valid,
    input  rd_cpl_t                      i_rd_cpl,
    // Pixels
    output logic                         o_pix_valid,
    input  logic                         i_pix_ready,
    output pixel_beat_t                  o_pix,
    // Give-up sideband with the strip writer
    output logic                         o_give_up_valid,
    output ctx_t                         o_give_up_ctx,
    output seg_index_t                   o_give_up_strip,
    input  logic                         i_restart_valid,
    input  seg_index_t                   i_restart_point,
    input  logic         [  NUM_CTX-1:0] i_input_held,
    output logic         [  NUM_CTX-1:0] o_suspended,
    output seg_index_t   [  NUM_CTX-1:0] o_suspended_strip,
    input  logic         [  NUM_CTX-1:0] i_redo_valid,
    input  logic         [  NUM_CTX-1:0] i_redo_busy,
    input  seg_index_t   [  NUM_CTX-1:0] i_redo_strip,
    input  seg_index_t   [  NUM_CTX-1:0] i_redo_point
);

  // Control
  slot_info_t  [     NUM_SLOTS-1:0] slot_info;
  h_coeff_t    [      H_COEFFS-1:0] coeff;
  logic                             setup_start;
  logic        [   BLOCK_COL_W-1:0] setup_block;
  coord_t                           setup_top;
  logic        [ROW_IN_STRIP_W-1:0] setup_row;
  logic                             setup_done;
  logic                             run_start;
  run_t                             run;
  logic                             stop_run;
  logic                             run_end;
  logic                             run_give_up;
  seg_status_e                      run_status;
  seg_index_t                       run_point;
  logic                             issue;
  logic                             retire;
  slot_t                            retire_slot;
  logic                             invalidate_valid;
  ctx_t                             invalidate_ctx;

  asw_warp_ctrl u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start_valid     (i_start_valid),
      .o_start_ready     (o_start_ready),
      .i_start           (i_start),
      .i_give_up         (i_give_up),
      .o_release_valid   (o_release_valid),
      .o_release         (o_release),
      .i_warp_job        (i_warp_job),
      .i_ctx_cfg         (i_ctx_cfg),
      .i_stop            (i_stop),
      .o_invalidate_valid(invalidate_valid),
      .o_invalidate_ctx  (invalidate_ctx),
      .o_slot_info       (slot_info),
      .o_coeff           (coeff),
      .o_setup_start     (setup_start),
      .o_setup_block     (setup_block),
      .o_setup_top       (setup_top),
      .o_setup_row       (setup_row),
      .i_setup_done      (setup_done),
      .o_run_start       (run_start),
      .o_run             (run),
      .o_stop_run        (stop_run),
      .i_run_end         (run_end),
      .i_run_give_up     (run_give_up),
      .i_run_status      (run_status),
      .i_run_point       (run_point),
      .i_issue           (issue),
      .i_retire          (retire),
      .i_retire_slot     (retire_slot),
      .o_ctx_busy        (o_ctx_busy),
      .o_discard_ready   (o_discard_ready),
      .o_give_up_valid   (o_give_up_valid),
      .o_give_up_ctx     (o_give_up_ctx),
      .o_give_up_strip   (o_give_up_strip),
      .i_restart_valid   (i_restart_valid),
      .i_restart_point   (i_restart_point),
      .i_input_held      (i_input_held),
      .o_suspended       (o_suspended),
      .o_suspended_strip (o_suspended_strip),
      .i_redo_valid      (i_redo_valid),
      .i_redo_busy       (i_redo_busy),
      .i_redo_strip      (i_redo_strip),
      .i_redo_point      (i_redo_point)
  );

  assign o_tc_invalidate_valid = invalidate_valid;
  assign o_tc_invalidate_ctx   = invalidate_ctx;

  // Walk, homography, projection and vector prep
  logic                   advance_a;
  logic                   step_row;
  logic                   step_block;
  logic                   walk_valid;
  beat_meta_t             walk_meta;
  logic                   dot_valid;
  beat_meta_t             dot_meta;
  dot_t       [LANES-1:0] dot_x;
  dot_t       [LANES-1:0] dot_y;
  dot_t       [LANES-1:0] dot_d;
  logic                   project_valid;
  beat_meta_t             project_meta;
  pos_t       [LANES-1:0] project_px;
  pos_t       [LANES-1:0] project_py;
  logic                   prep_valid;
  vec_beat_t              prep_beat;

  asw_warp_walk u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run_start  (run_start),
      .i_run        (run),
      .i_advance    (advance_a),
      .i_preempt    (i_preempt),
      .i_give_up    (i_give_up),
      .i_stop_run   (stop_run),
      .o_issue      (issue),
      .o_step_row   (step_row),
      .o_step_block (step_block),
      .o_run_end    (run_end),
      .o_run_give_up(run_give_up),
      .o_run_status (run_status),
      .o_run_point  (run_point),
      .o_valid      (walk_valid),
      .o_meta       (walk_meta)
  );

  asw_warp_homography u_homography (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_coeff      (coeff),
      .i_setup_start(setup_start),
      .i_setup_block(setup_block),
      .i_setup_top  (setup_top),
      .i_setup_row  (setup_row),
      .o_setup_done (setup_done),
      .i_advance    (advance_a),
      .i_issue      (issue),
      .i_step_row   (step_row),
      .i_step_block (step_block),
      .i_valid      (walk_valid),
      .i_meta       (walk_meta),
      .o_valid      (dot_valid),
      .o_meta       (dot_meta),
      .o_x          (dot_x),
      .o_y          (dot_y),
      .o_d          (dot_d)
  );

  asw_warp_project u_project (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(advance_a),
      .i_valid  (dot_valid),
      .i_meta   (dot_meta),
      .i_x      (dot_x),
      .i_y      (dot_y),
      .i_d      (dot_d),
      .o_valid  (project_valid),
      .o_meta   (project_meta),
      .o_px     (project_px),
      .o_py     (project_py)
  );

  asw_warp_vec_prep u_vec_prep (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_advance  (advance_a),
      .i_slot_info(slot_info),
      .i_valid    (project_valid),
      .i_meta     (project_meta),
      .i_px       (project_px),
      .i_py       (project_py),
      .o_valid    (prep_valid),
      .o_beat     (prep_beat)
  );

  // Vector cache tag stage
  logic                                               pass_valid;
  logic                                               pass_ready;
  vec_pass_t                                          pass;
  logic                                               release_valid;
  logic      [     GROUPS-1:0][      1:0]             release_used;
  logic      [     GROUPS-1:0][      1:0][LINE_W-1:0] release_line;
  logic      [     GROUPS-1:0][LINES-1:0]             line_busy;
  logic      [     GROUPS-1:0][LINES-1:0]             line_bad;
  logic                                               fill_valid;
  logic      [    GROUP_W-1:0]                        fill_group;
  logic      [BANK_ADDR_W-1:0]                        fill_address;
  beat_t                                              fill_data;

  asw_warp_vec_tag u_vec_tag (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_info       (slot_info),
      .i_beat_valid      (prep_valid),
      .o_beat_ready      (advance_a),
      .i_beat            (prep_beat),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (pass_ready),
      .o_pass            (pass),
      .i_release_valid   (release_valid),
      .i_release_used    (release_used),
      .i_release_line    (release_line),
      .o_line_busy       (line_busy),
      .o_line_bad        (line_bad),
      .o_fill_valid      (fill_valid),
      .o_fill_group      (fill_group),
      .o_fill_address    (fill_address),
      .o_fill_data       (fill_data),
      .i_invalidate_valid(invalidate_valid),
      .i_invalidate_ctx  (invalidate_ctx),
      .o_rd_req_valid    (o_rd_req_valid),
      .i_rd_req_ready    (i_rd_req_ready),
      .o_rd_req          (o_rd_req),
      .i_rd_cpl_valid    (i_rd_cpl_valid),
      .i_rd_cpl          (i_rd_cpl)
  );

  // Vector interpolation and sample positions
  logic                   advance_c;
  logic                   vector_valid;
  beat_meta_t             vector_meta;
  pos_t       [LANES-1:0] vector_px;
  pos_t       [LANES-1:0] vector_py;
  shift_t     [LANES-1:0] vector_vx;
  shift_t     [LANES-1:0] vector_vy;

  asw_warp_vec_data u_vec_data (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_advance      (advance_c),
      .i_pass_valid   (pass_valid),
      .o_pass_ready   (pass_ready),
      .i_pass         (pass),
      .i_line_busy    (line_busy),
      .i_line_bad     (line_bad),
      .o_release_valid(release_valid),
      .o_release_used (release_used),
      .o_release_line (release_line),
      .i_fill_valid   (fill_valid),
      .i_fill_group   (fill_group),
      .i_fill_address (fill_address),
      .i_fill_data    (fill_data),
      .o_valid        (vector_valid),
      .o_meta         (vector_meta),
      .o_px           (vector_px),
      .o_py           (vector_py),
      .o_vx           (vector_vx),
      .o_vy           (vector_vy)
  );

  asw_warp_sample u_sample (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slot_info   (slot_info),
      .o_advance     (advance_c),
      .i_valid       (vector_valid),
      .i_meta        (vector_meta),
      .i_px          (vector_px),
      .i_py          (vector_py),
      .i_vx          (vector_vx),
      .i_vy          (vector_vy),
      .o_tc_req_valid(o_tc_req_valid),
      .i_tc_req_ready(i_tc_req_ready),
      .o_tc_req      (o_tc_req),
      .o_tc_req_user (o_tc_req_user)
  );

  // Texel filter and pixel port
  asw_warp_filter u_filter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot_info    (slot_info),
      .i_tc_rsp_valid (i_tc_rsp_valid),
      .o_tc_rsp_ready (o_tc_rsp_ready),
      .i_tc_rsp_texels(i_tc_rsp_texels),
      .i_tc_rsp_user  (i_tc_rsp_user),
      .o_pix_valid    (o_pix_valid),
      .i_pix_ready    (i_pix_ready),
      .o_pix          (o_pix),
      .o_retire       (retire),
      .o_retire_slot  (retire_slot)
  );

`ifndef SYNTHESIS
  // Checks
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n ##1 !i_rst_n |-> !o_pix_valid && !o_tc_req_valid && !o_rd_req_valid
      && !o_release_valid && !o_tc_invalidate_valid && !o_start_ready && !o_tc_rsp_ready
      && o_ctx_busy == '0 && o_discard_ready == '0 && !o_give_up_valid);

  a_request_ctx_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tc_req_valid |-> o_tc_req.ctx == slot_info[o_tc_req_user[$bits(
      tc_user_t
  )-1]].ctx);
`endif

endmodule
