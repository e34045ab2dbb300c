// Read side of the AXI engine after the issue step: the AR queue and the read
// tracker with its response path.
module asw_axi_rd_path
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

    // Completions of the ports
    output logic    [NUM_RD_STREAMS-1:0] o_cpl_valid,
    output rd_cpl_t [NUM_RD_STREAMS-1:0] o_cpl,

    // Slot releases, faults and protocol errors
    output logic  o_release_valid,
    output ctx_t  o_release_ctx,
    output logic  o_release_best_effort,
    output logic  o_fault_valid,
    output ctx_t  o_fault_ctx,
    output addr_t o_fault_addr,
    output logic  o_protocol_error,

    // AXI4 AR and R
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
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast
);

  logic ar_ready;
  logic issue_fire;

  assign o_issue_ready = ar_ready;
  assign issue_fire    = i_issue_valid && ar_ready;

  // Address queue
  address_t ar_entry;
  address_t ar_head;

  assign ar_entry.id   = make_id(i_request.ctx, i_request.port);
  assign ar_entry.addr = {i_request.line, 5'b00000};
  assign ar_entry.len  = i_request.len;

  // Two entries, and the AXI address outputs come straight from a register
  asw_skid #(
      .WIDTH($bits(address_t))
  ) u_ar_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_issue_valid),
      .o_in_ready (ar_ready),
      .i_in_data  (ar_entry),
      .o_out_valid(o_arvalid),
      .i_out_ready(i_arready),
      .o_out_data (ar_head)
  );

  assign o_arid = ar_head.id;
  assign o_araddr = ar_head.addr;
  assign o_arlen = AXI_LEN_W'(ar_head.len);
  assign o_arsize = AXSIZE_32_BYTES;
  assign o_arburst = AXBURST_INCR;
  assign o_arcache = AXCACHE_MODIFIABLE;
  assign o_arprot = '0;

  // Read tracker and responses
  axi_id_t   rd_lookup_id;
  logic      rd_lookup_valid;
  tag_t      rd_lookup_tag;
  logic      rd_lookup_best_effort;
  line_t     rd_lookup_line;
  logic      rd_lookup_last;
  logic      rd_advance;
  txn_info_t rd_alloc_info;

  drop_cpl_t rd_drop_cpl;

  assign rd_drop_cpl.port = i_request.port;
  assign rd_drop_cpl.ctx = i_request.ctx;
  assign rd_drop_cpl.tag = i_request.tag;
  assign rd_drop_cpl.status = i_request.status;

  assign rd_alloc_info.tag = i_request.tag;
  assign rd_alloc_info.len = i_request.len;
  assign rd_alloc_info.best_effort = i_request.best_effort;
  assign rd_alloc_info.line = i_request.line;

  asw_axi_tracker #(
      .SLOTS(RD_SLOTS)
  ) u_rd_tracker (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_alloc_valid       (issue_fire),
      .i_alloc_id          (ar_entry.id),
      .i_alloc_info        (rd_alloc_info),
      .i_lookup_id         (rd_lookup_id),
      .o_lookup_valid      (rd_lookup_valid),
      .o_lookup_tag        (rd_lookup_tag),
      .o_lookup_best_effort(rd_lookup_best_effort),
      .o_lookup_line       (rd_lookup_line),
      .o_lookup_last       (rd_lookup_last),
      .i_advance           (rd_advance)
  );

  asw_axi_rd_resp u_rd_resp (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_rvalid             (i_rvalid),
      .i_rid                (i_rid),
      .i_rdata              (i_rdata),
      .i_rresp              (i_rresp),
      .i_rlast              (i_rlast),
      .o_lookup_id          (rd_lookup_id),
      .i_lookup_valid       (rd_lookup_valid),
      .i_lookup_tag         (rd_lookup_tag),
      .i_lookup_best_effort (rd_lookup_best_effort),
      .i_lookup_line        (rd_lookup_line),
      .i_lookup_last        (rd_lookup_last),
      .o_advance            (rd_advance),
      .i_ctx_stopped        (i_ctx_stopped),
      .i_drop_valid         (i_drop_valid),
      .o_drop_ready         (o_drop_ready),
      .i_drop               (rd_drop_cpl),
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

endmodule
