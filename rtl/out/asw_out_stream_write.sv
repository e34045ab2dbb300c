// Stream write side. We open one started stream strip at a time and write its
// beats into the reorder buffer, segment t at t·S mod (N - 1) and the last one
// at N - 1, each only after the strip before has read that address. A strip
// whose context stops is finished with zero beats and closed with its error flag.
module asw_out_stream_write
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_out_stream_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_open_valid,
    output logic                        o_open_ready,
    input  stream_strip_t               i_open,
    input  logic                        i_pixel_valid,
    output logic                        o_pixel_ready,
    input  pixel_beat_t                 i_pixel,
    input  logic          [NUM_CTX-1:0] i_stop,
    input  logic                        i_read_active,
    input  segment_t                    i_read_segments,
    output logic                        o_ram_write,
    output word_t                       o_ram_address,
    output stream_data_t                o_ram_data,
    output logic                        o_close_valid,
    output stream_read_t                o_close,
    output ctx_t                        o_close_ctx,
    output logic                        o_complete_valid,
    output seg_complete_t               o_complete
);

  // Open strip
  logic          open_r;
  stream_strip_t strip_r;
  segment_t      step_r;
  logic          closing_r;
  segment_t      index_r;
  segment_t      address_r;
  lines_t        row_r;
  block_t        block_r;
  beat_t         beat_r;

  // Step of the next strip
  segment_t      next_step_r;
  lines_t        rows_left_r;

  // Geometry of the strip written last
  logic          previous_valid_r;
  coord_t        previous_width_r;
  lines_t        previous_lines_r;

  logic          open;
  logic          same_geometry;
  logic          stopped;
  logic          permit;
  logic          beat_drop;
  logic          beat_keep;
  logic          fill;
  logic          advance;
  logic          segment_end;
  logic          strip_end;
  logic          last_block;
  beat_count_t   segment_beats;

  assign same_geometry = previous_valid_r && i_open.width == previous_width_r
      && i_open.lines == previous_lines_r;
  assign open = i_open_valid && !open_r && rows_left_r == '0 && (!i_read_active || same_geometry);
  assign o_open_ready = open;

  // A segment is written once the strip before has read it. The last one also
  // waits for the next step, which the read side needs at the close.
  assign permit = open_r && (!i_read_active || i_read_segments > index_r)
      && (index_r != strip_r.last_segment || rows_left_r == '0);

  assign stopped = closing_r || i_stop[strip_r.ctx];
  assign last_block = block_r == strip_r.blocks - 1'b1;
  assign segment_beats = last_block ? strip_r.last_beats : beat_count_t'(SEGMENT_BEATS);
  assign segment_end = BEAT_COUNT_W'(beat_r) == segment_beats - 1'b1;
  assign strip_end = segment_end && index_r == strip_r.last_segment;

  // Beats of a stopped context are dropped, whichever strip they belong to
  assign o_pixel_ready = i_rst_n && (i_stop[i_pixel.ctx] || (open_r && !stopped && permit
      && i_pixel.ctx == strip_r.ctx && i_pixel.strip == strip_r.strip));
  assign beat_drop = i_pixel_valid && o_pixel_ready && i_stop[i_pixel.ctx];
  assign beat_keep = i_pixel_valid && o_pixel_ready && !i_stop[i_pixel.ctx];
  assign fill = open_r && stopped && permit;
  assign advance = beat_keep || fill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      closing_r <= 1'b0;
      rows_left_r <= '0;
      previous_valid_r <= 1'b0;
    end else begin
      if (open) begin
        open_r <= 1'b1;
        closing_r <= i_stop[i_open.ctx];
        rows_left_r <= i_open.lines;
      end else begin
        if (advance && strip_end) open_r <= 1'b0;
        if (open_r && i_stop[strip_r.ctx]) closing_r <= 1'b1;
        if (rows_left_r != '0) rows_left_r <= rows_left_r - 1'b1;
      end
      if (advance && strip_end) begin
        previous_valid_r <= 1'b1;
      end
    end
  end

  // Strip fields, position and address
  always_ff @(posedge i_clk) begin
    if (open) begin
      strip_r   <= i_open;
      step_r    <= i_read_active ? next_step_r : SEGMENT_W'(1);
      index_r   <= '0;
      address_r <= '0;
      row_r     <= '0;
      block_r   <= '0;
      beat_r    <= '0;
    end else if (advance) begin
      beat_r <= segment_end ? '0 : beat_r + 1'b1;
      if (segment_end) begin
        index_r <= index_r + 1'b1;
        address_r <= next_address(
            address_r, step_r, strip_r.last_segment, index_r + 1'b1 == strip_r.last_segment
        );
        if (row_r == strip_r.lines - 1'b1) begin
          row_r   <= '0;
          block_r <= block_r + 1'b1;
        end else begin
          row_r <= row_r + 1'b1;
        end
      end
    end
    if (advance && strip_end) begin
      previous_width_r <= strip_r.width;
      previous_lines_r <= strip_r.lines;
    end
  end

  // S·rows mod (N - 1), one modular addition a cycle after the open
  always_ff @(posedge i_clk) begin
    if (open) begin
      next_step_r <= '0;
    end else if (rows_left_r != '0) begin
      next_step_r <= next_address(next_step_r, step_r, strip_r.last_segment, 1'b0);
    end
  end

  // Buffer write, past-width lanes zeroed
  stream_data_t beat_data;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_data[lane*32+:32] = i_pixel.lane_valid[lane] ?
          stream_pixel(i_pixel.pixels[lane], strip_r.format) : '0;
    end
  end

  assign o_ram_write = advance;
  assign o_ram_address = {address_r, beat_r};
  assign o_ram_data = fill ? '0 : beat_data;

  // Close towards the read side
  assign o_close_valid = advance && strip_end;
  assign o_close_ctx = strip_r.ctx;
  assign o_close = '{
          ctx: strip_r.ctx,
          channel: strip_r.channel,
          strip: strip_r.strip,
          lines: strip_r.lines,
          width: strip_r.width,
          error: fill,
          blocks: strip_r.blocks,
          last_beats: strip_r.last_beats,
          last_segment: strip_r.last_segment,
          step: next_step_r
      };

  // A strip whose last beat is dropped completes at once. One whose last
  // beat is written completes when that beat leaves on the stream.
  assign o_complete_valid = beat_drop && i_pixel.strip_last;
  assign o_complete = '{ctx: i_pixel.ctx, index: i_pixel.strip, status: SEG_STOPPED};

`ifndef SYNTHESIS
  // Pixel port
  a_pixel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pixel_valid && !o_pixel_ready |=> i_pixel_valid && i_pixel == $past(
      i_pixel
  ));

  a_beat_in_walk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_keep |-> 32'(i_pixel.x) == 32'(block_r) * SEGMENT_PIXELS + 32'(beat_r) * LANES
      && i_pixel.segment_last == segment_end && i_pixel.strip_last == strip_end);

  // Buffer order
  a_open_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open |-> !open_r);

  a_close_into_idle_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close_valid |-> !i_read_active);

  a_address_in_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r |-> address_r <= strip_r.last_segment && index_r <= strip_r.last_segment);

  a_step_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r && strip_r.last_segment > 1 |-> step_r < strip_r.last_segment);

  a_no_fill_and_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill && beat_keep));

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pixel_ready);
`endif

endmodule
