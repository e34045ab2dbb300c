// Fence counters, signal retire in ring order and fence write-back on write stream 0.
// Each context keeps its signalling jobs in ring order. The oldest retires once its slot reports
// the job finished: FENCE increments and a write of the new value is queued. Writes of a context
// go out one at a time, and EVENT.FENCE follows the acknowledgement when the job asked for it.
module asw_cmd_fence
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_cmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_commit,
    input decoded_t i_decoded,

    input logic [NUM_CTX-1:0] i_stop,
    input logic [NUM_CTX-1:0] i_ctx_reset,

    input  logic  [NUM_UNITS-1:0][NUM_CTX-1:0] i_slot_finished,
    input  logic  [NUM_UNITS-1:0][NUM_CTX-1:0] i_slot_failed,
    output logic  [  NUM_CTX-1:0]              o_retire,
    output unit_e [  NUM_CTX-1:0]              o_retire_unit,

    input addr_t [NUM_CTX-1:0] i_fence_addr,
    input logic  [NUM_CTX-1:0] i_wr_eligible,

    // Write port, stream 0
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output mem_req_t o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_cpl_valid,
    input  wr_cpl_t  i_wr_cpl,

    output logic [NUM_CTX-1:0][31:0] o_fence,
    output logic [NUM_CTX-1:0]       o_fence_event,
    output logic [NUM_CTX-1:0]       o_work,
    output logic [NUM_CTX-1:0]       o_outstanding
);

  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int WB_COUNT_W = $clog2(WRITEBACK_DEPTH + 1);
  localparam int LANE_W = $clog2(AXI_DATA_W / 32);

  typedef struct packed {
    unit_e unit;
    logic  irq_enable;
  } order_entry_t;

  typedef struct packed {
    logic [31:0] value;
    logic        irq_enable;
  } writeback_t;

  order_entry_t [NUM_CTX-1:0][    ORDER_DEPTH-1:0] order_r;
  logic         [NUM_CTX-1:0][  ORDER_COUNT_W-1:0] order_count_r;
  writeback_t   [NUM_CTX-1:0][WRITEBACK_DEPTH-1:0] writeback_r;
  logic         [NUM_CTX-1:0][     WB_COUNT_W-1:0] writeback_count_r;
  logic         [NUM_CTX-1:0]                      inflight_r;
  logic         [NUM_CTX-1:0][               31:0] fence_r;
  logic         [NUM_CTX-1:0]                      event_r;
  logic                                            beat_pending_r;
  wr_beat_t                                        beat_r;

  logic         [NUM_CTX-1:0]                      push;
  logic         [NUM_CTX-1:0]                      retire;
  logic         [NUM_CTX-1:0]                      retire_failed;
  logic         [NUM_CTX-1:0]                      head_finished;
  unit_e        [NUM_CTX-1:0]                      head_unit;
  logic         [NUM_CTX-1:0][      NUM_UNITS-1:0] failed_by_unit;
  logic         [NUM_CTX-1:0][      NUM_UNITS-1:0] finished_by_unit;
  logic         [NUM_CTX-1:0]                      request;
  logic         [NUM_CTX-1:0]                      grant;
  ctx_t                                            grant_index;
  logic                                            accept;
  logic         [NUM_CTX-1:0]                      cpl_hit;
  logic         [ LANE_W-1:0]                      lane;

  // Retire of the oldest signalling job
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      push[c] = i_commit && i_decoded.signal_enable && i_decoded.ctx == CTX_W'(c);
      head_unit[c] = order_r[c][0].unit;
      for (int u = 0; u < NUM_UNITS; u++) begin
        failed_by_unit[c][u]   = i_slot_failed[u][c];
        finished_by_unit[c][u] = i_slot_finished[u][c];
      end
      retire_failed[c] = unit_bit(failed_by_unit[c], head_unit[c]);
      head_finished[c] = unit_bit(finished_by_unit[c], head_unit[c]);
      retire[c] = order_count_r[c] != '0 && !i_stop[c] && head_finished[c]
          && (retire_failed[c] || writeback_count_r[c] != WB_COUNT_W'(WRITEBACK_DEPTH));
      cpl_hit[c] = i_wr_cpl_valid && i_wr_cpl.ctx == CTX_W'(c);
    end
  end

  assign o_retire = retire;
  assign o_retire_unit = head_unit;

  // Write port
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      request[c] = writeback_count_r[c] != '0 && !inflight_r[c] && !i_stop[c]
          && i_wr_eligible[c] && !beat_pending_r;
    end
  end

  asw_rr_arb #(
      .N(NUM_CTX)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (request),
      .i_advance    (accept),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  assign o_wr_req_valid = request != '0 && i_rst_n;
  assign accept = o_wr_req_valid && i_wr_req_ready;
  assign lane = i_fence_addr[grant_index][2+:LANE_W];

  always_comb begin
    o_wr_req = '0;
    o_wr_req.ctx = grant_index;
    o_wr_req.addr = {i_fence_addr[grant_index][ADDR_W-1:5], 5'd0};
    o_wr_req.len = '0;
    o_wr_req.tag = TAG_W'(grant_index);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_pending_r <= 1'b0;
      beat_r <= '0;
    end else begin
      if (accept) begin
        beat_pending_r <= 1'b1;
        beat_r.data <= AXI_DATA_W'(writeback_r[grant_index][0].value) << (32 * lane);
        beat_r.strobe <= AXI_STRB_W'(4'hF) << (4 * lane);
        beat_r.last <= 1'b1;
      end else if (i_wr_beat_ready) begin
        beat_pending_r <= 1'b0;
      end
    end
  end

  assign o_wr_beat_valid = beat_pending_r && i_rst_n;
  assign o_wr_beat = beat_r;

  // Per-context queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_r <= '0;
      order_count_r <= '0;
      writeback_r <= '0;
      writeback_count_r <= '0;
      inflight_r <= '0;
      fence_r <= '0;
      event_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        automatic logic [ORDER_COUNT_W-1:0] order_count = order_count_r[c];
        automatic logic [WB_COUNT_W-1:0] writeback_count = writeback_count_r[c];
        automatic logic inflight = inflight_r[c];
        automatic order_entry_t [ORDER_DEPTH-1:0] order = order_r[c];
        automatic writeback_t [WRITEBACK_DEPTH-1:0] writeback = writeback_r[c];

        event_r[c] <= 1'b0;

        // Signal order: pop the retired head, then append a new signalling job
        if (retire[c]) begin
          for (int e = 0; e < ORDER_DEPTH - 1; e++) order[e] = order[e+1];
          order_count = order_count - 1'b1;
        end
        if (push[c]) begin
          order[order_count[$clog2(ORDER_DEPTH)-1:0]].unit = i_decoded.unit;
          order[order_count[$clog2(ORDER_DEPTH)-1:0]].irq_enable = i_decoded.irq_enable;
          order_count = order_count + 1'b1;
        end

        // Write-backs: an acknowledged head leaves, a retire appends the new value. A
        // discard of a running context is the engine's bounce, so the head is written again.
        if (cpl_hit[c]) begin
          if (i_wr_cpl.status == CPL_OK && writeback[0].irq_enable && !i_stop[c]) begin
            event_r[c] <= 1'b1;
          end
          if (i_wr_cpl.status != CPL_DISCARD || i_stop[c]) begin
            for (int e = 0; e < WRITEBACK_DEPTH - 1; e++) writeback[e] = writeback[e+1];
            writeback_count = writeback_count - 1'b1;
          end
          inflight = 1'b0;
        end
        if (accept && grant[c]) inflight = 1'b1;
        if (retire[c] && !retire_failed[c]) begin
          writeback[writeback_count[$clog2(WRITEBACK_DEPTH)-1:0]].value = fence_r[c] + 1'b1;
          writeback[writeback_count[$clog2(WRITEBACK_DEPTH)-1:0]].irq_enable =
              order_r[c][0].irq_enable;
          writeback_count = writeback_count + 1'b1;
          fence_r[c] <= fence_r[c] + 1'b1;
        end

        // A stop keeps only the write already on its way
        if (i_stop[c]) begin
          order_count = '0;
          writeback_count = inflight ? WB_COUNT_W'(1) : '0;
        end

        order_r[c] <= order;
        order_count_r[c] <= order_count;
        writeback_r[c] <= writeback;
        writeback_count_r[c] <= writeback_count;
        inflight_r[c] <= inflight;

        if (i_ctx_reset[c]) begin
          order_count_r[c] <= '0;
          writeback_count_r[c] <= '0;
          inflight_r[c] <= 1'b0;
          fence_r[c] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_work[c] = order_count_r[c] != '0 || writeback_count_r[c] != '0 || inflight_r[c];
      o_outstanding[c] = inflight_r[c];
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_decoded.wait_enable, i_decoded.wait_value, i_decoded.deadline,
      i_decoded.strip_interval, i_decoded.num_segments, i_decoded.words, i_wr_cpl.tag};

  assign o_fence = fence_r;
  assign o_fence_event = event_r;

