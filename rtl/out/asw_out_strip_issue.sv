// Burst issue of the strip writer. A closed segment gets its burst address
// and joins its context's list of buffers (asw_out_strip_list), and a round
// robin among the contexts whose write eligibility is high takes the head of
// a list into one write burst with a tag slot. A stopped context's segments
// are dropped from the head of its list instead.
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

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RECORD_W-1:0] record_t;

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

  // Buffer lists and the cut of a given-up strip
  logic       [    NUM_CTX-1:0] list_valid;
  logic       [    NUM_CTX-1:0] cut_hold;
  logic       [NUM_BUFFERS-1:0] cut_mask;
  logic                         append_drop;
  logic                         cut;
  ctx_t                         cut_ctx;
  seg_index_t                   cut_strip;
  logic       [    NUM_CTX-1:0] candidate;
  logic       [    NUM_CTX-1:0] pick_grant;
  ctx_t                         pick_ctx;
  logic                         pick;
  buffer_t                      pick_buffer;
  ctx_t                         pick_entry_ctx;
  addr_t                        pick_addr;
  logic       [      LEN_W-1:0] pick_len;
  record_t                      pick_record;
  seg_index_t                   pick_strip;
  logic                         request_valid_r;
  mem_req_t                     request_r;
  buffer_t                      request_buffer_r;
  seg_index_t                   request_strip;
  logic                         request_strip_last;

  asw_out_strip_list #(
      .NUM_BUFFERS(NUM_BUFFERS),
      .NUM_STRIPS (NUM_STRIPS)
  ) u_list (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_close             (i_close),
      .i_close_buffer      (i_close_buffer),
      .i_close_strip       (i_close_strip),
      .i_close_strip_last  (i_close_strip_last),
      .i_append            (append),
      .i_append_buffer     (append_buffer),
      .i_append_ctx        (append_ctx),
      .i_append_addr       (append_addr),
      .i_append_len        (append_len),
      .i_append_record     (append_record),
      .i_give_up_valid     (i_give_up_valid),
      .i_give_up_ctx       (i_give_up_ctx),
      .i_give_up_strip     (i_give_up_strip),
      .i_cut               (cut),
      .i_cut_ctx           (cut_ctx),
      .i_cut_strip         (cut_strip),
      .i_pick              (pick),
      .i_pick_grant        (pick_grant),
      .i_pick_ctx          (pick_ctx),
      .i_request_buffer    (request_buffer_r),
      .o_list_valid        (list_valid),
      .o_cut_hold          (cut_hold),
      .o_cut_mask          (cut_mask),
      .o_append_drop       (append_drop),
      .o_head_buffer       (pick_buffer),
      .o_head_ctx          (pick_entry_ctx),
      .o_head_addr         (pick_addr),
      .o_head_len          (pick_len),
      .o_head_record       (pick_record),
      .o_head_strip        (pick_strip),
      .o_request_strip     (request_strip),
      .o_request_strip_last(request_strip_last),
      .o_cut_drop_valid    (o_cut_drop_valid),
      .o_cut_drop_ctx      (o_cut_drop_ctx),
      .o_cut_drop_record   (o_cut_drop_record),
      .o_cut_drop_count    (o_cut_drop_count),
      .o_append_drop_valid (o_append_drop_valid),
      .o_append_drop_ctx   (o_append_drop_ctx),
      .o_append_drop_record(o_append_drop_record),
      .i_buffer_free       (i_buffer_free),
      .i_ctx_pending       (i_ctx_pending)
  );

  // Round robin and tag slots
  logic                        load;
  logic                        request_accept;
  logic                        request_free;
  logic        [NUM_SLOTS-1:0] slot_free_r;
  slot_entry_t                 slot_table_r     [NUM_SLOTS];
  slot_t                       next_slot;
  slot_t                       completion_slot;
  slot_entry_t                 completion_entry;
  logic        [  NUM_CTX-1:0] give_up_hold;
  logic                        discard_redo;
  logic                        discard_tail;

  assign request_accept = o_wr_req_valid && i_wr_req_ready;
  assign request_free = !request_valid_r || request_accept;

  // A stopped context's segments are dropped from the head of its list, and
  // another context's head is requested only while its eligibility is high
  assign candidate = list_valid & ~cut_hold & ~give_up_hold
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
  assign load = pick && !i_stop[pick_ctx];
  assign segment_drop = pick && i_stop[pick_ctx];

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
      .i_listed            (list_valid),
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
      .i_request_strip     (request_strip),
      .i_request_strip_last(request_strip_last),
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

  // Segments dropped for a stop reach the tracker a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      segment_drop_r <= 1'b0;
    end else begin
      segment_drop_r <= segment_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    segment_drop_ctx_r    <= pick_ctx;
    segment_drop_record_r <= pick_record;
  end


  // Contexts whose listed segments wait for their write eligibility
  logic [NUM_CTX-1:0] stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= '0;
    end else begin
      stalled_r <= list_valid & ~i_wr_eligible & ~i_stop;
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
          ctx: pick_entry_ctx,
          addr: pick_addr,
          len: pick_len,
          tag: TAG_W'(next_slot)
      };
      request_buffer_r <= pick_buffer;
      slot_table_r[next_slot] <= '{ctx: pick_entry_ctx, strip: pick_strip, record: pick_record};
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

  a_load_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> i_wr_eligible[pick_ctx] && request_free && slot_free_r[next_slot]);

  // Give-up
  a_cut_leaves_no_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_give_up_valid && !cut |-> !(load && pick_ctx == i_give_up_ctx
      && pick_strip == i_give_up_strip));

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

  // Pending contexts against the slots directly
  logic [NUM_CTX-1:0] slot_ctx;

  always_comb begin
    slot_ctx = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!slot_free_r[slot]) slot_ctx[slot_table_r[slot].ctx] = 1'b1;
    end
    if (request_valid_r) slot_ctx[request_r.ctx] = 1'b1;
    if (burst_done_valid_r) slot_ctx[burst_done_ctx_r] = 1'b1;
  end

  a_pending_covers_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_ctx & ~i_ctx_pending) == '0);
`endif

endmodule
