// Burst issue of the strip writer. A closed segment gets its burst address
// (asw_out_strip_address) and joins its context's list of buffers. A round
// robin among the contexts whose write eligibility is high takes the head of a
// list into one write burst, streamed from the buffer RAM, and a stopped
// context's segments are dropped from the head of its list instead.
module asw_out_strip_issue
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int NUM_BUFFERS = 8,
    parameter int NUM_STRIPS  = 4
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // Only the output surface and the width of each job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_job_t [                      NUM_CTX-1:0] i_warp_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [                      NUM_CTX-1:0] i_stop,
    input  logic      [                      NUM_CTX-1:0] i_wr_eligible,
    input  logic                                          i_close,
    input  logic      [          $clog2(NUM_BUFFERS)-1:0] i_close_buffer,
    input  ctx_t                                          i_close_ctx,
    input  logic      [                        LEN_W-1:0] i_close_len,
    input  logic      [           $clog2(NUM_STRIPS)-1:0] i_close_record,
    input  coord_t                                        i_close_x,
    input  coord_t                                        i_close_y,
    input  logic                                          i_buffer_write,
    input  logic      [$clog2(NUM_BUFFERS*MAX_BEATS)-1:0] i_buffer_write_address,
    input  logic      [      BEAT_BYTES/4+AXI_DATA_W-1:0] i_buffer_write_data,
    output logic      [                  NUM_BUFFERS-1:0] o_buffer_release,
    output logic                                          o_segment_drop_valid,
    output ctx_t                                          o_segment_drop_ctx,
    output logic      [           $clog2(NUM_STRIPS)-1:0] o_segment_drop_record,
    output logic                                          o_burst_done_valid,
    output ctx_t                                          o_burst_done_ctx,
    output logic      [           $clog2(NUM_STRIPS)-1:0] o_burst_done_record,
    output logic                                          o_burst_failed,
    output logic      [                      NUM_CTX-1:0] o_sender_held,
    output logic                                          o_wr_req_valid,
    input  logic                                          i_wr_req_ready,
    output mem_req_t                                      o_wr_req,
    output logic                                          o_wr_beat_valid,
    input  logic                                          i_wr_beat_ready,
    output wr_beat_t                                      o_wr_beat,
    input  logic                                          i_wr_cpl_valid,
    input  wr_cpl_t                                       i_wr_cpl,
    // Read only by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [                  NUM_BUFFERS-1:0] i_buffer_free,
    input  logic      [                      NUM_CTX-1:0] i_ctx_pending
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int PIXEL_BYTES = 4;
  localparam int WORD_PIXELS = BEAT_BYTES / PIXEL_BYTES;
  localparam int BUFFER_WORDS = MAX_BEATS;
  localparam int BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int WORD_W = $clog2(BUFFER_WORDS);
  localparam int RAM_WORDS = NUM_BUFFERS * BUFFER_WORDS;
  localparam int RAM_W = WORD_PIXELS + AXI_DATA_W;
  localparam int NUM_SLOTS = MAX_WRITES;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int RECORD_W = $clog2(NUM_STRIPS);
  // Bursts between their request and their last beat: one a buffer, and the
  // beats of at most four finished reads. A power of two keeps the FIFO's
  // read pointer inside its storage.
  localparam int SENDER_DEPTH = 2 ** $clog2(NUM_BUFFERS + OUT_DEPTH + 1);
  localparam int SENDER_COUNT_W = $clog2(SENDER_DEPTH + 1);

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [RECORD_W-1:0] record_t;

  // Closed segment waiting in its context's list
  typedef struct packed {
    ctx_t             ctx;
    addr_t            addr;
    logic [LEN_W-1:0] len;
    record_t          record;
  } segment_entry_t;

  typedef struct packed {
    buffer_t          buffer;
    logic [LEN_W-1:0] len;
  } beat_job_t;

  typedef struct packed {
    ctx_t    ctx;
    record_t record;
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
  ctx_t                segment_drop_ctx;
  record_t             segment_drop_record;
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
  logic           [  NUM_CTX-1:0] list_valid_r;
  buffer_t                        list_head_r      [    NUM_CTX];
  buffer_t                        list_tail_r      [    NUM_CTX];
  buffer_t                        list_next_r      [NUM_BUFFERS];
  logic           [  NUM_CTX-1:0] candidate;
  logic           [  NUM_CTX-1:0] pick_grant;
  ctx_t                           pick_ctx;
  logic                           pick;
  buffer_t                        pick_buffer;
  segment_entry_t                 pick_entry;
  logic                           load;
  logic                           request_valid_r;
  mem_req_t                       request_r;
  buffer_t                        request_buffer_r;
  logic                           request_accept;
  logic                           request_free;
  logic           [NUM_SLOTS-1:0] slot_free_r;

  assign request_accept = o_wr_req_valid && i_wr_req_ready;
  assign request_free = !request_valid_r || request_accept;

  // A stopped context's segments are dropped from the head of its list, and
  // another context's head is requested only while its eligibility is high
  assign candidate = list_valid_r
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
  assign segment_drop_ctx = pick_ctx;
  assign segment_drop_record = pick_entry.record;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (append && append_ctx == CTX_W'(ctx)) begin
          list_valid_r[ctx] <= 1'b1;
        end else if (pick_grant[ctx] && list_head_r[ctx] == list_tail_r[ctx]) begin
          list_valid_r[ctx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (append && append_ctx == CTX_W'(ctx)) begin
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
    if (append && list_valid_r[append_ctx]) begin
      list_next_r[list_tail_r[append_ctx]] <= append_buffer;
    end
  end

  // Request register and tag slots
  slot_entry_t slot_table_r     [NUM_SLOTS];
  slot_t       next_slot;
  slot_t       completion_slot;
  slot_entry_t completion_entry;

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
      slot_table_r[next_slot] <= '{ctx: pick_entry.ctx, record: pick_entry.record};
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
      burst_failed_r      <= i_wr_cpl.status != CPL_OK;
    end
  end

  assign o_wr_req_valid = request_valid_r && i_rst_n;
  assign o_wr_req = request_r;

  // Beat sender, reading ahead into a three-entry queue while it has room
  // The queues hold one entry a buffer at most, so their fill levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(NUM_BUFFERS+1)-1:0] job_count;
  logic                                  job_in_ready;
  logic                                  beat_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  job_valid;
  beat_job_t                             job_head;
  word_t                                 read_word_r;
  logic                                  ram_read;
  logic                                  read_last;
  logic                                  in_flight_r;
  logic                                  in_flight_last_r;
  logic      [                RAM_W-1:0] ram_read_data;
  logic      [          OUT_COUNT_W-1:0] beat_queue_count;
  wr_beat_t                              beat_in;
  beat_job_t                             job_in;

  assign job_in = '{buffer: request_buffer_r, len: request_r.len};

  asw_fifo #(
      .WIDTH($bits(beat_job_t)),
      .DEPTH(NUM_BUFFERS)
  ) u_job_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (request_accept),
      .o_in_ready (job_in_ready),
      .i_in_data  (job_in),
      .o_out_valid(job_valid),
      .i_out_ready(ram_read && read_last),
      .o_out_data (job_head),
      .o_count    (job_count)
  );

  assign ram_read  = job_valid && 32'(beat_queue_count) + 32'(in_flight_r) < OUT_DEPTH;
  assign read_last = read_word_r == word_t'(job_head.len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_word_r      <= '0;
      in_flight_r      <= 1'b0;
      in_flight_last_r <= 1'b0;
    end else begin
      in_flight_r      <= ram_read;
      in_flight_last_r <= ram_read && read_last;
      if (ram_read) begin
        read_word_r <= read_last ? '0 : read_word_r + 1'b1;
      end
    end
  end

  asw_ram_1r1w #(
      .WORDS(RAM_WORDS),
      .WIDTH(RAM_W)
  ) u_buffers (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (ram_read),
      .i_read_address ({job_head.buffer, read_word_r}),
      .o_read_data    (ram_read_data),
      .i_write_enable (i_buffer_write),
      .i_write_address(i_buffer_write_address),
      .i_write_data   (i_buffer_write_data)
  );

  always_comb begin
    beat_in.data = ram_read_data[AXI_DATA_W-1:0];
    beat_in.last = in_flight_last_r;
    for (int pixel = 0; pixel < WORD_PIXELS; pixel++) begin
      beat_in.strobe[pixel*PIXEL_BYTES+:PIXEL_BYTES] = {PIXEL_BYTES{ram_read_data[AXI_DATA_W+pixel]}};
    end
  end

  asw_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_beat_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (in_flight_r),
      .o_in_ready (beat_queue_ready),
      .i_in_data  (beat_in),
      .o_out_valid(o_wr_beat_valid),
      .i_out_ready(i_wr_beat_ready),
      .o_out_data (o_wr_beat),
      .o_count    (beat_queue_count)
  );

  // Contexts of the bursts from request to last beat. A discard completion
  // can arrive before the beats of its burst have left.
  typedef logic [SENDER_COUNT_W-1:0] sender_count_t;

  logic                        beat_last_taken;
  logic                        sender_ready;
  logic                        sender_valid;
  ctx_t                        sender_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  sender_count_t               sender_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  sender_count_t               sender_count_r  [NUM_CTX];
  logic          [NUM_CTX-1:0] sender_held;

  assign beat_last_taken = o_wr_beat_valid && i_wr_beat_ready && o_wr_beat.last;

  asw_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(SENDER_DEPTH)
  ) u_sender_ctx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (request_accept),
      .o_in_ready (sender_ready),
      .i_in_data  (request_r.ctx),
      .o_out_valid(sender_valid),
      .i_out_ready(beat_last_taken),
      .o_out_data (sender_ctx),
      .o_count    (sender_fill)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) sender_count_r[ctx] <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        sender_count_r[ctx] <= sender_count_r[ctx]
            + sender_count_t'(request_accept && request_r.ctx == CTX_W'(ctx))
            - sender_count_t'(beat_last_taken && sender_ctx == CTX_W'(ctx));
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) sender_held[ctx] = sender_count_r[ctx] != '0;
  end
  // Buffers return from a dropped segment or after their last read
  logic [NUM_BUFFERS-1:0] buffer_release;

  always_comb begin
    buffer_release = '0;
    if (segment_drop) buffer_release[pick_buffer] = 1'b1;
    if (ram_read && read_last) buffer_release[job_head.buffer] = 1'b1;
  end

  assign o_buffer_release      = buffer_release;
  assign o_segment_drop_valid  = segment_drop;
  assign o_segment_drop_ctx    = segment_drop_ctx;
  assign o_segment_drop_record = segment_drop_record;
  assign o_burst_done_valid    = burst_done_valid_r;
  assign o_burst_done_ctx      = burst_done_ctx_r;
  assign o_burst_done_record   = burst_done_record_r;
  assign o_burst_failed        = burst_failed_r;
  assign o_sender_held         = sender_held;

