// Segment collection of the strip writer. We take pixel beats into the
// current buffer of a pool of NUM_BUFFERS and write them to the buffer RAM two
// beats to a word. A closed segment is handed on with its buffer and position,
// and a new buffer is taken at once. The per-context and best-effort buffer
// limits gate the beats from the input buffer. Beats of a given-up strip, or
// of a suspended strip whose tail the issue stage has dropped, are dropped
// without a buffer, and its open segment is abandoned.
module asw_out_strip_fill
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int NUM_BUFFERS     = 8,
    parameter int RESERVE_BUFFERS = 3,
    parameter int CONTEXT_RESERVE = 2
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_pixel_valid,
    output logic                                            o_pixel_ready,
    input  pixel_beat_t                                     i_pixel,
    // Only the width of each job is used, by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_job_t   [                      NUM_CTX-1:0] i_warp_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [                      NUM_CTX-1:0] i_stop,
    input  logic                                            i_give_up_valid,
    input  ctx_t                                            i_give_up_ctx,
    input  seg_index_t                                      i_give_up_strip,
    input  logic        [                      NUM_CTX-1:0] i_tail_drop,
    input  seg_index_t  [                      NUM_CTX-1:0] i_tail_strip,
    input  logic        [                      NUM_CTX-1:0] i_deadline_class,
    input  logic                                            i_pixel_room,
    input  logic        [                  NUM_BUFFERS-1:0] i_buffer_release,
    output logic                                            o_accept,
    output logic                                            o_beat_drop,
    output logic                                            o_close,
    output logic        [          $clog2(NUM_BUFFERS)-1:0] o_close_buffer,
    output logic        [                        LEN_W-1:0] o_close_len,
    output coord_t                                          o_close_x,
    output coord_t                                          o_close_y,
    output logic                                            o_buffer_write,
    output logic        [$clog2(NUM_BUFFERS*MAX_BEATS)-1:0] o_buffer_write_address,
    output logic        [      BEAT_BYTES/4+AXI_DATA_W-1:0] o_buffer_write_data,
    output logic        [                  NUM_BUFFERS-1:0] o_buffer_free,
    output logic        [                      NUM_CTX-1:0] o_fill_held,
    output logic                                            o_head_wait
);

  localparam int PIXEL_BYTES = 4;
  localparam int SEGMENT_BEATS = SEGMENT_PIXELS / LANES;
  localparam int SEGMENT_X_W = $clog2(SEGMENT_PIXELS);
  localparam int WORD_PIXELS = BEAT_BYTES / PIXEL_BYTES;
  localparam int BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int WORD_W = $clog2(MAX_BEATS);
  localparam int SEGMENT_COUNT_W = $clog2(SEGMENT_BEATS);
  localparam int HALF_W = LANES * 32;
  localparam int RAM_W = WORD_PIXELS + AXI_DATA_W;
  localparam int BEST_EFFORT_LIMIT = NUM_BUFFERS - RESERVE_BUFFERS;
  // One best-effort buffer is kept back from any single best-effort context
  localparam int BEST_EFFORT_CONTEXT_LIMIT = BEST_EFFORT_LIMIT - 1;
  localparam int CONTEXT_LIMIT = NUM_BUFFERS - CONTEXT_RESERVE;
  localparam int HELD_W = $clog2(NUM_BUFFERS + 1);

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SEGMENT_COUNT_W-1:0] segment_count_t;

  function automatic buffer_t lowest_buffer(logic [NUM_BUFFERS-1:0] mask);
    buffer_t index = '0;
    for (int i = NUM_BUFFERS - 1; i >= 0; i--) begin
      if (mask[i]) index = BUFFER_W'(i);
    end
    return index;
  endfunction

  // Buffer pool
  logic           [NUM_BUFFERS-1:0] buffer_free_r;
  logic           [NUM_BUFFERS-1:0] buffer_alloc;

  // Segment fill
  logic                             fill_valid_r;
  buffer_t                          fill_buffer_r;
  logic                             fill_active_r;
  segment_count_t                   fill_count_r;
  ctx_t                             fill_ctx_r;
  seg_index_t                       fill_strip_r;
  coord_t                           fill_x_r;
  coord_t                           fill_y_r;
  logic           [      LANES-1:0] half_lanes_r;
  logic           [     HALF_W-1:0] half_pixels_r;
  logic                             accept;
  logic                             given_up;
  logic                             abandon;
  logic                             continuing;
  logic                             beat_keep;
  logic                             beat_drop;
  logic                             first_beat;
  logic                             close;
  segment_count_t                   beat_index;
  coord_t                           segment_x;
  coord_t                           segment_y;
  logic                             ram_write;
  logic           [      RAM_W-1:0] ram_write_data;

  assign accept = i_pixel_valid && o_pixel_ready;
  assign given_up = ((i_give_up_valid && i_pixel.ctx == i_give_up_ctx
      && i_pixel.strip == i_give_up_strip) || (i_tail_drop[i_pixel.ctx]
      && i_tail_strip[i_pixel.ctx] == i_pixel.strip)) && !i_stop[i_pixel.ctx];
  assign abandon = fill_active_r && (i_stop[fill_ctx_r] || (i_give_up_valid
      && fill_ctx_r == i_give_up_ctx && fill_strip_r == i_give_up_strip)
      || (i_tail_drop[fill_ctx_r] && i_tail_strip[fill_ctx_r] == fill_strip_r));

  // A beat at a block start always opens a new segment. A partial segment can
  // only be left open by beats that reach us after their context was reset,
  // and joining them to the next segment would misplace that segment.
  assign continuing = fill_active_r && !abandon && i_pixel.ctx == fill_ctx_r
      && i_pixel.x[SEGMENT_X_W-1:0] != '0;

  assign beat_keep = accept && !i_stop[i_pixel.ctx] && !given_up;
  assign beat_drop = accept && i_stop[i_pixel.ctx];
  assign first_beat = beat_keep && !continuing;
  assign close = beat_keep && i_pixel.segment_last;
  assign beat_index = continuing ? fill_count_r : '0;
  assign segment_x = continuing ? fill_x_r : i_pixel.x;
  assign segment_y = continuing ? fill_y_r : i_pixel.y;

  // A word is written with its second beat, or alone at the end of an odd segment
  assign ram_write = beat_keep && (beat_index[0] || i_pixel.segment_last);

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_free_r <= '1;
    end else begin
      buffer_free_r <= (buffer_free_r & ~buffer_alloc) | i_buffer_release;
    end
  end

  // Buffer limits. Best-effort contexts together hold at most
  // BEST_EFFORT_LIMIT buffers, so a throttled context leaves RESERVE_BUFFERS
  // to the deadline contexts, and no context holds more than CONTEXT_LIMIT.
  // One best-effort context holds at most BEST_EFFORT_CONTEXT_LIMIT, so a
  // throttled one always leaves a buffer to a second best-effort context.
  // A buffer keeps the context and class of the segment that opened it.
  logic [NUM_BUFFERS-1:0] buffer_used_r;
  logic [NUM_BUFFERS-1:0] buffer_best_effort_r;
  ctx_t                   buffer_owner_r           [NUM_BUFFERS];
  logic [     HELD_W-1:0] best_effort_held;
  logic [     HELD_W-1:0] context_held;
  logic [     HELD_W-1:0] context_best_effort_held;
  logic                   best_effort_room;
  logic                   buffer_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_used_r <= '0;
      buffer_best_effort_r <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
        if (first_beat && fill_buffer_r == BUFFER_W'(buffer)) begin
          buffer_used_r[buffer] <= 1'b1;
          buffer_best_effort_r[buffer] <= !i_deadline_class[i_pixel.ctx];
        end else if (i_buffer_release[buffer] || (abandon && fill_buffer_r == BUFFER_W'(buffer))) begin
          buffer_used_r[buffer] <= 1'b0;
          buffer_best_effort_r[buffer] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_beat) buffer_owner_r[fill_buffer_r] <= i_pixel.ctx;
  end

  always_comb begin
    best_effort_held = '0;
    context_held = '0;
    context_best_effort_held = '0;
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      best_effort_held += HELD_W'(buffer_best_effort_r[buffer]);
      context_held += HELD_W'(buffer_used_r[buffer] && buffer_owner_r[buffer] == i_pixel.ctx);
      context_best_effort_held +=
          HELD_W'(buffer_best_effort_r[buffer] && buffer_owner_r[buffer] == i_pixel.ctx);
    end
  end

  assign best_effort_room = 32'(best_effort_held) < BEST_EFFORT_LIMIT
      && 32'(context_best_effort_held) < BEST_EFFORT_CONTEXT_LIMIT;
  assign buffer_room = continuing || i_stop[i_pixel.ctx] || (32'(context_held) < CONTEXT_LIMIT
      && (i_deadline_class[i_pixel.ctx] || best_effort_room));

  // The record room and the buffer limits are looked up with the beat's
  // context, so they only gate a valid beat. A given-up beat needs neither.
  assign o_pixel_ready = ((fill_valid_r && ((i_pixel_room && buffer_room) || !i_pixel_valid))
      || given_up) && i_rst_n;

  // Given-up beats stay out of the strip records
  assign o_accept = accept && !given_up;
  assign o_beat_drop = beat_drop;
  assign o_close = close;
  assign o_close_buffer = fill_buffer_r;
  assign o_close_len = LEN_W'(beat_index >> 1);
  assign o_close_x = segment_x;
  assign o_close_y = segment_y;
  assign o_buffer_write = ram_write;
  assign o_buffer_write_address = {fill_buffer_r, word_t'(beat_index >> 1)};
  assign o_buffer_write_data = ram_write_data;
  assign o_buffer_free = buffer_free_r;
  assign o_fill_held = fill_active_r ? NUM_CTX'(1) << fill_ctx_r : '0;
  assign o_head_wait = i_pixel_valid && !o_pixel_ready && i_rst_n;

`ifndef SYNTHESIS
  int beat_pixels_used;

  // Pixels up to the last one marked valid
  always_comb begin
    beat_pixels_used = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_pixel.lane_valid[lane]) beat_pixels_used = lane + 1;
    end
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
      beat_keep && continuing |-> i_pixel.strip == fill_strip_r
      && i_pixel.y == fill_y_r && 32'(i_pixel.x) == 32'(fill_x_r) + LANES * 32'(fill_count_r));

  a_segment_not_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_beat |-> !fill_active_r || abandon);

  a_lanes_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_keep |-> 32'(i_pixel.x) + beat_pixels_used <= 32'(i_warp_job[i_pixel.ctx].width));

  a_strip_last_ends_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_pixel.strip_last |-> i_pixel.segment_last);

  // Buffers
  a_alloc_free_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (buffer_alloc & ~buffer_free_r) == '0);

  a_release_used_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_buffer_release & buffer_free_r) == '0);

  a_best_effort_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(best_effort_held) <= BEST_EFFORT_LIMIT && (buffer_used_r & buffer_free_r) == '0
      && (buffer_best_effort_r & ~buffer_used_r) == '0);

  a_context_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pixel_valid |-> 32'(context_held) <= CONTEXT_LIMIT);

  // A best-effort beat that needs a new buffer and finds none
  logic [HELD_W-1:0] best_effort_held_by[NUM_CTX];
  logic              best_effort_wait;
  logic              best_effort_over;

  always_comb begin
    best_effort_over = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      best_effort_held_by[ctx] = '0;
      for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
        best_effort_held_by[ctx] +=
            HELD_W'(buffer_best_effort_r[buffer] && buffer_owner_r[buffer] == CTX_W'(ctx));
      end
      if (CTX_W'(ctx) != i_pixel.ctx && 32'(best_effort_held_by[ctx]) > BEST_EFFORT_CONTEXT_LIMIT) begin
        best_effort_over = 1'b1;
      end
    end
  end

  assign best_effort_wait = i_pixel_valid && !i_deadline_class[i_pixel.ctx]
      && !i_stop[i_pixel.ctx] && !given_up && !continuing && !(fill_valid_r && buffer_room);

  a_best_effort_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) best_effort_wait |-> !best_effort_over);

  c_best_effort_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) best_effort_wait);

  a_fill_buffer_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_valid_r |-> !buffer_free_r[fill_buffer_r]);
`endif

endmodule