`ifndef SYNTHESIS
  // The beat follows its request before the next request is made
  a_beat_before_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_beat_valid |-> !o_wr_req_valid);

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));

  a_request_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> i_wr_eligible[o_wr_req.ctx] && !i_stop[o_wr_req.ctx]);

  a_cpl_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_cpl_valid |-> inflight_r[i_wr_cpl.ctx]);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_queue_checks
    a_order_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push[c] && !retire[c] |-> order_count_r[c] != ORDER_COUNT_W'(ORDER_DEPTH));

    a_writeback_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        writeback_count_r[c] <= WB_COUNT_W'(WRITEBACK_DEPTH));

    a_inflight_is_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_r[c] |-> writeback_count_r[c] != '0);

    // A bounced write stays at the head of its queue and is requested again
    a_bounce_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cpl_hit[c] && i_wr_cpl.status == CPL_DISCARD && !i_stop[c] && !i_ctx_reset[c]
        |=> !inflight_r[c] && writeback_count_r[c] >= $past(
        writeback_count_r[c]
    ));

    a_fence_steps_by_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_ctx_reset[c] |=> fence_r[c] == $past(
        fence_r[c]
    ) || fence_r[c] == $past(
        fence_r[c]
    ) + 32'd1);
  end
`endif

endmodule
