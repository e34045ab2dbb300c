// Write response path of the AXI engine.
//
// B responses are registered, matched to the oldest write of their ID over two cycles and
// completed to the port of the ID's stream, three cycles after their handshake. Completions of
// dropped writes come from the write data path, which never sends one to a port that gets a
// response in the same cycle.
module asw_axi_wr_resp
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // AXI B
    input  logic                           i_bvalid,
    input  axi_id_t                        i_bid,
    // OKAY and EXOKAY both count as success, so only bit 1 is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [               1:0] i_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Tracker
    output axi_id_t                        o_lookup_id,
    input  logic                           i_lookup_valid,
    input  tag_t                           i_lookup_tag,
    input  logic                           i_lookup_best_effort,
    input  line_t                          i_lookup_line,
    output logic                           o_advance,
    input  logic      [       NUM_CTX-1:0] i_ctx_stopped,
    // Dropped writes
    output logic      [NUM_WR_STREAMS-1:0] o_port_busy,
    input  logic                           i_drop_valid,
    input  drop_cpl_t                      i_drop,
    // Ports
    output logic      [NUM_WR_STREAMS-1:0] o_cpl_valid,
    output wr_cpl_t   [NUM_WR_STREAMS-1:0] o_cpl,
    // Response matched
    output logic                           o_release_valid,
    output ctx_t                           o_release_ctx,
    output logic                           o_release_best_effort,
    // Error response
    output logic                           o_fault_valid,
    output ctx_t                           o_fault_ctx,
    output addr_t                          o_fault_addr,
    output logic                           o_protocol_error
);

  // Input register
  logic    response_valid_r;
  axi_id_t response_id_r;
  logic    response_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      response_valid_r <= 1'b0;
    end else begin
      response_valid_r <= i_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid) begin
      response_id_r <= i_bid;
      response_error_r <= i_bresp[1];
    end
  end

  // The tracker looks the ID up while the response moves to the match register
  logic    match_valid_r;
  axi_id_t match_id_r;
  logic    match_error_r;

  assign o_lookup_id = response_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_valid_r <= 1'b0;
    end else begin
      match_valid_r <= response_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (response_valid_r) begin
      match_id_r    <= response_id_r;
      match_error_r <= response_error_r;
    end
  end

  // Match
  ctx_t        response_ctx;
  port_t       response_port;
  logic        response_hit;
  cpl_status_e response_status;

  assign response_ctx = match_id_r[AXI_ID_W-1:STREAM_W];
  assign response_port = port_t'(match_id_r[STREAM_W-1:0]);
  assign response_hit = match_valid_r && i_lookup_valid;
  assign o_advance = response_hit;

  always_comb begin
    if (i_ctx_stopped[response_ctx]) begin
      response_status = CPL_DISCARD;
    end else if (match_error_r) begin
      response_status = CPL_ERROR;
    end else begin
      response_status = CPL_OK;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_WR_STREAMS; p++) begin
      o_port_busy[p] = match_valid_r && response_port == port_t'(p);
    end
  end

  assign o_release_valid = response_hit;
  assign o_release_ctx = response_ctx;
  assign o_release_best_effort = i_lookup_best_effort;
  assign o_fault_valid = response_hit && response_status == CPL_ERROR;
  assign o_fault_ctx = response_ctx;
  assign o_fault_addr = {i_lookup_line, 5'b00000};

  // Completion registers
  logic    [NUM_WR_STREAMS-1:0] cpl_valid_r;
  wr_cpl_t [NUM_WR_STREAMS-1:0] cpl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_WR_STREAMS; p++) begin
        cpl_valid_r[p] <= (response_hit && response_port == port_t'(p)) ||
            (i_drop_valid && i_drop.port == port_t'(p));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_WR_STREAMS; p++) begin
      if (response_hit && response_port == port_t'(p)) begin
        cpl_r[p].ctx    <= response_ctx;
        cpl_r[p].tag    <= i_lookup_tag;
        cpl_r[p].status <= response_status;
      end else if (i_drop_valid && i_drop.port == port_t'(p)) begin
        cpl_r[p].ctx    <= i_drop.ctx;
        cpl_r[p].tag    <= i_drop.tag;
        cpl_r[p].status <= i_drop.status;
      end
    end
  end

  assign o_cpl_valid = cpl_valid_r & {NUM_WR_STREAMS{i_rst_n}};
  assign o_cpl = cpl_r;

  // Protocol errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_protocol_error <= 1'b0;
    end else begin
      o_protocol_error <= match_valid_r && !i_lookup_valid;
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_no_completion_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_valid |-> !(match_valid_r && response_port == i_drop.port));
`endif

endmodule
