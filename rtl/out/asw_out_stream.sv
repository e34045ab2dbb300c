// Stream output of ASW_MV. We count the display's grants per channel, queue
// every stream strip that the scheduler starts, and pass the strips one by
// one through the in-place reorder buffer (write and read sides) to the
// header port and the AXI4-Stream. Strip completions wait in small queues
// for a cycle in which the strip writer sends none.
module asw_out_stream
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_out_stream_pkg::*;
#(
    parameter int OPEN_LIMIT = 3
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_grant_valid,
    output logic                                o_grant_ready,
    input  channel_t                            i_grant_channel,
    output logic          [STREAM_CHANNELS-1:0] o_stream_grant,
    input  logic                                i_start_valid,
    input  logic                                i_start_ready,
    // Only the context and index of a start, and the geometry, format and
    // channel of each job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_start_t                          i_start,
    input  warp_job_t     [        NUM_CTX-1:0] i_warp_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [        NUM_CTX-1:0] i_stop,
    input  logic                                i_pixel_valid,
    output logic                                o_pixel_ready,
    input  pixel_beat_t                         i_pixel,
    output logic                                o_hdr_valid,
    input  logic                                i_hdr_ready,
    output channel_t                            o_hdr_channel,
    output seg_index_t                          o_hdr_strip,
    output lines_t                              o_hdr_lines,
    output coord_t                              o_hdr_width,
    output logic                                o_hdr_error,
    output logic                                o_tvalid,
    input  logic                                i_tready,
    output stream_data_t                        o_tdata,
    output logic                                o_tuser,
    output logic                                o_tlast,
    output channel_t                            o_tdest,
    input  logic                                i_other_complete,
    output logic                                o_complete_valid,
    output seg_complete_t                       o_complete,
    output logic          [        NUM_CTX-1:0] o_ctx_busy,
    input  logic          [               31:0] i_watchdog,
    output logic                                o_watchdog_event
);

  localparam int START_DEPTH = OPEN_LIMIT + 1;
  localparam int OPEN_W = $clog2(OPEN_LIMIT + 2);
  localparam int COMPLETE_DEPTH = 4;

  // Grant counters. GRANT_READY comes from a registered full flag, because
  // the path from the grant channel input to it is port to port.
  logic     [        GRANT_W-1:0] grants_r      [STREAM_CHANNELS];
  logic     [        GRANT_W-1:0] grants_next   [STREAM_CHANNELS];
  logic     [STREAM_CHANNELS-1:0] grants_full_r;
  logic                           grant_taken;
  logic                           take;
  channel_t                       take_channel;
  logic     [         OPEN_W-1:0] open_count_r;
  logic                           close_valid;

  assign take = i_start_valid && i_start_ready && i_warp_job[i_start.ctx].to_stream;
  assign take_channel = i_warp_job[i_start.ctx].channel;
  assign o_grant_ready = i_rst_n && !grants_full_r[i_grant_channel];
  assign grant_taken = i_grant_valid && o_grant_ready;

  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      grants_next[channel] = grants_r[channel]
          + GRANT_W'(grant_taken && i_grant_channel == CHANNEL_W'(channel))
          - GRANT_W'(take && take_channel == CHANNEL_W'(channel));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < STREAM_CHANNELS; channel++) grants_r[channel] <= '0;
      grants_full_r <= '0;
    end else begin
      for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
        grants_r[channel] <= grants_next[channel];
        grants_full_r[channel] <= grants_next[channel] == GRANT_W'(MAX_GRANTS);
      end
    end
  end

  // Strips started and not yet closed. A grant is shown only below
  // OPEN_LIMIT, so the start queue never overflows.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_count_r <= '0;
    end else begin
      open_count_r <= open_count_r + OPEN_W'(take) - OPEN_W'(close_valid);
    end
  end

  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      o_stream_grant[channel] = i_rst_n && grants_r[channel] != '0
          && 32'(open_count_r) < OPEN_LIMIT;
    end
  end

  // Strip geometry, one stage after the start
  logic                 take_r;
  ctx_t                 take_ctx_r;
  seg_index_t           take_strip_r;
  channel_t             take_channel_r;
  coord_t               take_width_r;
  texel_format_e        take_format_r;
  lines_t               take_rows_r;
  logic          [16:0] take_rows_left_r;
  lines_t               lines;
  block_t               blocks;
  logic          [15:0] segments;
  logic          [ 5:0] last_column;
  stream_strip_t        start_entry;
  logic                 start_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
    end else begin
      take_r <= take;
    end
  end

  // Stream strips have 8 or 16 rows, so the strip's first row is a shift
  always_ff @(posedge i_clk) begin
    if (take) begin
      take_ctx_r <= i_start.ctx;
      take_strip_r <= i_start.index;
      take_channel_r <= take_channel;
      take_width_r <= i_warp_job[i_start.ctx].width;
      take_format_r <= i_warp_job[i_start.ctx].format;
      take_rows_r <= LINES_W'(i_warp_job[i_start.ctx].strip_rows);
      take_rows_left_r <= 17'(i_warp_job[i_start.ctx].height) - (i_warp_job[i_start.ctx].strip_rows[4]
          ? {1'b0, i_start.index} << 4 : {1'b0, i_start.index} << 3);
    end
  end

  assign lines = (take_rows_left_r < 17'(take_rows_r)) ? LINES_W'(take_rows_left_r) : take_rows_r;
  assign blocks = BLOCK_W'((take_width_r + COORD_W'(SEGMENT_PIXELS - 1)) >> $clog2(SEGMENT_PIXELS));
  assign segments = 16'(lines) * 16'(blocks);
  assign last_column = take_width_r[$clog2(SEGMENT_PIXELS)-1:0] - 1'b1;

  assign start_entry = '{
          ctx: take_ctx_r,
          strip: take_strip_r,
          channel: take_channel_r,
          width: take_width_r,
          format: take_format_r,
          lines: lines,
          blocks: blocks,
          last_beats: BEAT_COUNT_W'(last_column >> $clog2(LANES)) + 1'b1,
          last_segment: SEGMENT_W'(segments - 1'b1)
      };

  logic                                      open_valid;
  logic                                      open_ready;
  stream_strip_t                             open_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(START_DEPTH+1)-1:0] start_count;
  /* verilator lint_on UNUSEDSIGNAL */

  asw_fifo #(
      .WIDTH($bits(stream_strip_t)),
      .DEPTH(START_DEPTH)
  ) u_start_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (take_r),
      .o_in_ready (start_ready),
      .i_in_data  (start_entry),
      .o_out_valid(open_valid),
      .i_out_ready(open_ready),
      .o_out_data (open_entry),
      .o_count    (start_count)
  );

  // Pixel input buffer
  logic                      pixel_valid;
  logic                      pixel_ready;
  pixel_beat_t               pixel;
  logic        [NUM_CTX-1:0] input_held;

  asw_out_pixel_input u_input (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pixel_valid(i_pixel_valid),
      .o_pixel_ready(o_pixel_ready),
      .i_pixel      (i_pixel),
      .o_pixel_valid(pixel_valid),
      .i_pixel_ready(pixel_ready),
      .o_pixel      (pixel),
      .o_ctx_held   (input_held)
  );

  // Contexts holding a strip that is started and not yet closed, or a beat
  // in the input buffer
  localparam int HELD_W = $clog2(OPEN_LIMIT + 2);

  logic [HELD_W-1:0] held_r    [NUM_CTX];
  ctx_t              close_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) held_r[ctx] <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        held_r[ctx] <= held_r[ctx] + HELD_W'(take && i_start.ctx == CTX_W'(ctx))
            - HELD_W'(close_valid && close_ctx == CTX_W'(ctx));
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_ctx_busy[ctx] = i_rst_n && (held_r[ctx] != '0 || input_held[ctx]);
    end
  end

  // Reorder buffer
  logic          read_active;
  segment_t      read_segments;
  logic          ram_write;
  word_t         ram_write_address;
  stream_data_t  ram_write_data;
  logic          ram_read;
  word_t         ram_read_address;
  stream_data_t  ram_read_data;
  stream_read_t  close_info;
  logic          stopped_complete_valid;
  seg_complete_t stopped_complete;
  logic          done_complete_valid;
  seg_complete_t done_complete;

  asw_out_stream_write u_write (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_open_valid    (open_valid),
      .o_open_ready    (open_ready),
      .i_open          (open_entry),
      .i_pixel_valid   (pixel_valid),
      .o_pixel_ready   (pixel_ready),
      .i_pixel         (pixel),
      .i_stop          (i_stop),
      .i_read_active   (read_active),
      .i_read_segments (read_segments),
      .o_ram_write     (ram_write),
      .o_ram_address   (ram_write_address),
      .o_ram_data      (ram_write_data),
      .o_close_valid   (close_valid),
      .o_close         (close_info),
      .o_close_ctx     (close_ctx),
      .o_complete_valid(stopped_complete_valid),
      .o_complete      (stopped_complete)
  );

  asw_ram_1r1w #(
      .WORDS(BUFFER_WORDS),
      .WIDTH(STREAM_DATA_W)
  ) u_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (ram_read),
      .i_read_address (ram_read_address),
      .o_read_data    (ram_read_data),
      .i_write_enable (ram_write),
      .i_write_address(ram_write_address),
      .i_write_data   (ram_write_data)
  );

  asw_out_stream_read u_read (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_close_valid   (close_valid),
      .i_close         (close_info),
      .o_read_active   (read_active),
      .o_read_segments (read_segments),
      .o_ram_read      (ram_read),
      .o_ram_address   (ram_read_address),
      .i_ram_data      (ram_read_data),
      .o_hdr_valid     (o_hdr_valid),
      .i_hdr_ready     (i_hdr_ready),
      .o_hdr_channel   (o_hdr_channel),
      .o_hdr_strip     (o_hdr_strip),
      .o_hdr_lines     (o_hdr_lines),
      .o_hdr_width     (o_hdr_width),
      .o_hdr_error     (o_hdr_error),
      .o_tvalid        (o_tvalid),
      .i_tready        (i_tready),
      .o_tdata         (o_tdata),
      .o_tuser         (o_tuser),
      .o_tlast         (o_tlast),
      .o_tdest         (o_tdest),
      .o_complete_valid(done_complete_valid),
      .o_complete      (done_complete),
      .i_watchdog      (i_watchdog),
      .o_watchdog_event(o_watchdog_event)
  );

  // Completions of delivered and of stopped strips, each in a queue of
  // its own, sent in cycles in which the strip writer sends none
  logic          [1:0]                               complete_ready;
  logic          [1:0]                               complete_queued;
  logic          [1:0]                               complete_take;
  seg_complete_t [1:0]                               complete_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [1:0][$clog2(COMPLETE_DEPTH+1)-1:0] complete_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign complete_take[0] = complete_queued[0] && !i_other_complete;
  assign complete_take[1] = complete_queued[1] && !i_other_complete && !complete_queued[0];

  asw_fifo #(
      .WIDTH($bits(seg_complete_t)),
      .DEPTH(COMPLETE_DEPTH)
  ) u_done_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (done_complete_valid),
      .o_in_ready (complete_ready[0]),
      .i_in_data  (done_complete),
      .o_out_valid(complete_queued[0]),
      .i_out_ready(complete_take[0]),
      .o_out_data (complete_head[0]),
      .o_count    (complete_count[0])
  );

  asw_fifo #(
      .WIDTH($bits(seg_complete_t)),
      .DEPTH(COMPLETE_DEPTH)
  ) u_stopped_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (stopped_complete_valid),
      .o_in_ready (complete_ready[1]),
      .i_in_data  (stopped_complete),
      .o_out_valid(complete_queued[1]),
      .i_out_ready(complete_take[1]),
      .o_out_data (complete_head[1]),
      .o_count    (complete_count[1])
  );

  assign o_complete_valid = complete_take != '0 && i_rst_n;
  assign o_complete = complete_queued[0] ? complete_head[0] : complete_head[1];

`ifndef SYNTHESIS
  a_take_has_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> grants_r[take_channel] != '0 && !i_start.resume);

  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r |-> start_ready);

  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(open_count_r) <= OPEN_LIMIT);

  a_complete_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!done_complete_valid || complete_ready[0]) && (!stopped_complete_valid || complete_ready[1]));

  a_full_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grants_full_r[0] == (grants_r[0] == GRANT_W'(MAX_GRANTS))
      && grants_full_r[1] == (grants_r[1] == GRANT_W'(MAX_GRANTS))
      && grants_full_r[2] == (grants_r[2] == GRANT_W'(MAX_GRANTS))
      && grants_full_r[3] == (grants_r[3] == GRANT_W'(MAX_GRANTS)));

  a_stream_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> i_warp_job[i_start.ctx].strip_rows == 7'd8
      || i_warp_job[i_start.ctx].strip_rows == 7'd16);

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_grant_ready && !o_pixel_ready && !o_hdr_valid && !o_tvalid
      && !o_complete_valid && o_stream_grant == '0 && o_ctx_busy == '0);
`endif

endmodule
