// Strip completion tracker of the strip writer. Each context keeps a ring of
// strip records in arrival order. A record counts the segments of its strip
// that were closed and have not yet been dropped or acknowledged, and it
// notes dropped pixels and failed bursts. Once the strip's last beat has
// arrived and the count is zero, the oldest record of the context completes.
module asw_out_tracker
  import asw_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter  int NUM_STRIPS = 4,
    parameter  int COUNT_W    = 5,
    localparam int RECORD_W   = $clog2(NUM_STRIPS)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic          [ NUM_CTX-1:0] i_stop,
    input  ctx_t                         i_pixel_ctx,
    output logic                         o_pixel_room,
    output logic          [RECORD_W-1:0] o_pixel_record,
    input  logic                         i_pixel_accept,
    input  logic                         i_pixel_drop,
    input  logic                         i_segment_close,
    input  logic                         i_strip_last,
    input  seg_index_t                   i_strip,
    input  logic                         i_segment_drop_valid,
    input  ctx_t                         i_segment_drop_ctx,
    input  logic          [RECORD_W-1:0] i_segment_drop_record,
    input  logic                         i_cut_drop_valid,
    input  ctx_t                         i_cut_drop_ctx,
    input  logic          [RECORD_W-1:0] i_cut_drop_record,
    input  logic          [ COUNT_W-1:0] i_cut_drop_count,
    input  logic                         i_append_drop_valid,
    input  ctx_t                         i_append_drop_ctx,
    input  logic          [RECORD_W-1:0] i_append_drop_record,
    input  logic                         i_burst_done_valid,
    input  ctx_t                         i_burst_done_ctx,
    input  logic          [RECORD_W-1:0] i_burst_done_record,
    input  logic                         i_burst_failed,
    output logic                         o_complete_valid,
    output seg_complete_t                o_complete,
    output logic          [ NUM_CTX-1:0] o_ctx_held
);

  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [RECORD_W:0] pointer_t;
  typedef logic [COUNT_W-1:0] count_t;

  pointer_t                    head_r     [NUM_CTX];
  pointer_t                    tail_r     [NUM_CTX];
  logic       [   NUM_CTX-1:0] open_r;
  logic       [   NUM_CTX-1:0] stop_r;
  seg_index_t                  strip_r    [NUM_CTX] [NUM_STRIPS];
  count_t                      count_r    [NUM_CTX] [NUM_STRIPS];
  logic       [NUM_STRIPS-1:0] closed_r   [NUM_CTX];
  logic       [NUM_STRIPS-1:0] failed_r   [NUM_CTX];
  logic       [NUM_STRIPS-1:0] dropped_r  [NUM_CTX];

  // Record of the arriving beat
  pointer_t                    occupancy  [NUM_CTX];
  pointer_t                    pixel_tail;
  logic                        pixel_open;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) occupancy[ctx] = tail_r[ctx] - head_r[ctx];
  end

  assign pixel_tail     = tail_r[i_pixel_ctx];
  assign pixel_open     = open_r[i_pixel_ctx];
  assign o_pixel_room   = pixel_open || occupancy[i_pixel_ctx] != pointer_t'(NUM_STRIPS);
  assign o_pixel_record = pixel_open ? record_t'(pixel_tail - 1'b1) : record_t'(pixel_tail);

  // Oldest record of each context ready to complete
  logic    [NUM_CTX-1:0] ready;
  logic    [NUM_CTX-1:0] retire;
  ctx_t                  retire_ctx;
  record_t               head_record[NUM_CTX];
  record_t               open_record[NUM_CTX];
  logic    [NUM_CTX-1:0] stop_fall;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      head_record[ctx] = record_t'(head_r[ctx]);
      open_record[ctx] = record_t'(tail_r[ctx] - 1'b1);
      ready[ctx] = head_r[ctx] != tail_r[ctx] && closed_r[ctx][head_record[ctx]]
          && count_r[ctx][head_record[ctx]] == '0;
    end
  end

  assign stop_fall = stop_r & ~i_stop;

  asw_rr_arb #(
      .N(NUM_CTX)
  ) u_retire_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (ready),
      .i_advance    (1'b1),
      .o_grant      (retire),
      .o_grant_index(retire_ctx)
  );

  // Ring pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        head_r[ctx] <= '0;
        tail_r[ctx] <= '0;
      end
      open_r <= '0;
      stop_r <= '0;
    end else begin
      stop_r <= i_stop;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (retire[ctx]) head_r[ctx] <= head_r[ctx] + 1'b1;
        if (i_pixel_accept && i_pixel_ctx == CTX_W'(ctx)) begin
          if (!open_r[ctx]) tail_r[ctx] <= tail_r[ctx] + 1'b1;
          open_r[ctx] <= !i_strip_last;
        end
      end
    end
  end

  // Record contents
  logic [NUM_CTX-1:0][NUM_STRIPS-1:0] pixel_hit;
  logic [NUM_CTX-1:0][NUM_STRIPS-1:0] drop_hit;
  logic [NUM_CTX-1:0][NUM_STRIPS-1:0] cut_hit;
  logic [NUM_CTX-1:0][NUM_STRIPS-1:0] append_hit;
  logic [NUM_CTX-1:0][NUM_STRIPS-1:0] done_hit;
  logic [NUM_CTX-1:0][NUM_STRIPS-1:0] clear;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int record = 0; record < NUM_STRIPS; record++) begin
        pixel_hit[ctx][record] = i_pixel_accept && i_pixel_ctx == CTX_W'(ctx)
            && o_pixel_record == RECORD_W'(record);
        drop_hit[ctx][record] = i_segment_drop_valid && i_segment_drop_ctx == CTX_W'(ctx)
            && i_segment_drop_record == RECORD_W'(record);
        cut_hit[ctx][record] = i_cut_drop_valid && i_cut_drop_ctx == CTX_W'(ctx)
            && i_cut_drop_record == RECORD_W'(record);
        append_hit[ctx][record] = i_append_drop_valid && i_append_drop_ctx == CTX_W'(ctx)
            && i_append_drop_record == RECORD_W'(record);
        done_hit[ctx][record] = i_burst_done_valid && i_burst_done_ctx == CTX_W'(ctx)
            && i_burst_done_record == RECORD_W'(record);
        // A context reset starts its open strip afresh, because that strip was
        // stopped in the warp and never delivers its last beat
        clear[ctx][record] = (retire[ctx] && head_record[ctx] == RECORD_W'(record))
            || (stop_fall[ctx] && open_r[ctx] && open_record[ctx] == RECORD_W'(record));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int record = 0; record < NUM_STRIPS; record++) begin
          count_r[ctx][record] <= '0;
        end
        closed_r[ctx]  <= '0;
        failed_r[ctx]  <= '0;
        dropped_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int record = 0; record < NUM_STRIPS; record++) begin
          count_r[ctx][record] <= count_r[ctx][record]
              + count_t'(pixel_hit[ctx][record] && i_segment_close)
              - count_t'(drop_hit[ctx][record]) - count_t'(done_hit[ctx][record])
              - count_t'(append_hit[ctx][record]) - (cut_hit[ctx][record] ? i_cut_drop_count : '0);
          closed_r[ctx][record] <= (closed_r[ctx][record] && !clear[ctx][record])
              || (pixel_hit[ctx][record] && i_strip_last);
          failed_r[ctx][record] <= (failed_r[ctx][record] && !clear[ctx][record])
              || (done_hit[ctx][record] && i_burst_failed);
          dropped_r[ctx][record] <= (dropped_r[ctx][record] && !clear[ctx][record])
              || (pixel_hit[ctx][record] && i_pixel_drop) || drop_hit[ctx][record];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int record = 0; record < NUM_STRIPS; record++) begin
        if (pixel_hit[ctx][record] && i_strip_last) strip_r[ctx][record] <= i_strip;
      end
    end
  end

  // Completion
  logic          complete_valid_r;
  seg_complete_t complete_r;
  seg_status_e   retire_status;
  record_t       retire_record;

  assign retire_record = head_record[retire_ctx];

  always_comb begin
    if (failed_r[retire_ctx][retire_record]) begin
      retire_status = SEG_ERROR;
    end else if (dropped_r[retire_ctx][retire_record]) begin
      retire_status = SEG_STOPPED;
    end else begin
      retire_status = SEG_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_valid_r <= 1'b0;
    end else begin
      complete_valid_r <= ready != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    complete_r <= '{
        ctx: retire_ctx,
        index: strip_r[retire_ctx][retire_record],
        status: retire_status
    };
  end

  assign o_complete_valid = complete_valid_r;
  assign o_complete       = complete_r;

  // Contexts with a segment not yet acknowledged or a strip not yet retired.
  // The completion register needs no term of its own, because the strip was
  // still closed in the cycle before it is sent.
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_ctx_held[ctx] = closed_r[ctx] != '0;
      for (int record = 0; record < NUM_STRIPS; record++) begin
        if (count_r[ctx][record] != '0) o_ctx_held[ctx] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Count bounds and record use
  logic count_underflow;
  logic count_overflow;
  logic hit_outside_ring;
  logic closed_outside_ring;

  always_comb begin
    count_underflow     = 1'b0;
    count_overflow      = 1'b0;
    hit_outside_ring    = 1'b0;
    closed_outside_ring = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int record = 0; record < NUM_STRIPS; record++) begin
        if (32'(drop_hit[ctx][record]) + 32'(done_hit[ctx][record])
            + 32'(append_hit[ctx][record])
            + (cut_hit[ctx][record] ? 32'(i_cut_drop_count) : 0) > 32'(count_r[ctx][record])) begin
          count_underflow = 1'b1;
        end
        if (pixel_hit[ctx][record] && i_segment_close && count_r[ctx][record] == '1) begin
          count_overflow = 1'b1;
        end
        if ((drop_hit[ctx][record] || done_hit[ctx][record] || cut_hit[ctx][record]
            || append_hit[ctx][record])
            && pointer_t'(record_t'(RECORD_W'(record) - head_record[ctx])) >= occupancy[ctx]) begin
          hit_outside_ring = 1'b1;
        end
        if (closed_r[ctx][record]
            && pointer_t'(record_t'(RECORD_W'(record) - head_record[ctx])) >= occupancy[ctx]) begin
          closed_outside_ring = 1'b1;
        end
      end
    end
  end

  a_count_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_underflow);

  a_count_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_overflow);

  a_hit_inside_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hit_outside_ring);

  // A stale closed bit would hold o_ctx_held high for good
  a_closed_inside_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !closed_outside_ring);

  a_accept_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pixel_accept |-> o_pixel_room);

  a_ring_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pixel_accept |-> 32'(occupancy[i_pixel_ctx]) <= NUM_STRIPS);

  a_drop_only_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_segment_drop_valid |-> i_stop[i_segment_drop_ctx]);

  // A given-up strip is the newest of its context. Its last beat has not
  // arrived, unless a stop let it in after the give-up.
  a_cut_open_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut_drop_valid |-> (open_r[i_cut_drop_ctx] || i_stop[i_cut_drop_ctx])
      && i_cut_drop_record == open_record[i_cut_drop_ctx]);

  a_append_drop_open_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_drop_valid |-> (open_r[i_append_drop_ctx] || i_stop[i_append_drop_ctx])
      && i_append_drop_record == open_record[i_append_drop_ctx]);

  a_retire_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retire));

  // A context is reset only once nothing of its open strip is in flight
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_reset_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stop_fall[ctx] && open_r[ctx] |-> count_r[ctx][open_record[ctx]] == '0);
  end
`endif

endmodule
