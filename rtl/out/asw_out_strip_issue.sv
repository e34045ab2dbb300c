// Burst issue of the strip writer. A closed segment gets its burst address
// and joins its context's list of buffers, and a round robin among the
// contexts whose write eligibility is high takes the head of a list into one
// write burst. A stopped context's segments are dropped from the head of its
// list instead, and a given-up or dropped strip's segments are cut off its end.
module asw_out_strip_issue
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int NUM_BUFFERS = 8,
    parameter int NUM_STRIPS  = 4
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // Only the output surface and the width of each job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_job_t  [                      NUM_CTX-1:0] i_warp_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [                      NUM_CTX-1:0] i_stop,
    input  logic       [                      NUM_CTX-1:0] i_wr_eligible,
    input  logic                                           i_close,
    input  logic       [          $clog2(NUM_BUFFERS)-1:0] i_close_buffer,
    input  ctx_t                                           i_close_ctx,
    input  seg_index_t                                     i_close_strip,
    input  logic                                           i_close_strip_last,
    input  logic       [                        LEN_W-1:0] i_close_len,
    input  logic       [           $clog2(NUM_STRIPS)-1:0] i_close_record,
    input  coord_t                                         i_close_x,
    input  coord_t                                         i_close_y,
    input  logic                                           i_buffer_write,
    input  logic       [$clog2(NUM_BUFFERS*MAX_BEATS)-1:0] i_buffer_write_address,
    input  logic       [      BEAT_BYTES/4+AXI_DATA_W-1:0] i_buffer_write_data,
    output logic       [                  NUM_BUFFERS-1:0] o_buffer_release,
    output logic                                           o_segment_drop_valid,
    output ctx_t                                           o_segment_drop_ctx,
    output logic       [           $clog2(NUM_STRIPS)-1:0] o_segment_drop_record,
    output logic                                           o_burst_done_valid,
    output ctx_t                                           o_burst_done_ctx,
    output logic       [           $clog2(NUM_STRIPS)-1:0] o_burst_done_record,
    output logic                                           o_burst_failed,
    output logic                                           o_cut_drop_valid,
    output ctx_t                                           o_cut_drop_ctx,
    output logic       [           $clog2(NUM_STRIPS)-1:0] o_cut_drop_record,
    output logic       [      $clog2(NUM_BUFFERS+1)+1-1:0] o_cut_drop_count,
    output logic                                           o_append_drop_valid,
    output ctx_t                                           o_append_drop_ctx,
    output logic       [           $clog2(NUM_STRIPS)-1:0] o_append_drop_record,
    output logic       [                      NUM_CTX-1:0] o_sender_held,
    output logic       [                      NUM_CTX-1:0] o_ctx_stalled,
    input  logic                                           i_give_up_valid,
    input  ctx_t                                           i_give_up_ctx,
    input  seg_index_t                                     i_give_up_strip,
    output logic                                           o_restart_valid,
    output seg_index_t                                     o_restart_point,
    output logic       [                      NUM_CTX-1:0] o_discard_ready,
    input  logic       [                      NUM_CTX-1:0] i_deadline_class,
    input  logic                                           i_head_wait,
    input  ctx_t                                           i_head_ctx,
    input  seg_index_t                                     i_head_strip,
    input  logic       [                      NUM_CTX-1:0] i_suspended,
    input  seg_index_t [                      NUM_CTX-1:0] i_suspended_strip,
    input  logic                                           i_run_start_valid,
    input  ctx_t                                           i_run_start_ctx,
    output logic       [                      NUM_CTX-1:0] o_tail_drop,
    output seg_index_t [                      NUM_CTX-1:0] o_tail_strip,
    output seg_index_t [                      NUM_CTX-1:0] o_tail_point,
    output logic       [                      NUM_CTX-1:0] o_tail_busy,
    output logic                                           o_wr_req_valid,
    input  logic                                           i_wr_req_ready,
    output mem_req_t                                       o_wr_req,
    output logic                                           o_wr_beat_valid,
    input  logic                                           i_wr_beat_ready,
    output wr_beat_t                                       o_wr_beat,
    input  logic                                           i_wr_cpl_valid,
    input  wr_cpl_t                                        i_wr_cpl,
    // Read only by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [                  NUM_BUFFERS-1:0] i_buffer_free,
    input  logic       [                      NUM_CTX-1:0] i_ctx_pending
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int NUM_SLOTS = MAX_WRITES;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int RECORD_W = $clog2(NUM_STRIPS);
  localparam int DROP_COUNT_W = $clog2(NUM_BUFFERS + 1) + 1;

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RECORD_W-1:0] record_t;

  // Closed segment waiting in its context's list
  typedef struct packed {
    ctx_t             ctx;
    addr_t            addr;
    logic [LEN_W-1:0] len;
    record_t          record;
  } segment_entry_t;

  typedef struct packed {
    ctx_t       ctx;
    seg_index_t strip;
    record_t    record;
  } slot_entry_t;

  function automatic slot_t lowest_slot(logic [NUM_SLOTS-1:0] mask);
    slot_t index = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (mask[i]) index = SLOT_W'(i);
    end
    return index;
  endfunction

  // Tracker events
  logic                segment_drop;
  logic                segment_drop_r;
  ctx_t                segment_drop_ctx_r;
  record_t             segment_drop_record_r;
  logic                burst_done_valid_r;
  ctx_t                burst_done_ctx_r;
  record_t             burst_done_record_r;
  logic                burst_failed_r;

  // Burst address
  logic                append;
  buffer_t             append_buffer;
  ctx_t                append_ctx;
  addr_t               append_addr;
  logic    [LEN_W-1:0] append_len;
  record_t             append_record;

  asw_out_strip_address #(
      .NUM_BUFFERS(NUM_BUFFERS),
      .NUM_STRIPS (NUM_STRIPS)
  ) u_address (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_warp_job     (i_warp_job),
      .i_close        (i_close),
      .i_close_buffer (i_close_buffer),
      .i_close_ctx    (i_close_ctx),
      .i_close_len    (i_close_len),
      .i_close_record (i_close_record),
      .i_close_x      (i_close_x),
      .i_close_y      (i_close_y),
      .o_append       (append),
      .o_append_buffer(append_buffer),
      .o_append_ctx   (append_ctx),
      .o_append_addr  (append_addr),
      .o_append_len   (append_len),
      .o_append_record(append_record),
      .i_ctx_pending  (i_ctx_pending)
  );

  // Strip of each closed segment, and the give-up that drops a segment
  // still in the address stages instead of listing it
  seg_index_t                   segment_strip_r      [NUM_BUFFERS];
  logic       [NUM_BUFFERS-1:0] segment_strip_last_r;
  logic                         append_drop;
  logic                         cut;
  ctx_t                         cut_ctx;
  seg_index_t                   cut_strip;
  logic                         list_append;

  always_ff @(posedge i_clk) begin
    if (i_close) begin
      segment_strip_r[i_close_buffer]      <= i_close_strip;
      segment_strip_last_r[i_close_buffer] <= i_close_strip_last;
    end
  end

  // The cut follows the give-up by a cycle, so a give-up that ends in that
  // cycle still drops the segment as the cut would have
  assign append_drop = append && ((i_give_up_valid && append_ctx == i_give_up_ctx
      && segment_strip_r[append_buffer] == i_give_up_strip)
      || (cut && append_ctx == cut_ctx && segment_strip_r[append_buffer] == cut_strip));
  assign list_append = append && !append_drop;

  // Burst address, stored with the buffer as it joins its list
  segment_entry_t entry_r[NUM_BUFFERS];

  always_ff @(posedge i_clk) begin
    if (append) begin
      entry_r[append_buffer] <= '{
          ctx: append_ctx,
          addr: append_addr,
          len: append_len,
          record: append_record
      };
    end
  end

  // Buffer lists, one per context in close order
  logic           [    NUM_CTX-1:0] list_valid_r;
  buffer_t                          list_head_r      [    NUM_CTX];
  buffer_t                          list_tail_r      [    NUM_CTX];
  buffer_t                          list_next_r      [NUM_BUFFERS];
  logic           [    NUM_CTX-1:0] candidate;
  logic           [    NUM_CTX-1:0] pick_grant;
  ctx_t                             pick_ctx;
  logic                             pick;
  buffer_t                          pick_buffer;
  segment_entry_t                   pick_entry;
  logic                             load;
  logic                             request_valid_r;
  mem_req_t                         request_r;
  buffer_t                          request_buffer_r;
  logic                             request_accept;
  logic                             request_free;
  logic           [  NUM_SLOTS-1:0] slot_free_r;
  slot_entry_t                      slot_table_r     [  NUM_SLOTS];
  slot_t                            next_slot;
  slot_t                            completion_slot;
  slot_entry_t                      completion_entry;
  logic           [NUM_BUFFERS-1:0] listed_r;
  logic           [    NUM_CTX-1:0] cut_hold;
  logic           [    NUM_CTX-1:0] give_up_hold;
  logic                             discard_redo;
  logic                             discard_tail;
  logic           [NUM_BUFFERS-1:0] cut_mask;
  logic                             cut_keep_valid;
  buffer_t                          cut_keep;

  assign request_accept = o_wr_req_valid && i_wr_req_ready;
  assign request_free = !request_valid_r || request_accept;

  // A stopped context's segments are dropped from the head of its list, and
  // another context's head is requested only while its eligibility is high
  assign candidate = list_valid_r & ~cut_hold & ~give_up_hold
      & (i_stop | (i_wr_eligible & {NUM_CTX{request_free && slot_free_r != '0}}));

  asw_rr_arb #(
      .N(NUM_CTX)
  ) u_pick_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (candidate),
      .i_advance    (1'b1),
      .o_grant      (pick_grant),
      .o_grant_index(pick_ctx)
  );

  assign pick = candidate != '0;
  assign pick_buffer = list_head_r[pick_ctx];
  assign pick_entry = entry_r[pick_buffer];
  assign load = pick && !i_stop[pick_ctx];
  assign segment_drop = pick && i_stop[pick_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (list_append && append_ctx == CTX_W'(ctx)) begin
          list_valid_r[ctx] <= 1'b1;
        end else if (pick_grant[ctx] && list_head_r[ctx] == list_tail_r[ctx]) begin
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
      end else if (list_append && append_ctx == CTX_W'(ctx)) begin
        list_tail_r[ctx] <= append_buffer;
        if (!list_valid_r[ctx] || (pick_grant[ctx] && list_head_r[ctx] == list_tail_r[ctx])) begin
          list_head_r[ctx] <= append_buffer;
        end else if (pick_grant[ctx]) begin
          list_head_r[ctx] <= list_next_r[list_head_r[ctx]];
        end
      end else if (pick_grant[ctx]) begin
        list_head_r[ctx] <= list_next_r[list_head_r[ctx]];
      end
    end
    if (list_append && list_valid_r[append_ctx]) begin
      list_next_r[list_tail_r[append_ctx]] <= append_buffer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
        if (list_append && append_buffer == BUFFER_W'(buffer)) begin
          listed_r[buffer] <= 1'b1;
        end else if ((pick && pick_buffer == BUFFER_W'(buffer)) || cut_mask[buffer]) begin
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
  assign cut_hold = cut ? NUM_CTX'(1) << cut_ctx : '0;

  always_comb begin
    cut_keep_valid = 1'b0;
    cut_keep = '0;
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      cut_mask[buffer] = cut && listed_r[buffer] && entry_r[buffer].ctx == cut_ctx
          && segment_strip_r[buffer] == cut_strip;
    end
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      if (cut && listed_r[buffer] && entry_r[buffer].ctx == cut_ctx && !cut_mask[buffer]
          && cut_mask[list_next_r[buffer]]) begin
        cut_keep_valid = 1'b1;
        cut_keep = BUFFER_W'(buffer);
      end
    end
  end

  // Restart and redo points, and the tail of a suspended strip
  ctx_t       [NUM_SLOTS-1:0] slot_table_ctx;
  seg_index_t [NUM_SLOTS-1:0] slot_table_strip;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_table_ctx[slot]   = slot_table_r[slot].ctx;
      slot_table_strip[slot] = slot_table_r[slot].strip;
    end
  end

  asw_out_strip_redo #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_redo (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_stop              (i_stop),
      .i_wr_eligible       (i_wr_eligible),
      .i_listed            (list_valid_r),
      .i_deadline_class    (i_deadline_class),
      .i_give_up_valid     (i_give_up_valid),
      .i_give_up_ctx       (i_give_up_ctx),
      .i_give_up_strip     (i_give_up_strip),
      .i_head_wait         (i_head_wait),
      .i_head_ctx          (i_head_ctx),
      .i_head_strip        (i_head_strip),
      .i_suspended         (i_suspended),
      .i_suspended_strip   (i_suspended_strip),
      .i_run_start_valid   (i_run_start_valid),
      .i_run_start_ctx     (i_run_start_ctx),
      .i_append_drop       (append_drop),
      .i_load              (load),
      .i_request_ctx       (request_r.ctx),
      .i_request_slot      (slot_t'(request_r.tag)),
      .i_request_strip     (segment_strip_r[request_buffer_r]),
      .i_request_strip_last(segment_strip_last_r[request_buffer_r]),
      .i_slot_busy         (~slot_free_r),
      .i_slot_ctx          (slot_table_ctx),
      .i_slot_strip        (slot_table_strip),
      .i_completion_valid  (i_wr_cpl_valid),
      .i_completion_discard(i_wr_cpl.status == CPL_DISCARD),
      .i_completion_slot   (completion_slot),
      .i_completion_ctx    (completion_entry.ctx),
      .i_completion_strip  (completion_entry.strip),
      .o_cut               (cut),
      .o_cut_ctx           (cut_ctx),
      .o_cut_strip         (cut_strip),
      .o_give_up_hold      (give_up_hold),
      .o_discard_redo      (discard_redo),
      .o_discard_tail      (discard_tail),
      .o_restart_valid     (o_restart_valid),
      .o_restart_point     (o_restart_point),
      .o_discard_ready     (o_discard_ready),
      .o_tail_drop         (o_tail_drop),
      .o_tail_strip        (o_tail_strip),
      .o_tail_point        (o_tail_point),
      .o_tail_busy         (o_tail_busy)
  );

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
      segment_drop_r   <= 1'b0;
      cut_drop_count_r <= '0;
      append_drop_r    <= 1'b0;
    end else begin
      segment_drop_r   <= segment_drop;
      cut_drop_count_r <= cut_count;
      append_drop_r    <= append_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    segment_drop_ctx_r    <= pick_ctx;
    segment_drop_record_r <= pick_entry.record;
    cut_drop_ctx_r        <= cut_ctx;
    cut_drop_record_r     <= entry_r[list_tail_r[cut_ctx]].record;
    append_drop_ctx_r     <= append_ctx;
    append_drop_record_r  <= append_record;
  end

  assign o_cut_drop_valid = cut_drop_count_r != '0;
  assign o_cut_drop_ctx = cut_drop_ctx_r;
  assign o_cut_drop_record = cut_drop_record_r;
  assign o_cut_drop_count = cut_drop_count_r;
  assign o_append_drop_valid = append_drop_r;
  assign o_append_drop_ctx = append_drop_ctx_r;
  assign o_append_drop_record = append_drop_record_r;

  // Contexts whose listed segments wait for their write eligibility
  logic [NUM_CTX-1:0] stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= '0;
    end else begin
      stalled_r <= list_valid_r & ~i_wr_eligible & ~i_stop;
    end
  end

  assign o_ctx_stalled = stalled_r;

  // Request register and tag slots
  assign next_slot = lowest_slot(slot_free_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else if (request_free) begin
      request_valid_r <= load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      request_r <= '{
          ctx: pick_entry.ctx,
          addr: pick_entry.addr,
          len: pick_entry.len,
          tag: TAG_W'(next_slot)
      };
      request_buffer_r <= pick_buffer;
      slot_table_r[next_slot] <= '{
          ctx: pick_entry.ctx,
          strip: segment_strip_r[pick_buffer],
          record: pick_entry.record
      };
    end
  end

  assign completion_slot  = slot_t'(i_wr_cpl.tag);
  assign completion_entry = slot_table_r[completion_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= '1;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (load && next_slot == SLOT_W'(slot)) begin
          slot_free_r[slot] <= 1'b0;
        end else if (i_wr_cpl_valid && completion_slot == SLOT_W'(slot)) begin
          slot_free_r[slot] <= 1'b1;
        end
      end
    end
  end

  // Completions reach the tracker one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_done_valid_r <= 1'b0;
    end else begin
      burst_done_valid_r <= i_wr_cpl_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_cpl_valid) begin
      burst_done_ctx_r    <= completion_entry.ctx;
      burst_done_record_r <= completion_entry.record;
      burst_failed_r      <= i_wr_cpl.status != CPL_OK && !discard_redo && !discard_tail;
    end
  end

  assign o_wr_req_valid = request_valid_r && i_rst_n;
  assign o_wr_req = request_r;

  // Beat sender
  logic [NUM_BUFFERS-1:0] sender_release;

  asw_out_strip_send #(
      .NUM_BUFFERS(NUM_BUFFERS)
  ) u_send (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_warp_job            (i_warp_job),
      .i_request_accept      (request_accept),
      .i_request_ctx         (request_r.ctx),
      .i_request_buffer      (request_buffer_r),
      .i_request_len         (request_r.len),
      .i_buffer_write        (i_buffer_write),
      .i_buffer_write_address(i_buffer_write_address),
      .i_buffer_write_data   (i_buffer_write_data),
      .o_buffer_release      (sender_release),
      .o_sender_held         (o_sender_held),
      .o_wr_beat_valid       (o_wr_beat_valid),
      .i_wr_beat_ready       (i_wr_beat_ready),
      .o_wr_beat             (o_wr_beat),
      .i_close               (i_close),
      .i_close_buffer        (i_close_buffer),
      .i_close_ctx           (i_close_ctx),
      .i_close_x             (i_close_x)
  );

  // Buffers return from a dropped segment or after their last read
  logic [NUM_BUFFERS-1:0] buffer_release;

  always_comb begin
    buffer_release = sender_release | cut_mask;
    if (segment_drop) buffer_release[pick_buffer] = 1'b1;
    if (append_drop) buffer_release[append_buffer] = 1'b1;
  end

  assign o_buffer_release      = buffer_release;
  assign o_segment_drop_valid  = segment_drop_r;
  assign o_segment_drop_ctx    = segment_drop_ctx_r;
  assign o_segment_drop_record = segment_drop_record_r;
  assign o_burst_done_valid    = burst_done_valid_r;
  assign o_burst_done_ctx      = burst_done_ctx_r;
  assign o_burst_done_record   = burst_done_record_r;
  assign o_burst_failed        = burst_failed_r;

`ifndef SYNTHESIS
  // Buffers and lists
  a_release_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((segment_drop ? NUM_BUFFERS'(1) << pick_buffer : '0) & (sender_release | cut_mask)) == '0
      && ((append_drop ? NUM_BUFFERS'(1) << append_buffer : '0) & (sender_release | cut_mask)) == '0
      && (sender_release & cut_mask) == '0);

  a_append_unlisted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      append |-> !listed_r[append_buffer] && !i_buffer_free[append_buffer]);

  a_pick_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick |-> listed_r[pick_buffer] && pick_entry.ctx == pick_ctx);

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_list_check
    a_list_ends_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        list_valid_r[ctx] |-> listed_r[list_head_r[ctx]] && listed_r[list_tail_r[ctx]]
        && entry_r[list_head_r[ctx]].ctx == CTX_W'(ctx));
  end

  a_load_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> i_wr_eligible[pick_ctx] && request_free && slot_free_r[next_slot]);

  // Give-up
  a_cut_takes_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_mask != '0 |-> cut_mask[list_tail_r[cut_ctx]] && list_valid_r[cut_ctx]);

  a_cut_leaves_no_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_give_up_valid && !cut |-> !(load && pick_ctx == i_give_up_ctx
      && segment_strip_r[pick_buffer] == i_give_up_strip));

  a_no_request_into_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !o_discard_ready[pick_ctx]);

  a_request_outside_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |=> !o_discard_ready[request_r.ctx]);

  // Write port
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready
      |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_burst_inside_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> 32'(o_wr_req.addr[7:0]) + (32'(o_wr_req.len) + 1) * BEAT_BYTES
      <= BURST_BYTES && o_wr_req.addr[4:0] == '0);

  // Completions
  a_completion_slot_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_cpl_valid |-> !slot_free_r[completion_slot] && i_wr_cpl.tag < TAG_W'(NUM_SLOTS)
      && i_wr_cpl.ctx == completion_entry.ctx);

  // Pending contexts against the lists and slots directly
  logic [NUM_CTX-1:0] listed_ctx;
  logic [NUM_CTX-1:0] slot_ctx;

  always_comb begin
    listed_ctx = '0;
    slot_ctx   = '0;
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      if (listed_r[buffer]) listed_ctx[entry_r[buffer].ctx] = 1'b1;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!slot_free_r[slot]) slot_ctx[slot_table_r[slot].ctx] = 1'b1;
    end
    if (request_valid_r) slot_ctx[request_r.ctx] = 1'b1;
    if (burst_done_valid_r) slot_ctx[burst_done_ctx_r] = 1'b1;
  end

  a_pending_covers_lists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((listed_ctx | slot_ctx) & ~i_ctx_pending) == '0);
`endif

endmodule
