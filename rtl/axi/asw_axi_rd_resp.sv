// Read response path of the AXI engine.
//
// R beats are registered, matched to the oldest read of their ID in the tracker over two
// cycles and passed to the port of the ID's stream, so a beat reaches its port three cycles
// after its handshake. On the stream that the pyramid and the depth unit share, the unit tag
// looked up beside the tracker picks the port. Completions of dropped reads wait in one holding register per port
// and go out in a cycle in which their port gets no beat.
module asw_axi_rd_resp
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // AXI R
    input  logic                         i_rvalid,
    input  axi_id_t                      i_rid,
    input  beat_t                        i_rdata,
    // OKAY and EXOKAY both count as success, so only bit 1 is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [             1:0] i_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_rlast,
    // Tracker
    output axi_id_t                      o_lookup_id,
    input  logic                         i_lookup_valid,
    input  tag_t                         i_lookup_tag,
    input  logic                         i_lookup_best_effort,
    input  line_t                        i_lookup_line,
    input  logic                         i_lookup_last,
    output logic                         o_advance,
    // Unit tag of the beat in the match cycle, and the pop of its read
    input  logic                         i_route_depth,
    output logic                         o_route_pop,
    output ctx_t                         o_route_pop_ctx,
    input  logic      [     NUM_CTX-1:0] i_ctx_stopped,
    // Dropped reads
    input  logic                         i_drop_valid,
    output logic                         o_drop_ready,
    input  drop_cpl_t                    i_drop,
    // Ports
    output logic      [NUM_RD_PORTS-1:0] o_cpl_valid,
    output rd_cpl_t   [NUM_RD_PORTS-1:0] o_cpl,
    // Last beat matched
    output logic                         o_release_valid,
    output ctx_t                         o_release_ctx,
    output logic                         o_release_best_effort,
    // Error response
    output logic                         o_fault_valid,
    output ctx_t                         o_fault_ctx,
    output addr_t                        o_fault_addr,
    output logic                         o_protocol_error
);

  typedef struct packed {
    ctx_t        ctx;
    tag_t        tag;
    logic        last;
    cpl_status_e status;
  } cpl_head_t;

  // Input register
  logic    beat_valid_r;
  axi_id_t beat_id_r;
  beat_t   beat_data_r;
  logic    beat_error_r;
  logic    beat_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid) begin
      beat_id_r <= i_rid;
      beat_data_r <= i_rdata;
      beat_error_r <= i_rresp[1];
      beat_last_r <= i_rlast;
    end
  end

  // The tracker looks the ID up while the beat moves to the match register
  logic    match_valid_r;
  axi_id_t match_id_r;
  beat_t   match_data_r;
  logic    match_error_r;
  logic    match_last_r;

  assign o_lookup_id = beat_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_valid_r <= 1'b0;
    end else begin
      match_valid_r <= beat_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      match_id_r <= beat_id_r;
      match_data_r <= beat_data_r;
      match_error_r <= beat_error_r;
      match_last_r <= beat_last_r;
    end
  end

  // Match
  ctx_t                       beat_ctx;
  logic        [STREAM_W-1:0] beat_stream;
  logic                       beat_shared;
  port_t                      beat_port;
  logic                       beat_hit;
  cpl_status_e                beat_status;

  assign beat_ctx = match_id_r[AXI_ID_W-1:STREAM_W];
  assign beat_stream = match_id_r[STREAM_W-1:0];
  assign beat_shared = beat_stream == STREAM_W'(RS_DEPTH);
  assign beat_port = (beat_shared && i_route_depth) ? port_t'(RP_DEPTH) : port_t'(beat_stream);
  assign beat_hit = match_valid_r && i_lookup_valid;
  assign o_advance = beat_hit;
  assign o_route_pop = beat_hit && beat_shared && i_lookup_last;
  assign o_route_pop_ctx = beat_ctx;

  always_comb begin
    if (i_ctx_stopped[beat_ctx]) begin
      beat_status = CPL_DISCARD;
    end else if (match_error_r) begin
      beat_status = CPL_ERROR;
    end else begin
      beat_status = CPL_OK;
    end
  end

  assign o_release_valid = beat_hit && i_lookup_last;
  assign o_release_ctx = beat_ctx;
  assign o_release_best_effort = i_lookup_best_effort;
  assign o_fault_valid = beat_hit && beat_status == CPL_ERROR;
  assign o_fault_ctx = beat_ctx;
  assign o_fault_addr = {i_lookup_line, 5'b00000};

  // Holding registers for dropped reads
  logic      [NUM_RD_PORTS-1:0] hold_valid_r;
  cpl_head_t [NUM_RD_PORTS-1:0] hold_r;
  logic      [NUM_RD_PORTS-1:0] port_busy;
  logic      [NUM_RD_PORTS-1:0] hold_emit;
  logic      [NUM_RD_PORTS-1:0] drop_port;
  logic                         drop_take;

  // The drop's port is decoded rather than used as an index, because nine ports leave port
  // numbers past the end of the arrays
  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      port_busy[p] = match_valid_r && beat_port == port_t'(p);
      hold_emit[p] = hold_valid_r[p] && !port_busy[p];
      drop_port[p] = i_drop.port == port_t'(p);
    end
  end

  assign o_drop_ready = (drop_port & hold_valid_r & ~hold_emit) == '0;
  assign drop_take = i_drop_valid && o_drop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (drop_take && drop_port[p]) begin
          hold_valid_r[p] <= 1'b1;
        end else if (hold_emit[p]) begin
          hold_valid_r[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (drop_take && drop_port[p]) begin
        hold_r[p].ctx    <= i_drop.ctx;
        hold_r[p].tag    <= i_drop.tag;
        hold_r[p].last   <= 1'b1;
        hold_r[p].status <= i_drop.status;
      end
    end
  end

  // Completion registers, with one data register shared by all ports
  logic      [NUM_RD_PORTS-1:0] cpl_valid_r;
  cpl_head_t [NUM_RD_PORTS-1:0] cpl_head_r;
  beat_t                        cpl_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        cpl_valid_r[p] <= (beat_hit && beat_port == port_t'(p)) || hold_emit[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_hit) cpl_data_r <= match_data_r;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (beat_hit && beat_port == port_t'(p)) begin
        cpl_head_r[p].ctx    <= beat_ctx;
        cpl_head_r[p].tag    <= i_lookup_tag;
        cpl_head_r[p].last   <= i_lookup_last;
        cpl_head_r[p].status <= beat_status;
      end else if (hold_emit[p]) begin
        cpl_head_r[p] <= hold_r[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      o_cpl_valid[p]  = cpl_valid_r[p] && i_rst_n;
      o_cpl[p].ctx    = cpl_head_r[p].ctx;
      o_cpl[p].tag    = cpl_head_r[p].tag;
      o_cpl[p].data   = cpl_data_r;
      o_cpl[p].last   = cpl_head_r[p].last;
      o_cpl[p].status = cpl_head_r[p].status;
    end
  end

  // Protocol errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_protocol_error <= 1'b0;
    end else begin
      o_protocol_error <= match_valid_r && (!i_lookup_valid || match_last_r != i_lookup_last);
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_hold_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r[0] && port_busy[0] |=> hold_valid_r[0]);

  a_drop_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_take |-> i_drop.status != CPL_OK);
`endif

endmodule