`ifndef SYNTHESIS
  // Shadow state for the checks. A buffer is read only after its segment
  // closed and before it is taken again, so the position at the close serves.
  coord_t                    buffer_x_r         [NUM_BUFFERS];
  ctx_t                      buffer_ctx_r       [NUM_BUFFERS];
  logic    [NUM_BUFFERS-1:0] listed_r;
  buffer_t                   in_flight_buffer_r;
  word_t                     in_flight_word_r;
  int                        beats_owed_r;
  int                        word_pixels_used;

  // Pixels up to the last one marked valid
  always_comb begin
    word_pixels_used = 0;
    for (int pixel = 0; pixel < WORD_PIXELS; pixel++) begin
      if (beat_in.strobe[pixel*PIXEL_BYTES]) word_pixels_used = pixel + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_owed_r <= 0;
      listed_r     <= '0;
    end else begin
      beats_owed_r <= beats_owed_r + (request_accept ? 32'(o_wr_req.len) + 1 : 0)
          - ((o_wr_beat_valid && i_wr_beat_ready) ? 1 : 0);
      for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
        if (append && append_buffer == BUFFER_W'(buffer)) begin
          listed_r[buffer] <= 1'b1;
        end else if (pick && pick_buffer == BUFFER_W'(buffer)) begin
          listed_r[buffer] <= 1'b0;
        end
      end
    end
    if (i_close) begin
      buffer_x_r[i_close_buffer]   <= i_close_x;
      buffer_ctx_r[i_close_buffer] <= i_close_ctx;
    end
    in_flight_buffer_r <= job_head.buffer;
    in_flight_word_r   <= read_word_r;
  end

  // Buffers and lists
  a_release_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      segment_drop && ram_read && read_last |-> pick_buffer != job_head.buffer);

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

  a_job_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_accept |-> job_in_ready);

  a_beat_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r |-> beat_queue_ready);

  // Write port
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready
      |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_beat_valid && !i_wr_beat_ready
      |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));

  a_burst_inside_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> 32'(o_wr_req.addr[7:0]) + (32'(o_wr_req.len) + 1) * BEAT_BYTES
      <= BURST_BYTES && o_wr_req.addr[4:0] == '0);

  a_beats_follow_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_beat_valid |-> beats_owed_r > 0);

  a_strobes_on_valid_pixels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r |-> 32'(buffer_x_r[in_flight_buffer_r]) + WORD_PIXELS * 32'(in_flight_word_r)
      + word_pixels_used <= 32'(i_warp_job[buffer_ctx_r[in_flight_buffer_r]].width));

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

  a_sender_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_accept |-> sender_ready);

  a_sender_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_last_taken |-> sender_valid && sender_count_r[sender_ctx] != '0);
`endif

endmodule
