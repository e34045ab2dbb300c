// Strip writer. We collect each row segment of pixel beats in one of
// NUM_BUFFERS 256-byte buffers, compute its linear address, request one write
// burst for it and then stream its beats from the buffer RAM. Each request
// takes a tag slot that remembers the context, the strip and whether the burst
// ends the strip, and the completion of a strip's last burst completes the
// strip, because the completions of one context return in request order.
module asw_out_strip
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int NUM_BUFFERS = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_pixel_valid,
    output logic                        o_pixel_ready,
    input  pixel_beat_t                 i_pixel,
    // Only the output surface and the width of each job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_job_t     [NUM_CTX-1:0] i_warp_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NUM_CTX-1:0] i_stop,
    output logic                        o_wr_req_valid,
    input  logic                        i_wr_req_ready,
    output mem_req_t                    o_wr_req,
    output logic                        o_wr_beat_valid,
    input  logic                        i_wr_beat_ready,
    output wr_beat_t                    o_wr_beat,
    input  logic                        i_wr_cpl_valid,
    input  wr_cpl_t                     i_wr_cpl,
    output logic                        o_complete_valid,
    output seg_complete_t               o_complete
);

  localparam int PIXEL_BYTES = 4;
  localparam int SEGMENT_BEATS = SEGMENT_PIXELS / LANES;
  localparam int WORD_PIXELS = BEAT_BYTES / PIXEL_BYTES;
  localparam int BUFFER_WORDS = MAX_BEATS;
  localparam int BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int WORD_W = $clog2(BUFFER_WORDS);
  localparam int SEGMENT_COUNT_W = $clog2(SEGMENT_BEATS);
  localparam int HALF_W = LANES * 32;
  localparam int RAM_WORDS = NUM_BUFFERS * BUFFER_WORDS;
  localparam int RAM_W = WORD_PIXELS + AXI_DATA_W;
  localparam int NUM_SLOTS = MAX_WRITES;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int PITCH_HALF_W = 16;
  localparam int PRODUCT_W = COORD_W + PITCH_HALF_W;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SEGMENT_COUNT_W-1:0] segment_count_t;
  typedef logic [SEG_INDEX_W-1:0] strip_t;

  // Closed segment on its way to a request
  typedef struct packed {
    buffer_t          buffer;
    ctx_t             ctx;
    addr_t            addr;
    logic [LEN_W-1:0] len;
    strip_t           strip;
    logic             strip_last;
  } request_entry_t;

  typedef struct packed {
    buffer_t          buffer;
    logic [LEN_W-1:0] len;
  } beat_job_t;

  typedef struct packed {
    ctx_t   ctx;
    strip_t strip;
    logic   strip_last;
  } slot_entry_t;

  function automatic buffer_t lowest_buffer(logic [NUM_BUFFERS-1:0] mask);
    buffer_t index = '0;
    for (int i = NUM_BUFFERS - 1; i >= 0; i--) begin
      if (mask[i]) index = BUFFER_W'(i);
    end
    return index;
  endfunction

  function automatic slot_t lowest_slot(logic [NUM_SLOTS-1:0] mask);
    slot_t index = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (mask[i]) index = SLOT_W'(i);
    end
    return index;
  endfunction

  // Buffer pool
  logic           [      NUM_BUFFERS-1:0] buffer_free_r;
  logic           [      NUM_BUFFERS-1:0] buffer_alloc;
  logic           [      NUM_BUFFERS-1:0] buffer_release;

  // Segment fill
  logic                                   fill_valid_r;
  buffer_t                                fill_buffer_r;
  logic                                   fill_active_r;
  segment_count_t                         fill_count_r;
  ctx_t                                   fill_ctx_r;
  // Read only by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  strip_t                                 fill_strip_r;
  /* verilator lint_on UNUSEDSIGNAL */
  coord_t                                 fill_x_r;
  coord_t                                 fill_y_r;
  logic           [            LANES-1:0] half_lanes_r;
  logic           [           HALF_W-1:0] half_pixels_r;
  logic                                   accept;
  logic                                   abandon;
  logic                                   continuing;
  logic                                   beat_keep;
  logic                                   first_beat;
  logic                                   close;
  segment_count_t                         beat_index;
  coord_t                                 segment_x;
  coord_t                                 segment_y;
  logic                                   ram_write;
  logic           [            RAM_W-1:0] ram_write_data;
  logic           [$clog2(RAM_WORDS)-1:0] ram_write_address;

  assign accept            = i_pixel_valid && o_pixel_ready;
  assign abandon           = fill_active_r && i_stop[fill_ctx_r];
  assign continuing        = fill_active_r && !abandon;
  assign beat_keep         = accept && !i_stop[i_pixel.ctx];
  assign first_beat        = beat_keep && !continuing;
  assign close             = beat_keep && i_pixel.segment_last;
  assign beat_index        = continuing ? fill_count_r : '0;
  assign segment_x         = continuing ? fill_x_r : i_pixel.x;
  assign segment_y         = continuing ? fill_y_r : i_pixel.y;

  // A word is written with its second beat, or alone at the end of an odd segment
  assign ram_write         = beat_keep && (beat_index[0] || i_pixel.segment_last);
  assign ram_write_address = {fill_buffer_r, word_t'(beat_index >> 1)};

  always_comb begin
    if (beat_index[0]) begin
      ram_write_data = {i_pixel.lane_valid, half_lanes_r, i_pixel.pixels, half_pixels_r};
    end else begin
      ram_write_data = {LANES'(0), i_pixel.lane_valid, HALF_W'(0), i_pixel.pixels};
    end
  end

  assign buffer_alloc = ((!fill_valid_r || close) && buffer_free_r != '0)
      ? NUM_BUFFERS'(1) << lowest_buffer(
      buffer_free_r
  ) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r  <= 1'b0;
      fill_buffer_r <= '0;
      fill_active_r <= 1'b0;
      fill_count_r  <= '0;
    end else begin
      if (!fill_valid_r || close) begin
        fill_valid_r  <= buffer_free_r != '0;
        fill_buffer_r <= lowest_buffer(buffer_free_r);
      end
      if (beat_keep) begin
        fill_active_r <= !i_pixel.segment_last;
        fill_count_r  <= beat_index + 1'b1;
      end else if (abandon) begin
        fill_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_beat) begin
      fill_ctx_r   <= i_pixel.ctx;
      fill_strip_r <= i_pixel.strip;
      fill_x_r     <= i_pixel.x;
      fill_y_r     <= i_pixel.y;
    end
    if (beat_keep && !beat_index[0]) begin
      half_lanes_r  <= i_pixel.lane_valid;
      half_pixels_r <= i_pixel.pixels;
    end
  end

  // Job fields of the closed segment
  logic                addr1_valid_r;
  buffer_t             addr1_buffer_r;
  ctx_t                addr1_ctx_r;
  logic    [LEN_W-1:0] addr1_len_r;
  strip_t              addr1_strip_r;
  logic                addr1_strip_last_r;
  coord_t              addr1_x_r;
  coord_t              addr1_y_r;
  addr_t               addr1_base_r;
  logic    [     31:0] addr1_pitch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr1_valid_r <= 1'b0;
    end else begin
      addr1_valid_r <= close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close) begin
      addr1_buffer_r     <= fill_buffer_r;
      addr1_ctx_r        <= i_pixel.ctx;
      addr1_len_r        <= LEN_W'(beat_index >> 1);
      addr1_strip_r      <= i_pixel.strip;
      addr1_strip_last_r <= i_pixel.strip_last;
      addr1_x_r          <= segment_x;
      addr1_y_r          <= segment_y;
      addr1_base_r       <= i_warp_job[i_pixel.ctx].out_base;
      addr1_pitch_r      <= i_warp_job[i_pixel.ctx].out_pitch;
    end
  end

  // Row times pitch as two 12x16 partial products
  logic                    addr2_valid_r;
  buffer_t                 addr2_buffer_r;
  ctx_t                    addr2_ctx_r;
  logic    [    LEN_W-1:0] addr2_len_r;
  strip_t                  addr2_strip_r;
  logic                    addr2_strip_last_r;
  coord_t                  addr2_x_r;
  addr_t                   addr2_base_r;
  logic    [PRODUCT_W-1:0] addr2_low_r;
  logic    [PRODUCT_W-1:0] addr2_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr2_valid_r <= 1'b0;
    end else begin
      addr2_valid_r <= addr1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (addr1_valid_r) begin
      addr2_buffer_r     <= addr1_buffer_r;
      addr2_ctx_r        <= addr1_ctx_r;
      addr2_len_r        <= addr1_len_r;
      addr2_strip_r      <= addr1_strip_r;
      addr2_strip_last_r <= addr1_strip_last_r;
      addr2_x_r          <= addr1_x_r;
      addr2_base_r       <= addr1_base_r;
      addr2_low_r        <= PRODUCT_W'(addr1_y_r) * PRODUCT_W'(addr1_pitch_r[PITCH_HALF_W-1:0]);
      addr2_high_r       <= PRODUCT_W'(addr1_y_r) * PRODUCT_W'(addr1_pitch_r[31:PITCH_HALF_W]);
    end
  end

  // Row offset, and base plus column
  logic                  addr3_valid_r;
  buffer_t               addr3_buffer_r;
  ctx_t                  addr3_ctx_r;
  logic    [  LEN_W-1:0] addr3_len_r;
  strip_t                addr3_strip_r;
  logic                  addr3_strip_last_r;
  addr_t                 addr3_column_r;
  addr_t                 addr3_row_r;
  logic    [PRODUCT_W:0] row_high;

  assign row_high = (PRODUCT_W + 1)'(addr2_high_r)
      + (PRODUCT_W + 1)'(addr2_low_r[PRODUCT_W-1:PITCH_HALF_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr3_valid_r <= 1'b0;
    end else begin
      addr3_valid_r <= addr2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (addr2_valid_r) begin
      addr3_buffer_r     <= addr2_buffer_r;
      addr3_ctx_r        <= addr2_ctx_r;
      addr3_len_r        <= addr2_len_r;
      addr3_strip_r      <= addr2_strip_r;
      addr3_strip_last_r <= addr2_strip_last_r;
      addr3_column_r     <= addr2_base_r + ADDR_W'({addr2_x_r, 2'b00});
      addr3_row_r        <= ADDR_W'({row_high, addr2_low_r[PITCH_HALF_W-1:0]});
    end
  end

  // Burst address
  logic           addr4_valid_r;
  request_entry_t addr4_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr4_valid_r <= 1'b0;
    end else begin
      addr4_valid_r <= addr3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (addr3_valid_r) begin
      addr4_entry_r.buffer     <= addr3_buffer_r;
      addr4_entry_r.ctx        <= addr3_ctx_r;
      addr4_entry_r.addr       <= addr3_column_r + addr3_row_r;
      addr4_entry_r.len        <= addr3_len_r;
      addr4_entry_r.strip      <= addr3_strip_r;
      addr4_entry_r.strip_last <= addr3_strip_last_r;
    end
  end

  // Request queue, dropping segments of stopped contexts
  // The queues hold one entry a buffer at most, so their fill levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(NUM_BUFFERS+1)-1:0] queue_count;
  logic           [$clog2(NUM_BUFFERS+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       addr4_drop;
  // Read only by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       queue_valid;
  request_entry_t                             queue_head;
  logic                                       request_free;
  logic                                       head_drop;
  logic                                       load;
  logic                                       request_valid_r;
  mem_req_t                                   request_r;
  buffer_t                                    request_buffer_r;
  logic                                       request_accept;

  assign addr4_drop = addr4_valid_r && i_stop[addr4_entry_r.ctx];

  asw_fifo #(
      .WIDTH($bits(request_entry_t)),
      .DEPTH(NUM_BUFFERS)
  ) u_request_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (addr4_valid_r && !addr4_drop),
      .o_in_ready (queue_in_ready),
      .i_in_data  (addr4_entry_r),
      .o_out_valid(queue_valid),
      .i_out_ready(head_drop || load),
      .o_out_data (queue_head),
      .o_count    (queue_count)
  );

  // Request register and tag slots
  logic        [NUM_SLOTS-1:0] slot_free_r;
  slot_entry_t                 slot_table_r    [NUM_SLOTS];
  slot_t                       next_slot;
  slot_t                       completion_slot;

  assign request_accept = o_wr_req_valid && i_wr_req_ready;
  assign request_free = !request_valid_r || request_accept;
  assign head_drop = queue_valid && request_free && i_stop[queue_head.ctx];
  assign load = queue_valid && request_free && !i_stop[queue_head.ctx] && slot_free_r != '0;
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
          ctx: queue_head.ctx,
          addr: queue_head.addr,
          len: queue_head.len,
          tag: TAG_W'(next_slot)
      };
      request_buffer_r <= queue_head.buffer;
      slot_table_r[next_slot] <= '{
          ctx: queue_head.ctx,
          strip: queue_head.strip,
          strip_last: queue_head.strip_last
      };
    end
  end

  assign completion_slot = slot_t'(i_wr_cpl.tag);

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

  assign o_wr_req_valid = request_valid_r && i_rst_n;
  assign o_wr_req = request_r;

  // Beat sender, reading ahead into a three-entry queue while it has room
  // Read only by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        job_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        job_valid;
  beat_job_t                   job_head;
  word_t                       read_word_r;
  logic                        ram_read;
  logic                        read_last;
  logic                        in_flight_r;
  logic                        in_flight_last_r;
  logic      [      RAM_W-1:0] ram_read_data;
  // Read only by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        beat_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [OUT_COUNT_W-1:0] beat_queue_count;
  wr_beat_t                    beat_in;
  beat_job_t                   job_in;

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
      .i_write_enable (ram_write),
      .i_write_address(ram_write_address),
      .i_write_data   (ram_write_data)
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

  // Buffers return from a dropped segment or after their last read
  always_comb begin
    buffer_release = '0;
    if (addr4_drop) buffer_release[addr4_entry_r.buffer] = 1'b1;
    if (head_drop) buffer_release[queue_head.buffer] = 1'b1;
    if (ram_read && read_last) buffer_release[job_head.buffer] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_free_r <= '1;
    end else begin
      buffer_free_r <= (buffer_free_r & ~buffer_alloc) | buffer_release;
    end
  end

  // Strip completion
  logic          [NUM_CTX-1:0] poisoned_r;
  logic          [NUM_CTX-1:0] stop_r;
  slot_entry_t                 completion_entry;
  logic                        complete_valid_r;
  seg_complete_t               complete_r;

  assign completion_entry = slot_table_r[completion_slot];

  // An error or discard completion means the context is faulting, so we
  // complete none of its strips until its stop bit falls with its reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poisoned_r <= '0;
      stop_r     <= '0;
    end else begin
      stop_r <= i_stop;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_wr_cpl_valid && i_wr_cpl.ctx == CTX_W'(ctx) && i_wr_cpl.status != CPL_OK) begin
          poisoned_r[ctx] <= 1'b1;
        end else if (stop_r[ctx] && !i_stop[ctx]) begin
          poisoned_r[ctx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_valid_r <= 1'b0;
    end else begin
      complete_valid_r <= i_wr_cpl_valid && i_wr_cpl.status == CPL_OK
          && completion_entry.strip_last && !i_stop[completion_entry.ctx]
          && !poisoned_r[completion_entry.ctx];
    end
  end

  always_ff @(posedge i_clk) begin
    complete_r <= '{ctx: completion_entry.ctx, index: completion_entry.strip, status: SEG_DONE};
  end

  assign o_pixel_ready    = fill_valid_r && i_rst_n;
  assign o_complete_valid = complete_valid_r && i_rst_n;
  assign o_complete       = complete_r;

`ifndef SYNTHESIS
  // Request order per context, for the completion order check
  localparam int SEQ_W = 8;

  logic    [SEQ_W-1:0] request_seq_r      [    NUM_CTX];
  logic    [SEQ_W-1:0] completion_seq_r   [    NUM_CTX];
  logic    [SEQ_W-1:0] slot_seq_r         [  NUM_SLOTS];
  coord_t              buffer_x_r         [NUM_BUFFERS];
  ctx_t                buffer_ctx_r       [NUM_BUFFERS];
  buffer_t             in_flight_buffer_r;
  word_t               in_flight_word_r;
  int                  beats_owed_r;
  int                  beat_pixels_used;
  int                  word_pixels_used;

  // Pixels up to the last one marked valid
  always_comb begin
    beat_pixels_used = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_pixel.lane_valid[lane]) beat_pixels_used = lane + 1;
    end
    word_pixels_used = 0;
    for (int pixel = 0; pixel < WORD_PIXELS; pixel++) begin
      if (beat_in.strobe[pixel*PIXEL_BYTES]) word_pixels_used = pixel + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        request_seq_r[ctx]    <= '0;
        completion_seq_r[ctx] <= '0;
      end
      beats_owed_r <= 0;
    end else begin
      if (request_accept) begin
        request_seq_r[o_wr_req.ctx] <= request_seq_r[o_wr_req.ctx] + 1'b1;
        slot_seq_r[slot_t'(o_wr_req.tag)] <= request_seq_r[o_wr_req.ctx];
      end
      if (i_wr_cpl_valid) begin
        completion_seq_r[i_wr_cpl.ctx] <= slot_seq_r[completion_slot] + 1'b1;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (stop_r[ctx] && !i_stop[ctx]) completion_seq_r[ctx] <= request_seq_r[ctx];
      end
      beats_owed_r <= beats_owed_r + (request_accept ? 32'(o_wr_req.len) + 1 : 0)
          - ((o_wr_beat_valid && i_wr_beat_ready) ? 1 : 0);
    end
    if (first_beat) begin
      buffer_x_r[fill_buffer_r]   <= i_pixel.x;
      buffer_ctx_r[fill_buffer_r] <= i_pixel.ctx;
    end
    in_flight_buffer_r <= job_head.buffer;
    in_flight_word_r   <= read_word_r;
  end

  // Pixel port
  a_pixel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pixel_valid && !o_pixel_ready |=> i_pixel_valid && i_pixel == $past(
      i_pixel
  ));

  a_segment_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_keep && !i_pixel.segment_last |-> 32'(beat_index) < SEGMENT_BEATS - 1);

  a_segment_starts_on_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_beat |-> 32'(i_pixel.x) % SEGMENT_PIXELS == 0);

  a_segment_not_interleaved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_keep && continuing |-> i_pixel.ctx == fill_ctx_r && i_pixel.strip == fill_strip_r
      && i_pixel.y == fill_y_r && 32'(i_pixel.x) == 32'(fill_x_r) + LANES * 32'(fill_count_r));

  a_lanes_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_keep |-> 32'(i_pixel.x) + beat_pixels_used <= 32'(i_warp_job[i_pixel.ctx].width));

  a_strip_last_ends_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_keep && i_pixel.strip_last |-> i_pixel.segment_last);

  // Buffers and queues
  a_alloc_free_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (buffer_alloc & ~buffer_free_r) == '0);

  a_release_used_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (buffer_release & buffer_free_r) == '0);

  a_fill_buffer_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_valid_r |-> !buffer_free_r[fill_buffer_r]);

  a_request_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      addr4_valid_r && !addr4_drop |-> queue_in_ready);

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

  a_completion_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_cpl_valid && i_wr_cpl.status == CPL_OK && !poisoned_r[i_wr_cpl.ctx]
      |-> slot_seq_r[completion_slot] == completion_seq_r[i_wr_cpl.ctx]);

`endif

endmodule
