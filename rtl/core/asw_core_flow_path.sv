// Pyramid builder, gradient unit and flow solver of the core, with their
// ports tied off in a build without the flow path.
module asw_core_flow_path
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter bit PYRAMID = 1'b1,
    parameter bit FLOW = 1'b1,
    localparam int PYRAMID_INDEX = int'(UNIT_PYR),
    localparam int FLOW_INDEX = int'(UNIT_FLOW)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Segment ports of the pyramid and flow units
    input  logic          [FLOW_INDEX:PYRAMID_INDEX] i_start_valid,
    output logic          [FLOW_INDEX:PYRAMID_INDEX] o_start_ready,
    input  seg_start_t    [FLOW_INDEX:PYRAMID_INDEX] i_start,
    input  logic          [FLOW_INDEX:PYRAMID_INDEX] i_preempt,
    input  logic          [FLOW_INDEX:PYRAMID_INDEX] i_give_up,
    output logic          [FLOW_INDEX:PYRAMID_INDEX] o_release_valid,
    output seg_release_t  [FLOW_INDEX:PYRAMID_INDEX] o_release,
    output logic          [FLOW_INDEX:PYRAMID_INDEX] o_complete_valid,
    output seg_complete_t [FLOW_INDEX:PYRAMID_INDEX] o_complete,

    // Jobs and contexts
    input  pyramid_job_t [NUM_CTX-1:0] i_pyramid_job,
    input  flow_job_t    [NUM_CTX-1:0] i_flow_job,
    input  ctx_cfg_t     [NUM_CTX-1:0] i_ctx_cfg,
    input  logic         [NUM_CTX-1:0] i_stop,
    input  logic         [NUM_CTX-1:0] i_flow_wr_eligible,
    output logic         [NUM_CTX-1:0] o_flow_ctx_busy,
    output logic         [NUM_CTX-1:0] o_flow_ctx_held,
    output logic         [NUM_CTX-1:0] o_flow_ctx_stalled,

    // Read streams 4 to 7
    output logic     [RS_FLOW_FIELD:RS_PYRAMID] o_rd_req_valid,
    input  logic     [RS_FLOW_FIELD:RS_PYRAMID] i_rd_req_ready,
    output mem_req_t [RS_FLOW_FIELD:RS_PYRAMID] o_rd_req,
    input  logic     [RS_FLOW_FIELD:RS_PYRAMID] i_rd_cpl_valid,
    input  rd_cpl_t  [RS_FLOW_FIELD:RS_PYRAMID] i_rd_cpl,

    // Write streams 3 and 4
    output logic     [WS_FLOW:WS_PYRAMID] o_wr_req_valid,
    input  logic     [WS_FLOW:WS_PYRAMID] i_wr_req_ready,
    output mem_req_t [WS_FLOW:WS_PYRAMID] o_wr_req,
    output logic     [WS_FLOW:WS_PYRAMID] o_wr_beat_valid,
    input  logic     [WS_FLOW:WS_PYRAMID] i_wr_beat_ready,
    output wr_beat_t [WS_FLOW:WS_PYRAMID] o_wr_beat,
    input  logic     [WS_FLOW:WS_PYRAMID] i_wr_cpl_valid,
    input  wr_cpl_t  [WS_FLOW:WS_PYRAMID] i_wr_cpl
);

  // Pyramid builder
  if (PYRAMID) begin : g_pyramid
    asw_pyr u_pyr (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_start_valid   (i_start_valid[PYRAMID_INDEX]),
        .o_start_ready   (o_start_ready[PYRAMID_INDEX]),
        .i_start         (i_start[PYRAMID_INDEX]),
        .i_preempt       (i_preempt[PYRAMID_INDEX]),
        .i_give_up       (i_give_up[PYRAMID_INDEX]),
        .o_release_valid (o_release_valid[PYRAMID_INDEX]),
        .o_release       (o_release[PYRAMID_INDEX]),
        .o_complete_valid(o_complete_valid[PYRAMID_INDEX]),
        .o_complete      (o_complete[PYRAMID_INDEX]),
        .i_pyramid_job   (i_pyramid_job),
        .i_stop          (i_stop),
        .o_rd_req_valid  (o_rd_req_valid[RS_PYRAMID]),
        .i_rd_req_ready  (i_rd_req_ready[RS_PYRAMID]),
        .o_rd_req        (o_rd_req[RS_PYRAMID]),
        .i_rd_cpl_valid  (i_rd_cpl_valid[RS_PYRAMID]),
        .i_rd_cpl        (i_rd_cpl[RS_PYRAMID]),
        .o_wr_req_valid  (o_wr_req_valid[WS_PYRAMID]),
        .i_wr_req_ready  (i_wr_req_ready[WS_PYRAMID]),
        .o_wr_req        (o_wr_req[WS_PYRAMID]),
        .o_wr_beat_valid (o_wr_beat_valid[WS_PYRAMID]),
        .i_wr_beat_ready (i_wr_beat_ready[WS_PYRAMID]),
        .o_wr_beat       (o_wr_beat[WS_PYRAMID]),
        .i_wr_cpl_valid  (i_wr_cpl_valid[WS_PYRAMID]),
        .i_wr_cpl        (i_wr_cpl[WS_PYRAMID])
    );
  end else begin : g_no_pyramid
    assign o_start_ready[PYRAMID_INDEX] = 1'b0;
    assign o_release_valid[PYRAMID_INDEX] = 1'b0;
    assign o_release[PYRAMID_INDEX] = '0;
    assign o_complete_valid[PYRAMID_INDEX] = 1'b0;
    assign o_complete[PYRAMID_INDEX] = '0;
    assign o_rd_req_valid[RS_PYRAMID] = 1'b0;
    assign o_rd_req[RS_PYRAMID] = '0;
    assign o_wr_req_valid[WS_PYRAMID] = 1'b0;
    assign o_wr_req[WS_PYRAMID] = '0;
    assign o_wr_beat_valid[WS_PYRAMID] = 1'b0;
    assign o_wr_beat[WS_PYRAMID] = '0;

    logic unused_pyramid;
    assign unused_pyramid = ^{i_pyramid_job,
                              i_start_valid[PYRAMID_INDEX],
                              i_start[PYRAMID_INDEX],
                              i_preempt[PYRAMID_INDEX],
                              i_give_up[PYRAMID_INDEX],
                              i_rd_req_ready[RS_PYRAMID],
                              i_rd_cpl_valid[RS_PYRAMID],
                              i_rd_cpl[RS_PYRAMID],
                              i_wr_req_ready[WS_PYRAMID],
                              i_wr_beat_ready[WS_PYRAMID],
                              i_wr_cpl_valid[WS_PYRAMID],
                              i_wr_cpl[WS_PYRAMID]};
  end

  // Gradient unit and flow solver
  if (FLOW) begin : g_flow
    logic                                     grad_cmd_valid;
    logic                                     grad_cmd_ready;
    asw_flow_pkg::grad_cmd_t                  grad_cmd;
    logic                                     grad_result_valid;
    logic                                     grad_result_ready;
    asw_flow_pkg::grad_result_t               grad_result;
    logic                                     grad_idle;
    logic                       [NUM_CTX-1:0] grad_stop;

    asw_flow u_flow (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_start_valid      (i_start_valid[FLOW_INDEX]),
        .o_start_ready      (o_start_ready[FLOW_INDEX]),
        .i_start            (i_start[FLOW_INDEX]),
        .i_preempt          (i_preempt[FLOW_INDEX]),
        .i_give_up          (i_give_up[FLOW_INDEX]),
        .o_release_valid    (o_release_valid[FLOW_INDEX]),
        .o_release          (o_release[FLOW_INDEX]),
        .o_complete_valid   (o_complete_valid[FLOW_INDEX]),
        .o_complete         (o_complete[FLOW_INDEX]),
        .i_flow_job         (i_flow_job),
        .i_ctx_cfg          (i_ctx_cfg),
        .i_stop             (i_stop),
        .o_grad_cmd_valid   (grad_cmd_valid),
        .i_grad_cmd_ready   (grad_cmd_ready),
        .o_grad_cmd         (grad_cmd),
        .i_grad_result_valid(grad_result_valid),
        .o_grad_result_ready(grad_result_ready),
        .i_grad_result      (grad_result),
        .i_grad_idle        (grad_idle),
        .o_rd_req_valid     (o_rd_req_valid[RS_FLOW_FIELD]),
        .i_rd_req_ready     (i_rd_req_ready[RS_FLOW_FIELD]),
        .o_rd_req           (o_rd_req[RS_FLOW_FIELD]),
        .i_rd_cpl_valid     (i_rd_cpl_valid[RS_FLOW_FIELD]),
        .i_rd_cpl           (i_rd_cpl[RS_FLOW_FIELD]),
        .o_wr_req_valid     (o_wr_req_valid[WS_FLOW]),
        .i_wr_req_ready     (i_wr_req_ready[WS_FLOW]),
        .o_wr_req           (o_wr_req[WS_FLOW]),
        .o_wr_beat_valid    (o_wr_beat_valid[WS_FLOW]),
        .i_wr_beat_ready    (i_wr_beat_ready[WS_FLOW]),
        .o_wr_beat          (o_wr_beat[WS_FLOW]),
        .i_wr_cpl_valid     (i_wr_cpl_valid[WS_FLOW]),
        .i_wr_cpl           (i_wr_cpl[WS_FLOW]),
        .i_wr_eligible      (i_flow_wr_eligible),
        .o_ctx_busy         (o_flow_ctx_busy),
        .o_ctx_held         (o_flow_ctx_held),
        .o_ctx_stalled      (o_flow_ctx_stalled),
        .o_grad_stop        (grad_stop)
    );

    asw_grad u_grad (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_cmd_valid         (grad_cmd_valid),
        .o_cmd_ready         (grad_cmd_ready),
        .i_cmd               (grad_cmd),
        .o_result_valid      (grad_result_valid),
        .i_result_ready      (grad_result_ready),
        .o_result            (grad_result),
        .i_stop              (grad_stop),
        .o_idle              (grad_idle),
        .o_irow_rd_req_valid (o_rd_req_valid[RS_FLOW_I]),
        .i_irow_rd_req_ready (i_rd_req_ready[RS_FLOW_I]),
        .o_irow_rd_req       (o_rd_req[RS_FLOW_I]),
        .i_irow_rd_cpl_valid (i_rd_cpl_valid[RS_FLOW_I]),
        .i_irow_rd_cpl       (i_rd_cpl[RS_FLOW_I]),
        .o_jtile_rd_req_valid(o_rd_req_valid[RS_FLOW_J]),
        .i_jtile_rd_req_ready(i_rd_req_ready[RS_FLOW_J]),
        .o_jtile_rd_req      (o_rd_req[RS_FLOW_J]),
        .i_jtile_rd_cpl_valid(i_rd_cpl_valid[RS_FLOW_J]),
        .i_jtile_rd_cpl      (i_rd_cpl[RS_FLOW_J])
    );
  end else begin : g_no_flow
    assign o_start_ready[FLOW_INDEX] = 1'b0;
    assign o_release_valid[FLOW_INDEX] = 1'b0;
    assign o_release[FLOW_INDEX] = '0;
    assign o_complete_valid[FLOW_INDEX] = 1'b0;
    assign o_complete[FLOW_INDEX] = '0;
    assign o_rd_req_valid[RS_FLOW_FIELD:RS_FLOW_I] = '0;
    assign o_rd_req[RS_FLOW_FIELD:RS_FLOW_I] = '0;
    assign o_wr_req_valid[WS_FLOW] = 1'b0;
    assign o_wr_req[WS_FLOW] = '0;
    assign o_wr_beat_valid[WS_FLOW] = 1'b0;
    assign o_wr_beat[WS_FLOW] = '0;
    assign o_flow_ctx_busy = '0;
    assign o_flow_ctx_held = '0;
    assign o_flow_ctx_stalled = '0;

    logic unused_flow;
    assign unused_flow = ^{i_clk,
                           i_rst_n,
                           i_ctx_cfg,
                           i_stop,
                           i_flow_wr_eligible,
                           i_flow_job,
                           i_start_valid[FLOW_INDEX],
                           i_start[FLOW_INDEX],
                           i_preempt[FLOW_INDEX],
                           i_give_up[FLOW_INDEX],
                           i_rd_req_ready[RS_FLOW_FIELD:RS_FLOW_I],
                           i_rd_cpl_valid[RS_FLOW_FIELD:RS_FLOW_I],
                           i_rd_cpl[RS_FLOW_FIELD:RS_FLOW_I],
                           i_wr_req_ready[WS_FLOW],
                           i_wr_beat_ready[WS_FLOW],
                           i_wr_cpl_valid[WS_FLOW],
                           i_wr_cpl[WS_FLOW]};
  end


endmodule
