// Stream read side. A closed strip is offered on the header port once the
// beats of the strip before have left, and after the header handshake its
// lines are read from the reorder buffer in line order into a three-beat
// queue and an output register that drives the stream. The read sequence uses
// the step of the next strip, so each read frees the address that the next
// strip writes next.
module asw_out_stream_read
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_out_stream_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_close_valid,
    input  stream_read_t         i_close,
    output logic                 o_read_active,
    output segment_t             o_read_segments,
    output logic                 o_ram_read,
    output word_t                o_ram_address,
    input  stream_data_t         i_ram_data,
    output logic                 o_hdr_valid,
    input  logic                 i_hdr_ready,
    output channel_t             o_hdr_channel,
    output seg_index_t           o_hdr_strip,
    output lines_t               o_hdr_lines,
    output coord_t               o_hdr_width,
    output logic                 o_hdr_error,
    output logic                 o_tvalid,
    input  logic                 i_tready,
    output stream_data_t         o_tdata,
    output logic                 o_tuser,
    output logic                 o_tlast,
    output channel_t             o_tdest,
    output logic                 o_complete_valid,
    output seg_complete_t        o_complete,
    input  logic          [31:0] i_watchdog,
    output logic                 o_watchdog_event
);

  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    stream_data_t data;
    logic         user;
    logic         last;
    channel_t     dest;
    logic         strip_last;
  } out_beat_t;

  // Strip being offered or read
  logic                           loaded_r;
  logic                           header_r;
  logic                           reading_r;
  stream_read_t                   strip_r;
  segment_t                       index_r;
  segment_t                       address_r;
  block_t                         block_r;
  beat_t                          beat_r;

  logic                           header_taken;
  logic                           room;
  logic                           ram_read;
  logic                           last_block;
  logic                           segment_end;
  logic                           strip_end;
  beat_count_t                    segment_beats;
  logic                           in_flight_r;
  out_beat_t                      in_flight_meta_r;
  logic         [OUT_COUNT_W-1:0] queue_count;
  logic                           queue_ready;
  logic                           stream_valid_r;

  assign header_taken = o_hdr_valid && i_hdr_ready;
  // The output register is one more place behind the queue
  assign room = 32'(queue_count) + 32'(in_flight_r) + 32'(stream_valid_r) < OUT_DEPTH + 1;
  assign ram_read = reading_r && room;
  assign last_block = block_r == strip_r.blocks - 1'b1;
  assign segment_beats = last_block ? strip_r.last_beats : beat_count_t'(SEGMENT_BEATS);
  assign segment_end = BEAT_COUNT_W'(beat_r) == segment_beats - 1'b1;
  assign strip_end = segment_end && index_r == strip_r.last_segment;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r  <= 1'b0;
      header_r  <= 1'b0;
      reading_r <= 1'b0;
    end else begin
      if (i_close_valid) begin
        loaded_r <= 1'b1;
        header_r <= 1'b1;
      end else begin
        if (header_taken) begin
          header_r  <= 1'b0;
          reading_r <= 1'b1;
        end
        if (ram_read && strip_end) begin
          loaded_r  <= 1'b0;
          reading_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_close_valid) begin
      strip_r   <= i_close;
      index_r   <= '0;
      address_r <= '0;
      block_r   <= '0;
      beat_r    <= '0;
    end else if (ram_read) begin
      beat_r <= segment_end ? '0 : beat_r + 1'b1;
      if (segment_end) begin
        index_r <= index_r + 1'b1;
        address_r <= next_address(
            address_r, strip_r.step, strip_r.last_segment, index_r + 1'b1 == strip_r.last_segment
        );
        block_r <= last_block ? '0 : block_r + 1'b1;
      end
    end
  end

  assign o_read_active = loaded_r;
  assign o_read_segments = index_r;
  assign o_ram_read = ram_read;
  assign o_ram_address = {address_r, beat_r};

  // Header, offered once the previous strip has left the queue
  assign o_hdr_valid = i_rst_n && header_r && queue_count == '0 && !in_flight_r && !stream_valid_r;
  assign o_hdr_channel = strip_r.channel;
  assign o_hdr_strip = strip_r.strip;
  assign o_hdr_lines = strip_r.lines;
  assign o_hdr_width = strip_r.width;
  assign o_hdr_error = strip_r.error;

  // Output queue
  out_beat_t queue_in;
  out_beat_t queue_out;
  logic      queue_valid;
  logic      stream_free;
  out_beat_t stream_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 1'b0;
    end else begin
      in_flight_r <= ram_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_read) begin
      in_flight_meta_r <= '{
          data: '0,
          user: index_r == '0 && beat_r == '0,
          last: last_block && segment_end,
          dest: strip_r.channel,
          strip_last: strip_end && !strip_r.error
      };
    end
  end

  always_comb begin
    queue_in = in_flight_meta_r;
    queue_in.data = i_ram_data;
  end

  asw_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (in_flight_r),
      .o_in_ready (queue_ready),
      .i_in_data  (queue_in),
      .o_out_valid(queue_valid),
      .i_out_ready(stream_free),
      .o_out_data (queue_out),
      .o_count    (queue_count)
  );

  // Stream outputs straight from a register
  assign stream_free = !stream_valid_r || i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r <= 1'b0;
    end else if (stream_free) begin
      stream_valid_r <= queue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_free && queue_valid) stream_r <= queue_out;
  end

  assign o_tvalid = stream_valid_r && i_rst_n;
  assign o_tdata  = stream_r.data;
  assign o_tuser  = stream_r.user;
  assign o_tlast  = stream_r.last;
  assign o_tdest  = stream_r.dest;

  // Completion once the last beat of a strip that was not stopped has left.
  // The next strip can be loaded before that, so its identity is kept here.
  ctx_t       done_ctx_r;
  seg_index_t done_strip_r;
  logic       done_taken;

  assign done_taken = o_tvalid && i_tready && stream_r.strip_last;

  always_ff @(posedge i_clk) begin
    if (ram_read && strip_end) begin
      done_ctx_r   <= strip_r.ctx;
      done_strip_r <= strip_r.strip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_complete_valid <= 1'b0;
    end else begin
      o_complete_valid <= done_taken;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_taken) begin
      o_complete <= '{ctx: done_ctx_r, index: done_strip_r, status: SEG_DONE};
    end
  end

  // TREADY watchdog, one event a stall
  logic [31:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= '0;
    end else if (o_tvalid && !i_tready) begin
      if (stall_r != '1) stall_r <= stall_r + 1'b1;
    end else begin
      stall_r <= '0;
    end
  end

  assign o_watchdog_event = i_rst_n && o_tvalid && !i_tready && i_watchdog != '0
      && stall_r + 1'b1 == i_watchdog;

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r |-> queue_ready);

  a_close_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_valid |-> !loaded_r);

  a_header_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_valid && !i_hdr_ready |=> o_hdr_valid && $stable(
      {o_hdr_channel, o_hdr_strip, o_hdr_lines, o_hdr_width, o_hdr_error}
  ));

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      {o_tdata, o_tuser, o_tlast, o_tdest}
  ));

  a_read_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_read |-> !header_r && loaded_r);

  a_address_in_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loaded_r |-> address_r <= strip_r.last_segment && index_r <= strip_r.last_segment);

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n ##1 !i_rst_n |-> !o_tvalid && !o_hdr_valid && !o_watchdog_event && !o_complete_valid);
`endif

endmodule
