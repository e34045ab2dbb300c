// AXI engine: every unit's memory port meets the AXI4 manager here.
//
// Requests wait in a two-entry buffer per port. An arbiter per direction grants one a cycle
// against the quotas, caps, buckets and deficits, and the issue step checks the whole burst
// against the context's windows before it goes to AR or AW. Trackers keep each ID's tags in
// issue order, so responses are completed by a direct lookup of the ID. The depth unit's read
// port shares the pyramid's stream, and a queue of unit tags per context routes that stream's
// responses.
module asw_axi_engine
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Read ports
    input  logic     [  NUM_RD_PORTS-1:0]                   i_rd_req_valid,
    output logic     [  NUM_RD_PORTS-1:0]                   o_rd_req_ready,
    input  mem_req_t [  NUM_RD_PORTS-1:0]                   i_rd_req,
    output logic     [  NUM_RD_PORTS-1:0]                   o_rd_cpl_valid,
    output rd_cpl_t  [  NUM_RD_PORTS-1:0]                   o_rd_cpl,
    // Write ports
    input  logic     [NUM_WR_STREAMS-1:0]                   i_wr_req_valid,
    output logic     [NUM_WR_STREAMS-1:0]                   o_wr_req_ready,
    input  mem_req_t [NUM_WR_STREAMS-1:0]                   i_wr_req,
    input  logic     [NUM_WR_STREAMS-1:0]                   i_wr_beat_valid,
    output logic     [NUM_WR_STREAMS-1:0]                   o_wr_beat_ready,
    input  wr_beat_t [NUM_WR_STREAMS-1:0]                   i_wr_beat,
    output logic     [NUM_WR_STREAMS-1:0]                   o_wr_cpl_valid,
    output wr_cpl_t  [NUM_WR_STREAMS-1:0]                   o_wr_cpl,
    // Contexts
    input  ctx_cfg_t [       NUM_CTX-1:0]                   i_ctx_cfg,
    input  logic     [               5:0]                   i_be_read_cap,
    input  logic     [               4:0]                   i_be_write_cap,
    input  logic     [              23:0]                   i_drr_quantum,
    input  logic     [     NUM_UNITS-1:0][     NUM_CTX-1:0] i_boost,
    input  logic     [       NUM_CTX-1:0]                   i_stop,
    input  logic     [     NUM_UNITS-1:0][     NUM_CTX-1:0] i_give_up,
    output logic     [       NUM_CTX-1:0]                   o_rd_eligible,
    output logic     [       NUM_CTX-1:0]                   o_wr_eligible,
    output logic     [       NUM_CTX-1:0]                   o_output_eligible,
    output logic     [       NUM_CTX-1:0]                   o_flow_eligible,
    output logic     [       NUM_CTX-1:0]                   o_ctx_idle,
    output logic     [     NUM_UNITS-1:0][     NUM_CTX-1:0] o_unit_pending,
    output logic     [     NUM_UNITS-1:0][     NUM_CTX-1:0] o_unit_waiting,
    output logic     [     NUM_UNITS-1:0][     NUM_CTX-1:0] o_unit_issued,
    output logic     [       NUM_CTX-1:0]                   o_ctx_blocked,
    output logic                                            o_fault_valid,
    output fault_t                                          o_fault,
    output logic                                            o_protocol_error,
    output logic     [       NUM_CTX-1:0][BYTE_COUNT_W-1:0] o_ctx_bytes,
    output logic     [       NUM_CTX-1:0][BYTE_COUNT_W-1:0] o_flow_bytes,
    // AXI4 manager
    output logic                                            o_awvalid,
    input  logic                                            i_awready,
    output logic     [      AXI_ID_W-1:0]                   o_awid,
    output logic     [        ADDR_W-1:0]                   o_awaddr,
    output logic     [     AXI_LEN_W-1:0]                   o_awlen,
    output logic     [               2:0]                   o_awsize,
    output logic     [               1:0]                   o_awburst,
    output logic     [               3:0]                   o_awcache,
    output logic     [               2:0]                   o_awprot,
    output logic                                            o_wvalid,
    input  logic                                            i_wready,
    output logic     [    AXI_DATA_W-1:0]                   o_wdata,
    output logic     [    AXI_STRB_W-1:0]                   o_wstrb,
    output logic                                            o_wlast,
    input  logic                                            i_bvalid,
    output logic                                            o_bready,
    input  logic     [      AXI_ID_W-1:0]                   i_bid,
    input  logic     [               1:0]                   i_bresp,
    output logic                                            o_arvalid,
    input  logic                                            i_arready,
    output logic     [      AXI_ID_W-1:0]                   o_arid,
    output logic     [        ADDR_W-1:0]                   o_araddr,
    output logic     [     AXI_LEN_W-1:0]                   o_arlen,
    output logic     [               2:0]                   o_arsize,
    output logic     [               1:0]                   o_arburst,
    output logic     [               3:0]                   o_arcache,
    output logic     [               2:0]                   o_arprot,
    input  logic                                            i_rvalid,
    output logic                                            o_rready,
    input  logic     [      AXI_ID_W-1:0]                   i_rid,
    input  logic     [    AXI_DATA_W-1:0]                   i_rdata,
    input  logic     [               1:0]                   i_rresp,
    input  logic                                            i_rlast
);

  logic [NUM_CTX-1:0] fault_stop;
  logic [NUM_CTX-1:0] stopped;

  assign stopped = i_stop | fault_stop;

  // Port buffers
  logic     [  NUM_RD_PORTS-1:0] rd_head_valid;
  mem_req_t [  NUM_RD_PORTS-1:0] rd_head;
  logic     [  NUM_RD_PORTS-1:0] rd_pop;
  logic     [NUM_WR_STREAMS-1:0] wr_head_valid;
  mem_req_t [NUM_WR_STREAMS-1:0] wr_head;
  logic     [NUM_WR_STREAMS-1:0] wr_pop;

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_rd_port
    // Queue occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    asw_fifo #(
        .WIDTH($bits(mem_req_t)),
        .DEPTH(2)
    ) u_buffer (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (1'b0),
        .i_in_valid (i_rd_req_valid[p]),
        .o_in_ready (o_rd_req_ready[p]),
        .i_in_data  (i_rd_req[p]),
        .o_out_valid(rd_head_valid[p]),
        .i_out_ready(rd_pop[p]),
        .o_out_data (rd_head[p]),
        .o_count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  for (genvar p = 0; p < NUM_WR_STREAMS; p++) begin : g_wr_port
    // Queue occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    asw_fifo #(
        .WIDTH($bits(mem_req_t)),
        .DEPTH(2)
    ) u_buffer (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (1'b0),
        .i_in_valid (i_wr_req_valid[p]),
        .o_in_ready (o_wr_req_ready[p]),
        .i_in_data  (i_wr_req[p]),
        .o_out_valid(wr_head_valid[p]),
        .i_out_ready(wr_pop[p]),
        .o_out_data (wr_head[p]),
        .o_count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Boost of each port head, from the boost of the port's unit
  logic [  NUM_RD_PORTS-1:0] rd_head_boost;
  logic [NUM_WR_STREAMS-1:0] wr_head_boost;

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      rd_head_boost[p] = port_boosted(read_port_unit(p), i_boost, rd_head[p].ctx);
    end
    for (int p = 0; p < NUM_WR_STREAMS; p++) begin
      wr_head_boost[p] = port_boosted(write_port_unit(p), i_boost, wr_head[p].ctx);
    end
  end

  // Contexts given up per port, from the port's unit
  logic [  NUM_RD_PORTS-1:0][NUM_CTX-1:0] rd_port_give_up;
  logic [NUM_WR_STREAMS-1:0][NUM_CTX-1:0] wr_port_give_up;

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      rd_port_give_up[p] = port_give_up(read_port_unit(p), i_give_up);
    end
    for (int p = 0; p < NUM_WR_STREAMS; p++) begin
      wr_port_give_up[p] = port_give_up(give_up_write_unit(p), i_give_up);
    end
  end

  // Limits and buckets
  logic   [NUM_CTX-1:0]               ctx_deadline;
  logic   [NUM_CTX-1:0]               rd_ok;
  logic   [NUM_CTX-1:0]               wr_ok;
  logic                               rd_boost_ok;
  logic                               wr_boost_ok;
  logic   [NUM_CTX-1:0][CREDIT_W-1:0] credit;
  logic                               rd_grant_valid;
  grant_t                             rd_grant;
  logic                               wr_grant_valid;
  grant_t                             wr_grant;
  logic                               rd_refund_valid;
  logic                               wr_refund_valid;
  issue_t                             rd_request;
  issue_t                             wr_request;
  logic                               rd_release_valid;
  ctx_t                               rd_release_ctx;
  logic                               rd_release_best_effort;
  logic                               wr_release_valid;
  ctx_t                               wr_release_ctx;
  logic                               wr_release_best_effort;

  asw_axi_limits u_limits (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_ctx_cfg               (i_ctx_cfg),
      .i_be_read_cap           (i_be_read_cap),
      .i_be_write_cap          (i_be_write_cap),
      .i_drr_quantum           (i_drr_quantum),
      .i_output_boost          (i_boost[UNIT_WARP]),
      .i_flow_boost            (i_boost[UNIT_FLOW]),
      .i_ctx_stopped           (stopped),
      .i_rd_grant_valid        (rd_grant_valid),
      .i_rd_grant_kind         (rd_grant.kind),
      .i_rd_grant_boosted      (rd_grant.boosted),
      .i_rd_grant_ctx          (rd_grant.req.ctx),
      .i_rd_grant_len          (rd_grant.req.len),
      .i_wr_grant_valid        (wr_grant_valid),
      .i_wr_grant_kind         (wr_grant.kind),
      .i_wr_grant_boosted      (wr_grant.boosted),
      .i_wr_grant_ctx          (wr_grant.req.ctx),
      .i_wr_grant_len          (wr_grant.req.len),
      .i_rd_refund_valid       (rd_refund_valid),
      .i_rd_refund_ctx         (rd_request.ctx),
      .i_rd_refund_best_effort (rd_request.best_effort),
      .i_wr_refund_valid       (wr_refund_valid),
      .i_wr_refund_ctx         (wr_request.ctx),
      .i_wr_refund_best_effort (wr_request.best_effort),
      .i_rd_release_valid      (rd_release_valid),
      .i_rd_release_ctx        (rd_release_ctx),
      .i_rd_release_best_effort(rd_release_best_effort),
      .i_wr_release_valid      (wr_release_valid),
      .i_wr_release_ctx        (wr_release_ctx),
      .i_wr_release_best_effort(wr_release_best_effort),
      .o_ctx_deadline          (ctx_deadline),
      .o_rd_ok                 (rd_ok),
      .o_wr_ok                 (wr_ok),
      .o_rd_boost_ok           (rd_boost_ok),
      .o_wr_boost_ok           (wr_boost_ok),
      .o_credit                (credit),
      .o_rd_eligible           (o_rd_eligible),
      .o_wr_eligible           (o_wr_eligible),
      .o_output_eligible       (o_output_eligible),
      .o_flow_eligible         (o_flow_eligible),
      .o_ctx_blocked           (o_ctx_blocked)
  );

  // Arbiters
  logic rd_enable;
  logic wr_enable;

  asw_axi_arb #(
      .NUM_PORTS (NUM_RD_PORTS),
      .WARP_PORTS(read_warp_ports())
  ) u_rd_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (rd_head_valid),
      .i_head        (rd_head),
      .i_head_boost  (rd_head_boost),
      .i_cmd_behind  (!o_rd_req_ready[RS_CMD]),
      .i_ctx_stopped (stopped),
      .i_port_give_up(rd_port_give_up),
      .i_ctx_deadline(ctx_deadline),
      .i_ctx_ok      (rd_ok),
      .i_boost_ok    (rd_boost_ok),
      .i_credit      (credit),
      .i_enable      (rd_enable),
      .o_grant_valid (rd_grant_valid),
      .o_grant_pop   (rd_pop),
      .o_grant       (rd_grant)
  );

  asw_axi_arb #(
      .NUM_PORTS (NUM_WR_STREAMS),
      .WARP_PORTS(write_warp_ports())
  ) u_wr_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (wr_head_valid),
      .i_head        (wr_head),
      .i_head_boost  (wr_head_boost),
      .i_cmd_behind  (!o_wr_req_ready[WS_CMD]),
      .i_ctx_stopped (stopped),
      .i_port_give_up(wr_port_give_up),
      .i_ctx_deadline(ctx_deadline),
      .i_ctx_ok      (wr_ok),
      .i_boost_ok    (wr_boost_ok),
      .i_credit      (credit),
      .i_enable      (wr_enable),
      .o_grant_valid (wr_grant_valid),
      .o_grant_pop   (wr_pop),
      .o_grant       (wr_grant)
  );

  // Issue steps
  logic  rd_issue_valid;
  logic  rd_issue_ready;
  logic  rd_drop_valid;
  logic  rd_drop_ready;
  logic  rd_window_fault;
  addr_t rd_window_addr;
  logic  wr_issue_valid;
  logic  wr_issue_ready;
  logic  wr_drop_valid;
  logic  wr_window_fault;
  addr_t wr_window_addr;
  logic  wq_ready;

  asw_axi_issue #(
      .WRITE(1'b0)
  ) u_rd_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_grant_valid (rd_grant_valid),
      .i_grant       (rd_grant),
      .o_enable      (rd_enable),
      .i_ctx_cfg     (i_ctx_cfg),
      .i_ctx_stopped (stopped),
      .o_issue_valid (rd_issue_valid),
      .i_issue_ready (rd_issue_ready),
      .o_drop_valid  (rd_drop_valid),
      .i_drop_ready  (rd_drop_ready),
      .o_request     (rd_request),
      .o_refund_valid(rd_refund_valid),
      .o_fault_valid (rd_window_fault),
      .o_fault_addr  (rd_window_addr)
  );

  asw_axi_issue #(
      .WRITE(1'b1)
  ) u_wr_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_grant_valid (wr_grant_valid),
      .i_grant       (wr_grant),
      .o_enable      (wr_enable),
      .i_ctx_cfg     (i_ctx_cfg),
      .i_ctx_stopped (stopped),
      .o_issue_valid (wr_issue_valid),
      .i_issue_ready (wr_issue_ready),
      .o_drop_valid  (wr_drop_valid),
      .i_drop_ready  (wq_ready),
      .o_request     (wr_request),
      .o_refund_valid(wr_refund_valid),
      .o_fault_valid (wr_window_fault),
      .o_fault_addr  (wr_window_addr)
  );

  logic rd_issue_fire;
  logic rd_drop_fire;
  logic wr_issue_fire;
  logic wr_drop_fire;

  assign rd_issue_fire = rd_issue_valid && rd_issue_ready;
  assign rd_drop_fire  = rd_drop_valid && rd_drop_ready;

  // Read address and responses
  logic  rd_fault_valid;
  ctx_t  rd_fault_ctx;
  addr_t rd_fault_addr;
  logic  rd_protocol_error;
  port_t ar_port;

  asw_axi_rd_path u_rd_path (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_issue_valid        (rd_issue_valid),
      .o_issue_ready        (rd_issue_ready),
      .i_drop_valid         (rd_drop_valid),
      .o_drop_ready         (rd_drop_ready),
      .i_request            (rd_request),
      .i_ctx_stopped        (stopped),
      .o_cpl_valid          (o_rd_cpl_valid),
      .o_cpl                (o_rd_cpl),
      .o_release_valid      (rd_release_valid),
      .o_release_ctx        (rd_release_ctx),
      .o_release_best_effort(rd_release_best_effort),
      .o_fault_valid        (rd_fault_valid),
      .o_fault_ctx          (rd_fault_ctx),
      .o_fault_addr         (rd_fault_addr),
      .o_protocol_error     (rd_protocol_error),
      .o_ar_port            (ar_port),
      .o_arvalid            (o_arvalid),
      .i_arready            (i_arready),
      .o_arid               (o_arid),
      .o_araddr             (o_araddr),
      .o_arlen              (o_arlen),
      .o_arsize             (o_arsize),
      .o_arburst            (o_arburst),
      .o_arcache            (o_arcache),
      .o_arprot             (o_arprot),
      .i_rvalid             (i_rvalid && i_rst_n),
      .i_rid                (i_rid),
      .i_rdata              (i_rdata),
      .i_rresp              (i_rresp),
      .i_rlast              (i_rlast)
  );

  // Write address, data and responses
  logic  wr_fault_valid;
  ctx_t  wr_fault_ctx;
  addr_t wr_fault_addr;
  logic  wr_protocol_error;

  asw_axi_wr_path u_wr_path (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_issue_valid        (wr_issue_valid),
      .o_issue_ready        (wr_issue_ready),
      .i_drop_valid         (wr_drop_valid),
      .o_drop_ready         (wq_ready),
      .i_request            (wr_request),
      .i_ctx_stopped        (stopped),
      .i_beat_valid         (i_wr_beat_valid),
      .o_beat_ready         (o_wr_beat_ready),
      .i_beat               (i_wr_beat),
      .o_cpl_valid          (o_wr_cpl_valid),
      .o_cpl                (o_wr_cpl),
      .o_release_valid      (wr_release_valid),
      .o_release_ctx        (wr_release_ctx),
      .o_release_best_effort(wr_release_best_effort),
      .o_fault_valid        (wr_fault_valid),
      .o_fault_ctx          (wr_fault_ctx),
      .o_fault_addr         (wr_fault_addr),
      .o_protocol_error     (wr_protocol_error),
      .o_awvalid            (o_awvalid),
      .i_awready            (i_awready),
      .o_awid               (o_awid),
      .o_awaddr             (o_awaddr),
      .o_awlen              (o_awlen),
      .o_awsize             (o_awsize),
      .o_awburst            (o_awburst),
      .o_awcache            (o_awcache),
      .o_awprot             (o_awprot),
      .o_wvalid             (o_wvalid),
      .i_wready             (i_wready),
      .o_wdata              (o_wdata),
      .o_wstrb              (o_wstrb),
      .o_wlast              (o_wlast),
      .i_bvalid             (i_bvalid && i_rst_n),
      .i_bid                (i_bid),
      .i_bresp              (i_bresp)
  );

  assign wr_issue_fire = wr_issue_valid && wr_issue_ready;
  assign wr_drop_fire  = wr_drop_valid && wq_ready;

  // Response readies rise in the second cycle after reset
  logic response_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      response_ready_r <= 1'b0;
    end else begin
      response_ready_r <= 1'b1;
    end
  end

  assign o_rready = response_ready_r && i_rst_n;
  assign o_bready = response_ready_r && i_rst_n;
  assign o_protocol_error = rd_protocol_error || wr_protocol_error;

  // Faults
  logic [NUM_CTX-1:0] fault_pending_nxt;

  asw_axi_fault u_fault (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stop        (i_stop),
      .i_source_valid({wr_fault_valid, rd_fault_valid, wr_window_fault, rd_window_fault}),
      .i_source_ctx  ({wr_fault_ctx, rd_fault_ctx, wr_request.ctx, rd_request.ctx}),
      .i_source_addr ({wr_fault_addr, rd_fault_addr, wr_window_addr, rd_window_addr}),
      .o_fault_stop  (fault_stop),
      .o_pending_nxt (fault_pending_nxt),
      .o_fault_valid (o_fault_valid),
      .o_fault       (o_fault)
  );

  // Byte counters, idle flags and per-unit flags
  logic ar_done;
  logic aw_done;

  assign ar_done = o_arvalid && i_arready;
  assign aw_done = o_awvalid && i_awready;

  logic [  NUM_RD_PORTS-1:0] rd_accept;
  ctx_t [  NUM_RD_PORTS-1:0] rd_accept_ctx;
  logic [  NUM_RD_PORTS-1:0] rd_done;
  ctx_t [  NUM_RD_PORTS-1:0] rd_done_ctx;
  logic [NUM_WR_STREAMS-1:0] wr_accept;
  ctx_t [NUM_WR_STREAMS-1:0] wr_accept_ctx;
  ctx_t [NUM_WR_STREAMS-1:0] wr_done_ctx;

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      rd_accept[p]     = i_rd_req_valid[p] && o_rd_req_ready[p];
      rd_accept_ctx[p] = i_rd_req[p].ctx;
      rd_done[p]       = o_rd_cpl_valid[p] && o_rd_cpl[p].last;
      rd_done_ctx[p]   = o_rd_cpl[p].ctx;
    end
    for (int p = 0; p < NUM_WR_STREAMS; p++) begin
      wr_accept[p]     = i_wr_req_valid[p] && o_wr_req_ready[p];
      wr_accept_ctx[p] = i_wr_req[p].ctx;
      wr_done_ctx[p]   = o_wr_cpl[p].ctx;
    end
  end

  asw_axi_ctx_count u_ctx_count (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rd_present       (i_rd_req_valid),
      .i_rd_accept        (rd_accept),
      .i_rd_accept_ctx    (rd_accept_ctx),
      .i_wr_present       (i_wr_req_valid),
      .i_wr_accept        (wr_accept),
      .i_wr_accept_ctx    (wr_accept_ctx),
      .i_rd_done          (rd_done),
      .i_rd_done_ctx      (rd_done_ctx),
      .i_wr_done          (o_wr_cpl_valid),
      .i_wr_done_ctx      (wr_done_ctx),
      .i_fault_pending_nxt(fault_pending_nxt),
      .i_rd_issue         (rd_issue_fire),
      .i_rd_drop          (rd_drop_fire),
      .i_rd_issue_port    (rd_request.port),
      .i_rd_issue_ctx     (rd_request.ctx),
      .i_rd_issue_len     (rd_request.len),
      .i_wr_issue         (wr_issue_fire),
      .i_wr_drop          (wr_drop_fire),
      .i_wr_issue_port    (wr_request.port),
      .i_wr_issue_ctx     (wr_request.ctx),
      .i_wr_issue_len     (wr_request.len),
      .i_ar_done          (ar_done),
      .i_ar_id            (o_arid),
      .i_ar_port          (ar_port),
      .i_aw_done          (aw_done),
      .i_aw_id            (o_awid),
      .o_ctx_idle         (o_ctx_idle),
      .o_unit_pending     (o_unit_pending),
      .o_unit_waiting     (o_unit_waiting),
      .o_unit_issued      (o_unit_issued),
      .o_ctx_bytes        (o_ctx_bytes),
      .o_flow_bytes       (o_flow_bytes)
  );

