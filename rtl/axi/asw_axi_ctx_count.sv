// Per-context byte counters, idle flags and per-unit pending and waiting flags of the AXI engine.
//
// Every accepted request stays open until its completion reaches the port, and a context is
// idle when none is open and no fault of it waits to be reported. The same requests are also
// counted per scheduler unit, from the unit of each port, and a second count per unit
// holds those not yet through their address handshake or dropped. Byte counts are taken from
// the issue events one cycle later, to keep the adders off the issue path.
module asw_axi_ctx_count
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // Requests presented and accepted at the ports
    input  logic    [  NUM_RD_PORTS-1:0]                   i_rd_present,
    input  logic    [  NUM_RD_PORTS-1:0]                   i_rd_accept,
    input  ctx_t    [  NUM_RD_PORTS-1:0]                   i_rd_accept_ctx,
    input  logic    [NUM_WR_STREAMS-1:0]                   i_wr_present,
    input  logic    [NUM_WR_STREAMS-1:0]                   i_wr_accept,
    input  ctx_t    [NUM_WR_STREAMS-1:0]                   i_wr_accept_ctx,
    // Completions delivered to the ports
    input  logic    [  NUM_RD_PORTS-1:0]                   i_rd_done,
    input  ctx_t    [  NUM_RD_PORTS-1:0]                   i_rd_done_ctx,
    input  logic    [NUM_WR_STREAMS-1:0]                   i_wr_done,
    input  ctx_t    [NUM_WR_STREAMS-1:0]                   i_wr_done_ctx,
    input  logic    [       NUM_CTX-1:0]                   i_fault_pending_nxt,
    // Bursts issued, and requests dropped, at the issue step
    input  logic                                           i_rd_issue,
    input  logic                                           i_rd_drop,
    input  port_t                                          i_rd_issue_port,
    input  ctx_t                                           i_rd_issue_ctx,
    input  logic    [         LEN_W-1:0]                   i_rd_issue_len,
    input  logic                                           i_wr_issue,
    input  logic                                           i_wr_drop,
    input  port_t                                          i_wr_issue_port,
    input  ctx_t                                           i_wr_issue_ctx,
    input  logic    [         LEN_W-1:0]                   i_wr_issue_len,
    // Address handshakes
    input  logic                                           i_ar_done,
    input  axi_id_t                                        i_ar_id,
    input  port_t                                          i_ar_port,
    input  logic                                           i_aw_done,
    input  axi_id_t                                        i_aw_id,
    output logic    [       NUM_CTX-1:0]                   o_ctx_idle,
    output logic    [     NUM_UNITS-1:0][     NUM_CTX-1:0] o_unit_pending,
    output logic    [     NUM_UNITS-1:0][     NUM_CTX-1:0] o_unit_waiting,
    output logic    [     NUM_UNITS-1:0][     NUM_CTX-1:0] o_unit_issued,
    output logic    [       NUM_CTX-1:0][BYTE_COUNT_W-1:0] o_ctx_bytes,
    output logic    [       NUM_CTX-1:0][BYTE_COUNT_W-1:0] o_flow_bytes
);

  typedef logic [OPEN_W-1:0] open_t;

  // Open requests
  open_t [NUM_CTX-1:0] rd_open_r;
  open_t [NUM_CTX-1:0] wr_open_r;
  open_t [NUM_CTX-1:0] rd_open_nxt;
  open_t [NUM_CTX-1:0] wr_open_nxt;

  typedef logic [3:0] port_count_t;

  port_count_t [NUM_CTX-1:0] rd_in;
  port_count_t [NUM_CTX-1:0] rd_out;
  port_count_t [NUM_CTX-1:0] wr_in;
  port_count_t [NUM_CTX-1:0] wr_out;

  always_comb begin
    logic [  NUM_RD_PORTS-1:0] rd_in_mask;
    logic [  NUM_RD_PORTS-1:0] rd_out_mask;
    logic [NUM_WR_STREAMS-1:0] wr_in_mask;
    logic [NUM_WR_STREAMS-1:0] wr_out_mask;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        rd_in_mask[p]  = i_rd_accept[p] && i_rd_accept_ctx[p] == ctx_t'(c);
        rd_out_mask[p] = i_rd_done[p] && i_rd_done_ctx[p] == ctx_t'(c);
      end
      for (int p = 0; p < NUM_WR_STREAMS; p++) begin
        wr_in_mask[p]  = i_wr_accept[p] && i_wr_accept_ctx[p] == ctx_t'(c);
        wr_out_mask[p] = i_wr_done[p] && i_wr_done_ctx[p] == ctx_t'(c);
      end
      rd_in[c] = port_count_t'($countones(rd_in_mask));
      rd_out[c] = port_count_t'($countones(rd_out_mask));
      wr_in[c] = port_count_t'($countones(wr_in_mask));
      wr_out[c] = port_count_t'($countones(wr_out_mask));
      rd_open_nxt[c] = rd_open_r[c] + open_t'(rd_in[c]) - open_t'(rd_out[c]);
      wr_open_nxt[c] = wr_open_r[c] + open_t'(wr_in[c]) - open_t'(wr_out[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r  <= '0;
      wr_open_r  <= '0;
      o_ctx_idle <= '0;
    end else begin
      rd_open_r <= rd_open_nxt;
      wr_open_r <= wr_open_nxt;
      for (int c = 0; c < NUM_CTX; c++) begin
        o_ctx_idle[c] <= rd_open_nxt[c] == '0 && wr_open_nxt[c] == '0 && !i_fault_pending_nxt[c];
      end
    end
  end

  // Open requests per unit
  typedef logic [UNIT_OPEN_W-1:0] unit_open_t;

  unit_open_t [NUM_UNITS-1:0][NUM_CTX-1:0] unit_open_r;
  unit_open_t [NUM_UNITS-1:0][NUM_CTX-1:0] unit_open_nxt;

  always_comb begin
    logic [  NUM_RD_PORTS-1:0] rd_in_mask;
    logic [  NUM_RD_PORTS-1:0] rd_out_mask;
    logic [NUM_WR_STREAMS-1:0] wr_in_mask;
    logic [NUM_WR_STREAMS-1:0] wr_out_mask;
    logic [     NUM_UNITS-1:0] port_units;
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int p = 0; p < NUM_RD_PORTS; p++) begin
          port_units = read_port_unit(p);
          rd_in_mask[p] = port_units[u] && i_rd_accept[p] && i_rd_accept_ctx[p] == ctx_t'(c);
          rd_out_mask[p] = port_units[u] && i_rd_done[p] && i_rd_done_ctx[p] == ctx_t'(c);
        end
        for (int p = 0; p < NUM_WR_STREAMS; p++) begin
          port_units = write_port_unit(p);
          wr_in_mask[p] = port_units[u] && i_wr_accept[p] && i_wr_accept_ctx[p] == ctx_t'(c);
          wr_out_mask[p] = port_units[u] && i_wr_done[p] && i_wr_done_ctx[p] == ctx_t'(c);
        end
        unit_open_nxt[u][c] =
            unit_open_r[u][c] + unit_open_t'($countones(rd_in_mask) + $countones(wr_in_mask)) -
            unit_open_t'($countones(rd_out_mask) + $countones(wr_out_mask));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_open_r    <= '0;
      o_unit_pending <= '0;
    end else begin
      unit_open_r <= unit_open_nxt;
      for (int u = 0; u < NUM_UNITS; u++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          o_unit_pending[u][c] <= unit_open_nxt[u][c] != '0;
        end
      end
    end
  end

  // Requests per unit not yet through their address handshake. A request leaves the count at
  // its AR or AW handshake, found from the port that the AR queue carries beside the ID (the
  // ID alone does not tell the pyramid from the depth unit) and from the AW ID, or when the
  // issue step drops it.
  typedef logic [UNIT_WAIT_W-1:0] unit_wait_t;

  unit_wait_t [NUM_UNITS-1:0][NUM_CTX-1:0]      unit_wait_r;
  unit_wait_t [NUM_UNITS-1:0][NUM_CTX-1:0]      unit_wait_nxt;
  logic       [NUM_UNITS-1:0][NUM_CTX-1:0][3:0] unit_wait_in;
  logic       [NUM_UNITS-1:0][NUM_CTX-1:0][2:0] unit_wait_out;
  logic       [NUM_UNITS-1:0][NUM_CTX-1:0]      unit_presented;
  logic       [NUM_UNITS-1:0][NUM_CTX-1:0]      unit_address_done;

  ctx_t                                         ar_ctx;
  ctx_t                                         aw_ctx;
  logic       [NUM_UNITS-1:0]                   ar_units;
  logic       [NUM_UNITS-1:0]                   aw_units;
  logic       [NUM_UNITS-1:0]                   rd_step_units;
  logic       [NUM_UNITS-1:0]                   wr_step_units;

  assign ar_ctx = ctx_t'(i_ar_id >> STREAM_W);
  assign aw_ctx = ctx_t'(i_aw_id >> STREAM_W);
  assign ar_units = read_port_unit(int'(i_ar_port));
  assign aw_units = write_port_unit(int'(i_aw_id[STREAM_W-1:0]));
  assign rd_step_units = read_port_unit(int'(i_rd_issue_port));
  assign wr_step_units = write_port_unit(int'(i_wr_issue_port));

  always_comb begin
    logic [  NUM_RD_PORTS-1:0] rd_in_mask;
    logic [NUM_WR_STREAMS-1:0] wr_in_mask;
    logic [               3:0] leave_mask;
    logic [     NUM_UNITS-1:0] port_units;
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        unit_presented[u][c] = 1'b0;
        for (int p = 0; p < NUM_RD_PORTS; p++) begin
          port_units = read_port_unit(p);
          rd_in_mask[p] = port_units[u] && i_rd_accept[p] && i_rd_accept_ctx[p] == ctx_t'(c);
          if (port_units[u] && i_rd_present[p] && i_rd_accept_ctx[p] == ctx_t'(c)) begin
            unit_presented[u][c] = 1'b1;
          end
        end
        for (int p = 0; p < NUM_WR_STREAMS; p++) begin
          port_units = write_port_unit(p);
          wr_in_mask[p] = port_units[u] && i_wr_accept[p] && i_wr_accept_ctx[p] == ctx_t'(c);
          if (port_units[u] && i_wr_present[p] && i_wr_accept_ctx[p] == ctx_t'(c)) begin
            unit_presented[u][c] = 1'b1;
          end
        end
        leave_mask[0] = i_ar_done && ar_units[u] && ar_ctx == ctx_t'(c);
        leave_mask[1] = i_aw_done && aw_units[u] && aw_ctx == ctx_t'(c);
        leave_mask[2] = i_rd_drop && rd_step_units[u] && i_rd_issue_ctx == ctx_t'(c);
        leave_mask[3] = i_wr_drop && wr_step_units[u] && i_wr_issue_ctx == ctx_t'(c);
        unit_address_done[u][c] = leave_mask[0] || leave_mask[1];
        unit_wait_in[u][c] = 4'($countones(rd_in_mask) + $countones(wr_in_mask));
        unit_wait_out[u][c] = 3'($countones(leave_mask));
        unit_wait_nxt[u][c] = unit_wait_r[u][c] + unit_wait_t'(unit_wait_in[u][c]) -
            unit_wait_t'(unit_wait_out[u][c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_wait_r    <= '0;
      o_unit_waiting <= '0;
      o_unit_issued  <= '0;
    end else begin
      unit_wait_r   <= unit_wait_nxt;
      o_unit_issued <= unit_address_done;
      for (int u = 0; u < NUM_UNITS; u++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          o_unit_waiting[u][c] <= unit_presented[u][c] || unit_wait_nxt[u][c] != '0;
        end
      end
    end
  end

  // Issue events, registered
  logic             rd_issue_r;
  logic             rd_issue_flow_r;
  ctx_t             rd_issue_ctx_r;
  logic [LEN_W-1:0] rd_issue_len_r;
  logic             wr_issue_r;
  logic             wr_issue_flow_r;
  ctx_t             wr_issue_ctx_r;
  logic [LEN_W-1:0] wr_issue_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_issue_r      <= 1'b0;
      rd_issue_flow_r <= 1'b0;
      rd_issue_ctx_r  <= '0;
      rd_issue_len_r  <= '0;
      wr_issue_r      <= 1'b0;
      wr_issue_flow_r <= 1'b0;
      wr_issue_ctx_r  <= '0;
      wr_issue_len_r  <= '0;
    end else begin
      rd_issue_r      <= i_rd_issue;
      rd_issue_flow_r <= rd_step_units[UNIT_FLOW];
      rd_issue_ctx_r  <= i_rd_issue_ctx;
      rd_issue_len_r  <= i_rd_issue_len;
      wr_issue_r      <= i_wr_issue;
      wr_issue_flow_r <= wr_step_units[UNIT_FLOW];
      wr_issue_ctx_r  <= i_wr_issue_ctx;
      wr_issue_len_r  <= i_wr_issue_len;
    end
  end

  // Byte counters, of every stream and of the flow unit's alone
  bytes_t [NUM_CTX-1:0] rd_bytes;
  bytes_t [NUM_CTX-1:0] wr_bytes;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      rd_bytes[c] = (rd_issue_r && rd_issue_ctx_r == ctx_t'(c)) ? burst_bytes(rd_issue_len_r) : '0;
      wr_bytes[c] = (wr_issue_r && wr_issue_ctx_r == ctx_t'(c)) ? burst_bytes(wr_issue_len_r) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctx_bytes  <= '0;
      o_flow_bytes <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        o_ctx_bytes[c] <= o_ctx_bytes[c] + BYTE_COUNT_W'(rd_bytes[c]) + BYTE_COUNT_W'(wr_bytes[c]);
        o_flow_bytes[c] <= o_flow_bytes[c] + (rd_issue_flow_r ? BYTE_COUNT_W'(rd_bytes[c]) : '0) +
            (wr_issue_flow_r ? BYTE_COUNT_W'(wr_bytes[c]) : '0);
      end
    end
  end

`ifndef SYNTHESIS
  // No completion without an open request
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_checks
    a_read_completion_was_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, rd_open_r[c]} + (OPEN_W + 1)'(rd_in[c]) >= (OPEN_W + 1)'(rd_out[c]));

    a_write_completion_was_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, wr_open_r[c]} + (OPEN_W + 1)'(wr_in[c]) >= (OPEN_W + 1)'(wr_out[c]));

    // A unit's open requests are part of its context's, and its waiting ones part of those
    for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
      a_unit_within_context :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (UNIT_OPEN_W + 1)'(unit_open_r[u][c]) <=
          (UNIT_OPEN_W + 1)'(rd_open_r[c]) + (UNIT_OPEN_W + 1)'(wr_open_r[c]));

      a_unit_waiting_within_open :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          UNIT_OPEN_W'(unit_wait_r[u][c]) <= unit_open_r[u][c]);

      a_unit_waiting_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          {1'b0, unit_wait_r[u][c]} + (UNIT_WAIT_W + 1)'(unit_wait_in[u][c]) >=
          (UNIT_WAIT_W + 1)'(unit_wait_out[u][c]));
    end
  end
`endif

endmodule
