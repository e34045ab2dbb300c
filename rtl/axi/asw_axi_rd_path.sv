// Read side of the AXI engine after the issue step: the AR queue, the read tracker with its
// response path, and the unit tags of the stream that the pyramid and the depth unit share.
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
    output logic    [NUM_RD_PORTS-1:0] o_cpl_valid,
    output rd_cpl_t [NUM_RD_PORTS-1:0] o_cpl,

    // Slot releases, faults and protocol errors
    output logic  o_release_valid,
    output ctx_t  o_release_ctx,
    output logic  o_release_best_effort,
    output logic  o_fault_valid,
    output ctx_t  o_fault_ctx,
    output addr_t o_fault_addr,
    output logic  o_protocol_error,

    // Port of the AR head
    output port_t o_ar_port,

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

  // Address queue, with the port beside the ID for the unit counts
  typedef struct packed {
    address_t address;
    port_t    port;
  } ar_entry_t;

  address_t  ar_address;
  ar_entry_t ar_entry;
  ar_entry_t ar_head;

  assign ar_address.id = make_id(i_request.ctx, read_port_stream(i_request.port));
  assign ar_address.addr = {i_request.line, 5'b00000};
  assign ar_address.len = i_request.len;
  assign ar_entry.address = ar_address;
  assign ar_entry.port = i_request.port;

  // Two entries, and the AXI address outputs come straight from a register
  asw_skid #(
      .WIDTH($bits(ar_entry_t))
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

  assign o_arid = ar_head.address.id;
  assign o_araddr = ar_head.address.addr;
  assign o_arlen = AXI_LEN_W'(ar_head.address.len);
  assign o_ar_port = ar_head.port;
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
      .i_alloc_id          (ar_address.id),
      .i_alloc_info        (rd_alloc_info),
      .i_lookup_id         (rd_lookup_id),
      .o_lookup_valid      (rd_lookup_valid),
      .o_lookup_tag        (rd_lookup_tag),
      .o_lookup_best_effort(rd_lookup_best_effort),
      .o_lookup_line       (rd_lookup_line),
      .o_lookup_last       (rd_lookup_last),
      .i_advance           (rd_advance)
  );

  // Unit tags of the shared stream, pushed at issue and popped by the last beat
  logic route_depth;
  logic route_pop;
  ctx_t route_pop_ctx;

  logic [NUM_CTX-1:0][$clog2(MAX_READS + 1)-1:0] route_count;

  asw_axi_tag_queue #(
      .CONTEXTS(NUM_CTX),
      .DEPTH   (MAX_READS)
  ) u_tag_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue_fire && read_port_stream(i_request.port) == STREAM_W'(RS_DEPTH)),
      .i_push_ctx  (i_request.ctx),
      .i_push_tag  (i_request.port == port_t'(RP_DEPTH)),
      .i_lookup_ctx(rd_lookup_id[AXI_ID_W-1:STREAM_W]),
      .o_lookup_tag(route_depth),
      .i_pop_valid (route_pop),
      .i_pop_ctx   (route_pop_ctx),
      .o_count     (route_count)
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
      .i_route_depth        (route_depth),
      .o_route_pop          (route_pop),
      .o_route_pop_ctx      (route_pop_ctx),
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

`ifndef SYNTHESIS
  // Reads of the shared stream open per unit (0 pyramid, 1 depth unit), context and tag, from
  // their issue to the last beat routed to that unit
  localparam int COUNT_W = $clog2(MAX_READS + 1);

  typedef logic [COUNT_W-1:0] open_t;

  logic                              shared_push;
  logic                              shared_route;
  ctx_t                              match_ctx_r;
  logic  [STREAM_W-1:0]              match_stream_r;
  open_t [         1:0][NUM_CTX-1:0] unit_open_r;
  open_t                             tag_open_r     [2][NUM_CTX][2**TAG_W];

  assign shared_push  = issue_fire && read_port_stream(i_request.port) == STREAM_W'(RS_DEPTH);
  assign shared_route = rd_advance && match_stream_r == STREAM_W'(RS_DEPTH);

  always_ff @(posedge i_clk) begin
    match_ctx_r    <= rd_lookup_id[AXI_ID_W-1:STREAM_W];
    match_stream_r <= rd_lookup_id[STREAM_W-1:0];
  end

  logic push_unit;
  logic retire;
  logic same_entry;

  assign push_unit = i_request.port == port_t'(RP_DEPTH);
  assign retire = shared_route && rd_lookup_last;
  assign same_entry = shared_push && retire && push_unit == route_depth &&
      i_request.ctx == match_ctx_r && i_request.tag == rd_lookup_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_open_r <= '0;
      for (int u = 0; u < 2; u++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          for (int t = 0; t < 2 ** TAG_W; t++) tag_open_r[u][c][t] <= '0;
        end
      end
    end else begin
      for (int u = 0; u < 2; u++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          unit_open_r[u][c] <= unit_open_r[u][c] +
              open_t'(shared_push && i_request.ctx == ctx_t'(c) && push_unit == u[0]) -
              open_t'(retire && match_ctx_r == ctx_t'(c) && route_depth == u[0]);
        end
      end
      if (!same_entry) begin
        if (shared_push) begin
          tag_open_r[push_unit][i_request.ctx][i_request.tag] <=
              tag_open_r[push_unit][i_request.ctx][i_request.tag] + 1'b1;
        end
        if (retire) begin
          tag_open_r[route_depth][match_ctx_r][rd_lookup_tag] <=
              tag_open_r[route_depth][match_ctx_r][rd_lookup_tag] - 1'b1;
        end
      end
    end
  end

  // Every queue holds exactly the shared-stream reads of its context that are still open
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_route_checks
    a_route_no_loss :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        route_count[c] == unit_open_r[0][c] + unit_open_r[1][c]);
  end

  // A beat goes only to a unit that has an open read of its context with its tag, and the
  // last beat of a read retires it from that unit only
  a_route_to_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shared_route |-> unit_open_r[route_depth][match_ctx_r] != '0 &&
      tag_open_r[route_depth][match_ctx_r][rd_lookup_tag] != '0);

  a_route_pop_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      route_pop |-> shared_route && rd_lookup_last && route_pop_ctx == match_ctx_r);
`endif

endmodule