`ifndef SYNTHESIS
  // AXI handshakes
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_arid
  ) && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  ));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awid
  ) && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));

  a_ar_burst_inside_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> o_araddr[4:0] == '0 && {1'b0, o_araddr[7:5]} + o_arlen[3:0] <= 4'd7);

  a_aw_burst_inside_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> o_awaddr[4:0] == '0 && {1'b0, o_awaddr[7:5]} + o_awlen[3:0] <= 4'd7);

  a_readies_high :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> o_rready && o_bready);

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_arvalid && !o_awvalid && !o_wvalid &&
      !o_rready && !o_bready && o_rd_req_ready == '0 && o_wr_req_ready == '0 &&
      o_wr_beat_ready == '0 && o_rd_cpl_valid == '0 && o_wr_cpl_valid == '0);

  // Exactly one completion per accepted request
  logic [  NUM_RD_PORTS-1:0][OPEN_W-1:0] rd_port_open_r;
  logic [NUM_WR_STREAMS-1:0][OPEN_W-1:0] wr_port_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_port_open_r <= '0;
      wr_port_open_r <= '0;
    end else begin
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        rd_port_open_r[p] <= rd_port_open_r[p] + OPEN_W'(i_rd_req_valid[p] && o_rd_req_ready[p])
            - OPEN_W'(o_rd_cpl_valid[p] && o_rd_cpl[p].last);
      end
      for (int p = 0; p < NUM_WR_STREAMS; p++) begin
        wr_port_open_r[p] <= wr_port_open_r[p] + OPEN_W'(i_wr_req_valid[p] && o_wr_req_ready[p])
            - OPEN_W'(o_wr_cpl_valid[p]);
      end
    end
  end

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_rd_port_checks
    a_read_completion_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_cpl_valid[p] && o_rd_cpl[p].last |-> rd_port_open_r[p] != '0);
  end

  for (genvar p = 0; p < NUM_WR_STREAMS; p++) begin : g_wr_port_checks
    a_write_completion_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_cpl_valid[p] |-> wr_port_open_r[p] != '0);
  end
`endif

endmodule
