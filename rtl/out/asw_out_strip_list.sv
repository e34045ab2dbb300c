// Buffer lists of the strip writer. Each context keeps its closed segments in
// close order as a list linked through the buffers, and the issue stage takes
// the head of the list that its round robin picks. A given-up or dropped
// strip's segments are the last of their context's list and are cut off its
// end in one cycle, and one that leaves the address stages then is dropped.
module asw_out_strip_list
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int NUM_BUFFERS = 8,
    parameter int NUM_STRIPS  = 4
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_close,
    input  logic       [    $clog2(NUM_BUFFERS)-1:0] i_close_buffer,
    input  seg_index_t                               i_close_strip,
    input  logic                                     i_close_strip_last,
    input  logic                                     i_append,
    input  logic       [    $clog2(NUM_BUFFERS)-1:0] i_append_buffer,
    input  ctx_t                                     i_append_ctx,
    input  addr_t                                    i_append_addr,
    input  logic       [                  LEN_W-1:0] i_append_len,
    input  logic       [     $clog2(NUM_STRIPS)-1:0] i_append_record,
    input  logic                                     i_give_up_valid,
    input  ctx_t                                     i_give_up_ctx,
    input  seg_index_t                               i_give_up_strip,
    input  logic                                     i_cut,
    input  ctx_t                                     i_cut_ctx,
    input  seg_index_t                               i_cut_strip,
    input  logic                                     i_pick,
    input  logic       [                NUM_CTX-1:0] i_pick_grant,
    input  ctx_t                                     i_pick_ctx,
    input  logic       [    $clog2(NUM_BUFFERS)-1:0] i_request_buffer,
    output logic       [                NUM_CTX-1:0] o_list_valid,
    output logic       [                NUM_CTX-1:0] o_cut_hold,
    output logic       [            NUM_BUFFERS-1:0] o_cut_mask,
    output logic                                     o_append_drop,
    output logic       [    $clog2(NUM_BUFFERS)-1:0] o_head_buffer,
    output ctx_t                                     o_head_ctx,
    output addr_t                                    o_head_addr,
    output logic       [                  LEN_W-1:0] o_head_len,
    output logic       [     $clog2(NUM_STRIPS)-1:0] o_head_record,
    output seg_index_t                               o_head_strip,
    output seg_index_t                               o_request_strip,
    output logic                                     o_request_strip_last,
    output logic                                     o_cut_drop_valid,
    output ctx_t                                     o_cut_drop_ctx,
    output logic       [     $clog2(NUM_STRIPS)-1:0] o_cut_drop_record,
    output logic       [$clog2(NUM_BUFFERS+1)+1-1:0] o_cut_drop_count,
    output logic                                     o_append_drop_valid,
    output ctx_t                                     o_append_drop_ctx,
    output logic       [     $clog2(NUM_STRIPS)-1:0] o_append_drop_record,
    // Read only by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [            NUM_BUFFERS-1:0] i_buffer_free,
    input  logic       [                NUM_CTX-1:0] i_ctx_pending
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int RECORD_W = $clog2(NUM_STRIPS);
  localparam int DROP_COUNT_W = $clog2(NUM_BUFFERS + 1) + 1;

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [RECORD_W-1:0] record_t;

  // Closed segment waiting in its context's list
  typedef struct packed {
    ctx_t             ctx;
    addr_t            addr;
    logic [LEN_W-1:0] len;
    record_t          record;
  } segment_entry_t;

  // Strip of each closed segment, and the give-up that drops a segment
  // still in the address stages instead of listing it
  seg_index_t                   segment_strip_r      [NUM_BUFFERS];
  logic       [NUM_BUFFERS-1:0] segment_strip_last_r;
  logic                         append_drop;
  logic                         list_append;

  always_ff @(posedge i_clk) begin
    if (i_close) begin
      segment_strip_r[i_close_buffer]      <= i_close_strip;
      segment_strip_last_r[i_close_buffer] <= i_close_strip_last;
    end
  end

  // The cut follows the give-up by a cycle, so a give-up that ends in that
  // cycle still drops the segment as the cut would have
  assign append_drop = i_append && ((i_give_up_valid && i_append_ctx == i_give_up_ctx
      && segment_strip_r[i_append_buffer] == i_give_up_strip)
      || (i_cut && i_append_ctx == i_cut_ctx && segment_strip_r[i_append_buffer] == i_cut_strip));
  assign list_append = i_append && !append_drop;

  // Burst address, stored with the buffer as it joins its list
  segment_entry_t entry_r[NUM_BUFFERS];

  always_ff @(posedge i_clk) begin
    if (i_append) begin
      entry_r[i_append_buffer] <= '{
          ctx: i_append_ctx,
          addr: i_append_addr,
          len: i_append_len,
          record: i_append_record
      };
    end
  end

  // Buffer lists, one per context in close order
  logic           [    NUM_CTX-1:0] list_valid_r;
  buffer_t                          list_head_r    [    NUM_CTX];
  buffer_t                          list_tail_r    [    NUM_CTX];
  buffer_t                          list_next_r    [NUM_BUFFERS];
  logic           [NUM_BUFFERS-1:0] listed_r;
  logic           [    NUM_CTX-1:0] cut_hold;
  logic           [NUM_BUFFERS-1:0] cut_mask;
  logic                             cut_keep_valid;
  buffer_t                          cut_keep;
  buffer_t                          head_buffer;
  segment_entry_t                   head_entry;

  assign head_buffer = list_head_r[i_pick_ctx];
  assign head_entry  = entry_r[head_buffer];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (list_append && i_append_ctx == CTX_W'(ctx)) begin
          list_valid_r[ctx] <= 1'b1;
        end else if (i_pick_grant[ctx] && list_head_r[ctx] == list_tail_r[ctx]) begin
          list_valid_r[ctx] <= 1'b0;
        end else if (cut_hold[ctx] && cut_mask != '0 && !cut_keep_valid) begin
          list_valid_r[ctx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (cut_hold[ctx] && cut_keep_valid) begin
        list_tail_r[ctx] <= cut_keep;
      end else if (list_append && i_append_ctx == CTX_W'(ctx)) begin
        list_tail_r[ctx] <= i_append_buffer;
        if (!list_valid_r[ctx] || (i_pick_grant[ctx] && list_head_r[ctx] == list_tail_r[ctx])) begin
          list_head_r[ctx] <= i_append_buffer;
        end else if (i_pick_grant[ctx]) begin
          list_head_r[ctx] <= list_next_r[list_head_r[ctx]];
        end
      end else if (i_pick_grant[ctx]) begin
        list_head_r[ctx] <= list_next_r[list_head_r[ctx]];
      end
    end
    if (list_append && list_valid_r[i_append_ctx]) begin
      list_next_r[list_tail_r[i_append_ctx]] <= i_append_buffer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
        if (list_append && i_append_buffer == BUFFER_W'(buffer)) begin
          listed_r[buffer] <= 1'b1;
        end else if ((i_pick && head_buffer == BUFFER_W'(buffer)) || cut_mask[buffer]) begin
          listed_r[buffer] <= 1'b0;
        end
      end
    end
  end

  // Cut of a given-up or dropped strip. Its listed segments are the last ones
  // of its context, because the strip's beats arrive after those of its
  // earlier strips. In the cycle of the cut they are cut off the list, whose
  // new tail is the entry in front of them, and the context takes no pick.
  // The cut comes from a register a cycle after the give-up, to keep the
  // give-up port off the list and the segment counts. The context's give-up
  // hold keeps its list unpicked in between.
  assign cut_hold = i_cut ? NUM_CTX'(1) << i_cut_ctx : '0;

  always_comb begin
    cut_keep_valid = 1'b0;
    cut_keep = '0;
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      cut_mask[buffer] = i_cut && listed_r[buffer] && entry_r[buffer].ctx == i_cut_ctx
          && segment_strip_r[buffer] == i_cut_strip;
    end
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      if (i_cut && listed_r[buffer] && entry_r[buffer].ctx == i_cut_ctx && !cut_mask[buffer]
          && cut_mask[list_next_r[buffer]]) begin
        cut_keep_valid = 1'b1;
        cut_keep = BUFFER_W'(buffer);
      end
    end
  end

  // Dropped segments reach the tracker a cycle later. The cut segments are
  // all of one strip record, and a segment dropped at the append may belong
  // to another context than a tail cut in the same cycle.
  logic    [DROP_COUNT_W-1:0] cut_count;
  logic    [DROP_COUNT_W-1:0] cut_drop_count_r;
  ctx_t                       cut_drop_ctx_r;
  record_t                    cut_drop_record_r;
  logic                       append_drop_r;
  ctx_t                       append_drop_ctx_r;
  record_t                    append_drop_record_r;

  always_comb begin
    cut_count = '0;
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      cut_count += DROP_COUNT_W'(cut_mask[buffer]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_drop_count_r <= '0;
      append_drop_r    <= 1'b0;
    end else begin
      cut_drop_count_r <= cut_count;
      append_drop_r    <= append_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    cut_drop_ctx_r       <= i_cut_ctx;
    cut_drop_record_r    <= entry_r[list_tail_r[i_cut_ctx]].record;
    append_drop_ctx_r    <= i_append_ctx;
    append_drop_record_r <= i_append_record;
  end

  // Outputs
  assign o_list_valid         = list_valid_r;
  assign o_cut_hold           = cut_hold;
  assign o_cut_mask           = cut_mask;
  assign o_append_drop        = append_drop;
  assign o_head_buffer        = head_buffer;
  assign o_head_ctx           = head_entry.ctx;
  assign o_head_addr          = head_entry.addr;
  assign o_head_len           = head_entry.len;
  assign o_head_record        = head_entry.record;
  assign o_head_strip         = segment_strip_r[head_buffer];
  assign o_request_strip      = segment_strip_r[i_request_buffer];
  assign o_request_strip_last = segment_strip_last_r[i_request_buffer];
  assign o_cut_drop_valid     = cut_drop_count_r != '0;
  assign o_cut_drop_ctx       = cut_drop_ctx_r;
  assign o_cut_drop_record    = cut_drop_record_r;
  assign o_cut_drop_count     = cut_drop_count_r;
  assign o_append_drop_valid  = append_drop_r;
  assign o_append_drop_ctx    = append_drop_ctx_r;
  assign o_append_drop_record = append_drop_record_r;

`ifndef SYNTHESIS
  // Buffers and lists
  a_append_unlisted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append |-> !listed_r[i_append_buffer] && !i_buffer_free[i_append_buffer]);

  a_pick_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick |-> listed_r[head_buffer] && head_entry.ctx == i_pick_ctx);

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_list_check
    a_list_ends_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        list_valid_r[ctx] |-> listed_r[list_head_r[ctx]] && listed_r[list_tail_r[ctx]]
        && entry_r[list_head_r[ctx]].ctx == CTX_W'(ctx));
  end

  // Give-up
  a_cut_takes_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_mask != '0 |-> cut_mask[list_tail_r[i_cut_ctx]] && list_valid_r[i_cut_ctx]);

  // Pending contexts against the lists directly
  logic [NUM_CTX-1:0] listed_ctx;

  always_comb begin
    listed_ctx = '0;
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      if (listed_r[buffer]) listed_ctx[entry_r[buffer].ctx] = 1'b1;
    end
  end

  a_pending_covers_lists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (listed_ctx & ~i_ctx_pending) == '0);
`endif

endmodule
