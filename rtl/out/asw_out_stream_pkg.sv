// Stream path types and reorder buffer sizes
package asw_out_stream_pkg;

  import asw_pkg::*;
  import asw_seg_pkg::*;

  // Reorder buffer: 16 rows of 34 segments, 16 beats of four pixels each
  localparam int STREAM_CHANNELS = 4;
  localparam int CHANNEL_W = 2;
  localparam int MAX_LINES = 16;
  localparam int LINES_W = 5;
  localparam int MAX_BLOCKS = (MAX_FRAME + SEGMENT_PIXELS - 1) / SEGMENT_PIXELS;
  localparam int BLOCK_W = $clog2(MAX_BLOCKS + 1);
  localparam int NUM_SEGMENTS = MAX_LINES * MAX_BLOCKS;
  localparam int SEGMENT_W = $clog2(NUM_SEGMENTS);
  localparam int SEGMENT_BEATS = SEGMENT_PIXELS / LANES;
  localparam int BEAT_W = $clog2(SEGMENT_BEATS);
  localparam int BEAT_COUNT_W = BEAT_W + 1;
  localparam int BUFFER_WORDS = NUM_SEGMENTS * SEGMENT_BEATS;
  localparam int WORD_W = SEGMENT_W + BEAT_W;
  localparam int STREAM_DATA_W = LANES * 32;
  localparam int MAX_GRANTS = 15;
  localparam int GRANT_W = 4;

  typedef logic [CHANNEL_W-1:0] channel_t;
  typedef logic [LINES_W-1:0] lines_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [SEGMENT_W-1:0] segment_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [STREAM_DATA_W-1:0] stream_data_t;

  // Stream strip as started by the scheduler
  typedef struct packed {
    ctx_t          ctx;
    seg_index_t    strip;
    channel_t      channel;
    coord_t        width;
    texel_format_e format;
    lines_t        lines;
    block_t        blocks;
    beat_count_t   last_beats;
    segment_t      last_segment;
  } stream_strip_t;

  // Strip complete in the buffer, handed from the write side to the read side
  typedef struct packed {
    ctx_t        ctx;
    channel_t    channel;
    seg_index_t  strip;
    lines_t      lines;
    coord_t      width;
    logic        error;
    block_t      blocks;
    beat_count_t last_beats;
    segment_t    last_segment;
    segment_t    step;
  } stream_read_t;

  // Next address of an in-place sequence: t·S mod (N - 1), with segment N - 1 kept at N - 1
  function automatic segment_t next_address(segment_t address, segment_t step,
                                            segment_t last_segment, logic next_is_last);
    logic [SEGMENT_W:0] sum;
    sum = {1'b0, address} + {1'b0, step};
    if (next_is_last) return last_segment;
    if (sum >= {1'b0, last_segment}) return SEGMENT_W'(sum - {1'b0, last_segment});
    return SEGMENT_W'(sum);
  endfunction

  // RGB10A2 to RGBA8 as carried on the stream
  function automatic logic [31:0] stream_pixel(logic [31:0] pixel, texel_format_e format);
    logic [31:0] result;
    logic [10:0] rounded;
    if (format == FMT_RGBA8) return pixel;
    for (int channel = 0; channel < 3; channel++) begin
      rounded = ({1'b0, pixel[channel*10+:10]} + 11'd2) >> 2;
      result[channel*8+:8] = (rounded > 11'd255) ? 8'd255 : rounded[7:0];
    end
    result[31:24] = 8'(pixel[31:30]) * 8'd85;
    return result;
  endfunction

endpackage
