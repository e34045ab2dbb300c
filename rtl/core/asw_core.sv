// Anandpur-ASW core: both variants are built from this module.
//
// The command processor and register block feed jobs to the scheduler, which
// starts segments on the units. Every unit reaches memory through the AXI
// engine. Units that this build does not carry have their ports tied off
// (in asw_core_flow_path and asw_core_warp_path) and their job types are
// refused by the command processor.
module asw_core
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int VARIANT = VARIANT_FLOW
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    // AXI4 manager
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [    ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [    ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,

    input  logic [TIME_W-1:0] i_time,
    output logic              o_irq,

    // Display stream (ASW_MV)
    output logic         o_tvalid,
    input  logic         i_tready,
    output logic [127:0] o_tdata,
    output logic         o_tuser,
    output logic         o_tlast,
    output logic [  1:0] o_tdest,
    input  logic         i_grant_valid,
    output logic         o_grant_ready,
    input  logic [  1:0] i_grant_channel,
    output logic         o_hdr_valid,
    input  logic         i_hdr_ready,
    output logic [  1:0] o_hdr_channel,
    output logic [ 15:0] o_hdr_strip,
    output logic [  4:0] o_hdr_lines,
    output logic [ 11:0] o_hdr_width,
    output logic         o_hdr_error
);

  // Units carried by this build
  localparam bit HAS_FLOW_PATH = VARIANT == VARIANT_FLOW;
  localparam bit HAS_PYRAMID = 1'b1;
  localparam bit HAS_FLOW = 1'b1;
  localparam bit HAS_SCATTER = 1'b1;
  localparam bit HAS_DEPTH = 1'b1;
  localparam logic [NUM_UNITS-1:0] UNITS_PRESENT =
      (NUM_UNITS'(1) << UNIT_WARP) |
      (NUM_UNITS'(HAS_PYRAMID && HAS_FLOW_PATH) << UNIT_PYR) |
      (NUM_UNITS'(HAS_FLOW && HAS_FLOW_PATH) << UNIT_FLOW) |
      (NUM_UNITS'(HAS_SCATTER) << UNIT_SCAT) |
      (NUM_UNITS'(HAS_DEPTH) << UNIT_DEP);
  localparam bit HAS_STREAM = VARIANT == VARIANT_MV;
  localparam int STREAM_CHANNELS = 4;

  // Memory ports
  logic          [  NUM_RD_PORTS-1:0]                   rd_req_valid;
  logic          [  NUM_RD_PORTS-1:0]                   rd_req_ready;
  mem_req_t      [  NUM_RD_PORTS-1:0]                   rd_req;
  logic          [  NUM_RD_PORTS-1:0]                   rd_cpl_valid;
  rd_cpl_t       [  NUM_RD_PORTS-1:0]                   rd_cpl;
  logic          [NUM_WR_STREAMS-1:0]                   wr_req_valid;
  logic          [NUM_WR_STREAMS-1:0]                   wr_req_ready;
  mem_req_t      [NUM_WR_STREAMS-1:0]                   wr_req;
  logic          [NUM_WR_STREAMS-1:0]                   wr_beat_valid;
  logic          [NUM_WR_STREAMS-1:0]                   wr_beat_ready;
  wr_beat_t      [NUM_WR_STREAMS-1:0]                   wr_beat;
  logic          [NUM_WR_STREAMS-1:0]                   wr_cpl_valid;
  wr_cpl_t       [NUM_WR_STREAMS-1:0]                   wr_cpl;

  // Context state
  ctx_cfg_t      [       NUM_CTX-1:0]                   ctx_cfg;
  logic          [       NUM_CTX-1:0]                   ctx_stop;
  logic          [       NUM_CTX-1:0]                   ctx_idle;
  logic          [       NUM_CTX-1:0]                   rd_eligible;
  logic          [       NUM_CTX-1:0]                   wr_eligible;
  logic          [       NUM_CTX-1:0]                   cfg_load;
  logic          [     NUM_UNITS-1:0][     NUM_CTX-1:0] boost;
  logic          [     NUM_UNITS-1:0][     NUM_CTX-1:0] unit_pending;
  logic          [     NUM_UNITS-1:0][     NUM_CTX-1:0] give_up;
  logic          [     NUM_UNITS-1:0][     NUM_CTX-1:0] unit_waiting;
  logic          [     NUM_UNITS-1:0][     NUM_CTX-1:0] unit_issued;
  logic          [       NUM_CTX-1:0]                   ctx_blocked;
  logic          [       NUM_CTX-1:0][BYTE_COUNT_W-1:0] flow_bytes;
  logic          [       NUM_CTX-1:0]                   output_eligible;
  logic          [       NUM_CTX-1:0]                   flow_eligible;
  logic          [       NUM_CTX-1:0]                   unit_busy;
  logic          [       NUM_CTX-1:0]                   flow_ctx_busy;
  logic          [       NUM_CTX-1:0]                   flow_ctx_held;
  logic          [       NUM_CTX-1:0]                   flow_ctx_stalled;
  logic          [       NUM_CTX-1:0]                   scat_ctx_pending;
  logic          [       NUM_CTX-1:0]                   dep_ctx_pending;
  logic          [     NUM_UNITS-1:0][     NUM_CTX-1:0] ctx_draining;
  logic          [       NUM_CTX-1:0][BYTE_COUNT_W-1:0] ctx_bytes;
  logic                                                 fault_valid;
  fault_t                                               fault;
  logic                                                 protocol_error;
  logic          [               5:0]                   be_read_cap;
  logic          [               4:0]                   be_write_cap;
  logic          [              23:0]                   drr_quantum;
  logic          [              23:0]                   flow_quantum;
  logic          [              31:0]                   stream_watchdog;

  // Jobs and the scatter's parallax counts
  job_info_t     [     NUM_UNITS-1:0][     NUM_CTX-1:0] job_info;
  warp_job_t     [       NUM_CTX-1:0]                   warp_job;
  scatter_job_t  [       NUM_CTX-1:0]                   scatter_job;
  pyramid_job_t  [       NUM_CTX-1:0]                   pyramid_job;
  flow_job_t     [       NUM_CTX-1:0]                   flow_job;
  depth_job_t    [       NUM_CTX-1:0]                   depth_job;
  logic                                                 job_done_valid;
  job_done_t                                            job_done;
  logic                                                 miss_valid;
  ctx_t                                                 miss_ctx;
  logic                                                 count_valid;
  ctx_t                                                 count_ctx;
  logic          [              31:0]                   count_saturated;
  logic          [              31:0]                   count_near;

  // Segment ports
  logic          [     NUM_UNITS-1:0]                   start_valid;
  logic          [     NUM_UNITS-1:0]                   start_ready;
  seg_start_t    [     NUM_UNITS-1:0]                   start;
  logic          [     NUM_UNITS-1:0]                   preempt;
  logic          [     NUM_UNITS-1:0]                   sched_give_up;
  logic          [     NUM_UNITS-1:0][     NUM_CTX-1:0] sched_give_up_ctx;
  logic          [     NUM_UNITS-1:0]                   release_valid;
  seg_release_t  [     NUM_UNITS-1:0]                   release_info;
  logic          [     NUM_UNITS-1:0]                   complete_valid;
  seg_complete_t [     NUM_UNITS-1:0]                   complete;

  // Warp path
  logic          [       NUM_CTX-1:0]                   warp_ctx_busy;
  logic          [       NUM_CTX-1:0]                   out_ctx_pending;
  logic          [       NUM_CTX-1:0]                   out_ctx_stalled;
  logic          [       NUM_CTX-1:0]                   stream_ctx_busy;
  logic          [       NUM_CTX-1:0]                   warp_axi_give_up;
  logic                                                 stream_watchdog_event;

  // Registers and command processor
  asw_cmd #(
      .VARIANT       (VARIANT),
      .UNITS_PRESENT (UNITS_PRESENT),
      .STREAM_PRESENT(HAS_STREAM)
  ) u_cmd (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_psel                 (i_psel),
      .i_penable              (i_penable),
      .i_pwrite               (i_pwrite),
      .i_paddr                (i_paddr),
      .i_pwdata               (i_pwdata),
      .i_pstrb                (i_pstrb),
      .i_pprot                (i_pprot),
      .o_prdata               (o_prdata),
      .o_pready               (o_pready),
      .o_pslverr              (o_pslverr),
      .o_irq                  (o_irq),
      .o_rd_req_valid         (rd_req_valid[RS_CMD]),
      .i_rd_req_ready         (rd_req_ready[RS_CMD]),
      .o_rd_req               (rd_req[RS_CMD]),
      .i_rd_cpl_valid         (rd_cpl_valid[RS_CMD]),
      .i_rd_cpl               (rd_cpl[RS_CMD]),
      .o_wr_req_valid         (wr_req_valid[WS_CMD]),
      .i_wr_req_ready         (wr_req_ready[WS_CMD]),
      .o_wr_req               (wr_req[WS_CMD]),
      .o_wr_beat_valid        (wr_beat_valid[WS_CMD]),
      .i_wr_beat_ready        (wr_beat_ready[WS_CMD]),
      .o_wr_beat              (wr_beat[WS_CMD]),
      .i_wr_cpl_valid         (wr_cpl_valid[WS_CMD]),
      .i_wr_cpl               (wr_cpl[WS_CMD]),
      .i_rd_eligible          (rd_eligible),
      .i_wr_eligible          (wr_eligible),
      .i_fault_valid          (fault_valid),
      .i_fault                (fault),
      .i_ctx_idle             (ctx_idle),
      .i_protocol_error       (protocol_error),
      .o_ctx_cfg              (ctx_cfg),
      .o_stop                 (ctx_stop),
      .o_be_read_cap          (be_read_cap),
      .o_be_write_cap         (be_write_cap),
      .o_drr_quantum          (drr_quantum),
      .o_flow_quantum         (flow_quantum),
      .o_stream_watchdog      (stream_watchdog),
      .i_cfg_load             (cfg_load),
      .o_job_info             (job_info),
      .o_warp_job             (warp_job),
      .o_scatter_job          (scatter_job),
      .o_pyramid_job          (pyramid_job),
      .o_flow_job             (flow_job),
      .o_depth_job            (depth_job),
      .i_job_done_valid       (job_done_valid),
      .i_job_done             (job_done),
      .i_unit_busy            (unit_busy | warp_ctx_busy | flow_ctx_busy | stream_ctx_busy),
      .i_miss_valid           (miss_valid),
      .i_miss_ctx             (miss_ctx),
      .i_count_valid          (count_valid),
      .i_count_ctx            (count_ctx),
      .i_count_saturated      (count_saturated),
      .i_count_near           (count_near),
      .i_stream_watchdog_event(stream_watchdog_event)
  );

  // Memory interface, with the give-ups of the warp unit and the scatter gated by
  // the units, because a segment released as the give-up rose must lose nothing
  logic [NUM_CTX-1:0] scat_discard_ready;

  always_comb begin
    give_up = sched_give_up_ctx;
    give_up[UNIT_WARP] = warp_axi_give_up;
    give_up[UNIT_SCAT] = sched_give_up_ctx[UNIT_SCAT] & scat_discard_ready;
  end

  asw_axi_engine u_axi (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_req_valid   (rd_req_valid),
      .o_rd_req_ready   (rd_req_ready),
      .i_rd_req         (rd_req),
      .o_rd_cpl_valid   (rd_cpl_valid),
      .o_rd_cpl         (rd_cpl),
      .i_wr_req_valid   (wr_req_valid),
      .o_wr_req_ready   (wr_req_ready),
      .i_wr_req         (wr_req),
      .i_wr_beat_valid  (wr_beat_valid),
      .o_wr_beat_ready  (wr_beat_ready),
      .i_wr_beat        (wr_beat),
      .o_wr_cpl_valid   (wr_cpl_valid),
      .o_wr_cpl         (wr_cpl),
      .i_ctx_cfg        (ctx_cfg),
      .i_be_read_cap    (be_read_cap),
      .i_be_write_cap   (be_write_cap),
      .i_drr_quantum    (drr_quantum),
      .i_boost          (boost),
      .i_stop           (ctx_stop),
      .i_give_up        (give_up),
      .o_rd_eligible    (rd_eligible),
      .o_wr_eligible    (wr_eligible),
      .o_output_eligible(output_eligible),
      .o_flow_eligible  (flow_eligible),
      .o_ctx_idle       (ctx_idle),
      .o_unit_pending   (unit_pending),
      .o_unit_waiting   (unit_waiting),
      .o_unit_issued    (unit_issued),
      .o_ctx_blocked    (ctx_blocked),
      .o_fault_valid    (fault_valid),
      .o_fault          (fault),
      .o_protocol_error (protocol_error),
      .o_ctx_bytes      (ctx_bytes),
      .o_flow_bytes     (flow_bytes),
      .o_awvalid        (o_awvalid),
      .i_awready        (i_awready),
      .o_awid           (o_awid),
      .o_awaddr         (o_awaddr),
      .o_awlen          (o_awlen),
      .o_awsize         (o_awsize),
      .o_awburst        (o_awburst),
      .o_awcache        (o_awcache),
      .o_awprot         (o_awprot),
      .o_wvalid         (o_wvalid),
      .i_wready         (i_wready),
      .o_wdata          (o_wdata),
      .o_wstrb          (o_wstrb),
      .o_wlast          (o_wlast),
      .i_bvalid         (i_bvalid),
      .o_bready         (o_bready),
      .i_bid            (i_bid),
      .i_bresp          (i_bresp),
      .o_arvalid        (o_arvalid),
      .i_arready        (i_arready),
      .o_arid           (o_arid),
      .o_araddr         (o_araddr),
      .o_arlen          (o_arlen),
      .o_arsize         (o_arsize),
      .o_arburst        (o_arburst),
      .o_arcache        (o_arcache),
      .o_arprot         (o_arprot),
      .i_rvalid         (i_rvalid),
      .o_rready         (o_rready),
      .i_rid            (i_rid),
      .i_rdata          (i_rdata),
      .i_rresp          (i_rresp),
      .i_rlast          (i_rlast)
  );

  // Work left per unit and context. The pyramid builder releases a strip only
  // after its last write beat has left, so only the AXI engine holds its work.
  assign ctx_draining[UNIT_PYR] = unit_pending[UNIT_PYR];
  assign ctx_draining[UNIT_FLOW] = flow_ctx_busy | unit_pending[UNIT_FLOW];
  assign ctx_draining[UNIT_SCAT] = scat_ctx_pending | unit_pending[UNIT_SCAT];
  assign ctx_draining[UNIT_WARP] = warp_ctx_busy | out_ctx_pending | stream_ctx_busy |
      unit_pending[UNIT_WARP];
  assign ctx_draining[UNIT_DEP] = dep_ctx_pending | unit_pending[UNIT_DEP];

  // Stalls of the give-up rule: the engine's waiting requests and the work that
  // the strip writer and the flow unit hold back before it reaches the engine
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] stall_waiting;

  always_comb begin
    stall_waiting = unit_waiting;
    stall_waiting[UNIT_WARP] = unit_waiting[UNIT_WARP] | out_ctx_stalled;
    stall_waiting[UNIT_FLOW] = unit_waiting[UNIT_FLOW] | flow_ctx_stalled;
  end

  // Segment scheduler, with the stream grants per channel
  logic [STREAM_CHANNELS-1:0] stream_grant;

  asw_sched #(
      .VARIANT(VARIANT)
  ) u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (i_time),
      .i_job_info      (job_info),
      .i_ctx_cfg       (ctx_cfg),
      .i_drr_quantum   (drr_quantum),
      .i_flow_quantum  (flow_quantum),
      .i_stop          (ctx_stop),
      .i_ctx_bytes     (ctx_bytes),
      .o_cfg_load      (cfg_load),
      .o_start_valid   (start_valid),
      .i_start_ready   (start_ready),
      .o_start         (start),
      .o_preempt       (preempt),
      .o_give_up       (sched_give_up),
      .o_give_up_ctx   (sched_give_up_ctx),
      .i_release_valid (release_valid),
      .i_release       (release_info),
      .i_complete_valid(complete_valid),
      .i_complete      (complete),
      .o_boost         (boost),
      .o_job_done_valid(job_done_valid),
      .o_job_done      (job_done),
      .o_miss_valid    (miss_valid),
      .o_miss_ctx      (miss_ctx),
      .o_unit_busy     (unit_busy),
      .i_ctx_draining  (ctx_draining),
      .i_unit_waiting  (stall_waiting),
      .i_unit_issued   (unit_issued),
      .i_ctx_blocked   (ctx_blocked),
      .i_flow_bytes    (flow_bytes),
      .i_flow_held     (flow_ctx_held),
      .i_stream_grant  (stream_grant)
  );

  // Warp pipeline, tile cache, strip writer and stream output
  asw_core_warp_path #(
      .STREAM(HAS_STREAM)
  ) u_warp_path (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_start_valid          (start_valid[UNIT_WARP]),
      .o_start_ready          (start_ready[UNIT_WARP]),
      .i_start                (start[UNIT_WARP]),
      .i_preempt              (preempt[UNIT_WARP]),
      .i_give_up              (sched_give_up[UNIT_WARP]),
      .o_release_valid        (release_valid[UNIT_WARP]),
      .o_release              (release_info[UNIT_WARP]),
      .o_complete_valid       (complete_valid[UNIT_WARP]),
      .o_complete             (complete[UNIT_WARP]),
      .i_give_up_ctx          (sched_give_up_ctx[UNIT_WARP]),
      .o_axi_give_up          (warp_axi_give_up),
      .i_warp_job             (warp_job),
      .i_ctx_cfg              (ctx_cfg),
      .i_stop                 (ctx_stop),
      .i_output_eligible      (output_eligible),
      .o_warp_ctx_busy        (warp_ctx_busy),
      .o_out_ctx_pending      (out_ctx_pending),
      .o_out_ctx_stalled      (out_ctx_stalled),
      .o_stream_ctx_busy      (stream_ctx_busy),
      .o_rd_req_valid         (rd_req_valid[RS_VECTOR:RS_TEXEL]),
      .i_rd_req_ready         (rd_req_ready[RS_VECTOR:RS_TEXEL]),
      .o_rd_req               (rd_req[RS_VECTOR:RS_TEXEL]),
      .i_rd_cpl_valid         (rd_cpl_valid[RS_VECTOR:RS_TEXEL]),
      .i_rd_cpl               (rd_cpl[RS_VECTOR:RS_TEXEL]),
      .o_wr_req_valid         (wr_req_valid[WS_OUTPUT]),
      .i_wr_req_ready         (wr_req_ready[WS_OUTPUT]),
      .o_wr_req               (wr_req[WS_OUTPUT]),
      .o_wr_beat_valid        (wr_beat_valid[WS_OUTPUT]),
      .i_wr_beat_ready        (wr_beat_ready[WS_OUTPUT]),
      .o_wr_beat              (wr_beat[WS_OUTPUT]),
      .i_wr_cpl_valid         (wr_cpl_valid[WS_OUTPUT]),
      .i_wr_cpl               (wr_cpl[WS_OUTPUT]),
      .o_tvalid               (o_tvalid),
      .i_tready               (i_tready),
      .o_tdata                (o_tdata),
      .o_tuser                (o_tuser),
      .o_tlast                (o_tlast),
      .o_tdest                (o_tdest),
      .i_grant_valid          (i_grant_valid),
      .o_grant_ready          (o_grant_ready),
      .i_grant_channel        (i_grant_channel),
      .o_stream_grant         (stream_grant),
      .o_hdr_valid            (o_hdr_valid),
      .i_hdr_ready            (i_hdr_ready),
      .o_hdr_channel          (o_hdr_channel),
      .o_hdr_strip            (o_hdr_strip),
      .o_hdr_lines            (o_hdr_lines),
      .o_hdr_width            (o_hdr_width),
      .o_hdr_error            (o_hdr_error),
      .i_stream_watchdog      (stream_watchdog),
      .o_stream_watchdog_event(stream_watchdog_event)
  );

  // Pyramid builder, gradient unit and flow solver
  asw_core_flow_path #(
      .PYRAMID(HAS_PYRAMID && HAS_FLOW_PATH),
      .FLOW   (HAS_FLOW && HAS_FLOW_PATH)
  ) u_flow_path (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start_valid     (start_valid[UNIT_FLOW:UNIT_PYR]),
      .o_start_ready     (start_ready[UNIT_FLOW:UNIT_PYR]),
      .i_start           (start[UNIT_FLOW:UNIT_PYR]),
      .i_preempt         (preempt[UNIT_FLOW:UNIT_PYR]),
      .i_give_up         (sched_give_up[UNIT_FLOW:UNIT_PYR]),
      .o_release_valid   (release_valid[UNIT_FLOW:UNIT_PYR]),
      .o_release         (release_info[UNIT_FLOW:UNIT_PYR]),
      .o_complete_valid  (complete_valid[UNIT_FLOW:UNIT_PYR]),
      .o_complete        (complete[UNIT_FLOW:UNIT_PYR]),
      .i_pyramid_job     (pyramid_job),
      .i_flow_job        (flow_job),
      .i_ctx_cfg         (ctx_cfg),
      .i_stop            (ctx_stop),
      .i_flow_wr_eligible(flow_eligible),
      .o_flow_ctx_busy   (flow_ctx_busy),
      .o_flow_ctx_held   (flow_ctx_held),
      .o_flow_ctx_stalled(flow_ctx_stalled),
      .o_rd_req_valid    (rd_req_valid[RS_FLOW_FIELD:RS_PYRAMID]),
      .i_rd_req_ready    (rd_req_ready[RS_FLOW_FIELD:RS_PYRAMID]),
      .o_rd_req          (rd_req[RS_FLOW_FIELD:RS_PYRAMID]),
      .i_rd_cpl_valid    (rd_cpl_valid[RS_FLOW_FIELD:RS_PYRAMID]),
      .i_rd_cpl          (rd_cpl[RS_FLOW_FIELD:RS_PYRAMID]),
      .o_wr_req_valid    (wr_req_valid[WS_FLOW:WS_PYRAMID]),
      .i_wr_req_ready    (wr_req_ready[WS_FLOW:WS_PYRAMID]),
      .o_wr_req          (wr_req[WS_FLOW:WS_PYRAMID]),
      .o_wr_beat_valid   (wr_beat_valid[WS_FLOW:WS_PYRAMID]),
      .i_wr_beat_ready   (wr_beat_ready[WS_FLOW:WS_PYRAMID]),
      .o_wr_beat         (wr_beat[WS_FLOW:WS_PYRAMID]),
      .i_wr_cpl_valid    (wr_cpl_valid[WS_FLOW:WS_PYRAMID]),
      .i_wr_cpl          (wr_cpl[WS_FLOW:WS_PYRAMID])
  );

  // Vector scatter
  logic scat_give_up;
  assign scat_give_up = sched_give_up[UNIT_SCAT];

  asw_scat u_scat (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start_valid    (start_valid[UNIT_SCAT]),
      .o_start_ready    (start_ready[UNIT_SCAT]),
      .i_start          (start[UNIT_SCAT]),
      .i_preempt        (preempt[UNIT_SCAT]),
      .i_give_up        (scat_give_up),
      .o_discard_ready  (scat_discard_ready),
      .o_release_valid  (release_valid[UNIT_SCAT]),
      .o_release        (release_info[UNIT_SCAT]),
      .o_complete_valid (complete_valid[UNIT_SCAT]),
      .o_complete       (complete[UNIT_SCAT]),
      .o_count_valid    (count_valid),
      .o_count_ctx      (count_ctx),
      .o_count_saturated(count_saturated),
      .o_count_near     (count_near),
      .i_scatter_job    (scatter_job),
      .i_stop           (ctx_stop),
      .o_rd_req_valid   (rd_req_valid[RS_SCATTER]),
      .i_rd_req_ready   (rd_req_ready[RS_SCATTER]),
      .o_rd_req         (rd_req[RS_SCATTER]),
      .i_rd_cpl_valid   (rd_cpl_valid[RS_SCATTER]),
      .i_rd_cpl         (rd_cpl[RS_SCATTER]),
      .o_wr_req_valid   (wr_req_valid[WS_SCATTER]),
      .i_wr_req_ready   (wr_req_ready[WS_SCATTER]),
      .o_wr_req         (wr_req[WS_SCATTER]),
      .o_wr_beat_valid  (wr_beat_valid[WS_SCATTER]),
      .i_wr_beat_ready  (wr_beat_ready[WS_SCATTER]),
      .o_wr_beat        (wr_beat[WS_SCATTER]),
      .i_wr_cpl_valid   (wr_cpl_valid[WS_SCATTER]),
      .i_wr_cpl         (wr_cpl[WS_SCATTER]),
      .o_ctx_pending    (scat_ctx_pending)
  );

  // Depth unit
  asw_dep u_dep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start_valid   (start_valid[UNIT_DEP]),
      .o_start_ready   (start_ready[UNIT_DEP]),
      .i_start         (start[UNIT_DEP]),
      .i_preempt       (preempt[UNIT_DEP]),
      .i_give_up       (sched_give_up[UNIT_DEP]),
      .o_release_valid (release_valid[UNIT_DEP]),
      .o_release       (release_info[UNIT_DEP]),
      .o_complete_valid(complete_valid[UNIT_DEP]),
      .o_complete      (complete[UNIT_DEP]),
      .i_depth_job     (depth_job),
      .i_stop          (ctx_stop),
      .o_ctx_pending   (dep_ctx_pending),
      .o_rd_req_valid  (rd_req_valid[RP_DEPTH]),
      .i_rd_req_ready  (rd_req_ready[RP_DEPTH]),
      .o_rd_req        (rd_req[RP_DEPTH]),
      .i_rd_cpl_valid  (rd_cpl_valid[RP_DEPTH]),
      .i_rd_cpl        (rd_cpl[RP_DEPTH]),
      .o_wr_req_valid  (wr_req_valid[WS_DEPTH]),
      .i_wr_req_ready  (wr_req_ready[WS_DEPTH]),
      .o_wr_req        (wr_req[WS_DEPTH]),
      .o_wr_beat_valid (wr_beat_valid[WS_DEPTH]),
      .i_wr_beat_ready (wr_beat_ready[WS_DEPTH]),
      .o_wr_beat       (wr_beat[WS_DEPTH]),
      .i_wr_cpl_valid  (wr_cpl_valid[WS_DEPTH]),
      .i_wr_cpl        (wr_cpl[WS_DEPTH])
  );

endmodule
