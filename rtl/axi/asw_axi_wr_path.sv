// Write side of the AXI engine after the issue step: the AW queue, the write
// data queue and the write tracker with its response path.
module asw_axi_wr_path
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // From the issue step
    input  logic                 i_issue_valid,
    output logic                 o_issue_ready,
    input  logic                 i_drop_valid,
    output logic                 o_drop_ready,
    input  issue_t               i_request,
    input  logic   [NUM_CTX-1:0] i_ctx_stopped,

    // Write data and completions of the ports
    input  logic     [NUM_WR_STREAMS-1:0] i_beat_valid,
    output logic     [NUM_WR_STREAMS-1:0] o_beat_ready,
    input  wr_beat_t [NUM_WR_STREAMS-1:0] i_beat,
    output logic     [NUM_WR_STREAMS-1:0] o_cpl_valid,
    output wr_cpl_t  [NUM_WR_STREAMS-1:0] o_cpl,

    // Slot releases, faults and protocol errors
    output logic  o_release_valid,
    output ctx_t  o_release_ctx,
    output logic  o_release_best_effort,
    output logic  o_fault_valid,
    output ctx_t  o_fault_ctx,
    output addr_t o_fault_addr,
    output logic  o_protocol_error,

    // AXI4 AW, W and B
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
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp
);

  logic     aw_ready;
  logic     wq_ready;
  logic     issue_fire;
  address_t aw_entry;
  address_t aw_head;

  assign o_issue_ready = aw_ready && wq_ready;
  assign o_drop_ready  = wq_ready;
  assign issue_fire    = i_issue_valid && o_issue_ready;

  // Address queue
  assign aw_entry.id   = make_id(i_request.ctx, i_request.port[STREAM_W-1:0]);
  assign aw_entry.addr = {i_request.line, 5'b00000};
  assign aw_entry.len  = i_request.len;

  // Two entries, and the AXI address outputs come straight from a register
  asw_skid #(
      .WIDTH($bits(address_t))
  ) u_aw_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_issue_valid && wq_ready),
      .o_in_ready (aw_ready),
      .i_in_data  (aw_entry),
      .o_out_valid(o_awvalid),
      .i_out_ready(i_awready),
      .o_out_data (aw_head)
  );

  assign o_awid = aw_head.id;
  assign o_awaddr = aw_head.addr;
  assign o_awlen = AXI_LEN_W'(aw_head.len);
  assign o_awsize = AXSIZE_32_BYTES;
  assign o_awburst = AXBURST_INCR;
  assign o_awcache = AXCACHE_MODIFIABLE;
  assign o_awprot = '0;

  // Write data
  wq_entry_t                      wq_entry;
  logic      [NUM_WR_STREAMS-1:0] wr_port_busy;
  logic                           wr_drop_cpl_valid;
  drop_cpl_t                      wr_drop_cpl;

  assign wq_entry.port = i_request.port;
  assign wq_entry.send = !i_drop_valid;
  assign wq_entry.ctx = i_request.ctx;
  assign wq_entry.tag = i_request.tag;
  assign wq_entry.len = i_request.len;
  assign wq_entry.status = i_request.status;

  asw_axi_wr_data u_wr_data (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid((i_issue_valid && aw_ready) || i_drop_valid),
      .o_push_ready(wq_ready),
      .i_push      (wq_entry),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat      (i_beat),
      .i_port_busy (wr_port_busy),
      .o_drop_valid(wr_drop_cpl_valid),
      .o_drop      (wr_drop_cpl),
      .o_wvalid    (o_wvalid),
      .i_wready    (i_wready),
      .o_wdata     (o_wdata),
      .o_wstrb     (o_wstrb),
      .o_wlast     (o_wlast)
  );

  // Write tracker and responses
  axi_id_t   wr_lookup_id;
  logic      wr_lookup_valid;
  tag_t      wr_lookup_tag;
  logic      wr_lookup_best_effort;
  line_t     wr_lookup_line;
  logic      wr_lookup_last;
  logic      wr_advance;
  txn_info_t wr_alloc_info;

  // A write completes with its one response, so its slot is entered with no further beats
  assign wr_alloc_info.tag = i_request.tag;
  assign wr_alloc_info.len = '0;
  assign wr_alloc_info.best_effort = i_request.best_effort;
  assign wr_alloc_info.line = i_request.line;

  asw_axi_tracker #(
      .SLOTS(WR_SLOTS)
  ) u_wr_tracker (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_alloc_valid       (issue_fire),
      .i_alloc_id          (aw_entry.id),
      .i_alloc_info        (wr_alloc_info),
      .i_lookup_id         (wr_lookup_id),
      .o_lookup_valid      (wr_lookup_valid),
      .o_lookup_tag        (wr_lookup_tag),
      .o_lookup_best_effort(wr_lookup_best_effort),
      .o_lookup_line       (wr_lookup_line),
      .o_lookup_last       (wr_lookup_last),
      .i_advance           (wr_advance)
  );

  asw_axi_wr_resp u_wr_resp (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_bvalid             (i_bvalid),
      .i_bid                (i_bid),
      .i_bresp              (i_bresp),
      .o_lookup_id          (wr_lookup_id),
      .i_lookup_valid       (wr_lookup_valid),
      .i_lookup_tag         (wr_lookup_tag),
      .i_lookup_best_effort (wr_lookup_best_effort),
      .i_lookup_line        (wr_lookup_line),
      .o_advance            (wr_advance),
      .i_ctx_stopped        (i_ctx_stopped),
      .o_port_busy          (wr_port_busy),
      .i_drop_valid         (wr_drop_cpl_valid),
      .i_drop               (wr_drop_cpl),
      .o_cpl_valid          (o_cpl_valid),
      .o_cpl                (o_cpl),
      .o_release_valid      (o_release_valid),
      .o_release_ctx        (o_release_ctx),
      .o_release_best_effort(o_release_best_effort),
      .o_fault_valid        (o_fault_valid),
      .o_fault_ctx          (o_fault_ctx),
      .o_fault_addr         (o_fault_addr),
      .o_protocol_error     (o_protocol_error)
  );

`ifndef SYNTHESIS
  a_write_single_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_advance |-> wr_lookup_last);
`endif

endmodule
