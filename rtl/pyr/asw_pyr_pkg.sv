// Types shared by the pyramid builder's submodules
package asw_pyr_pkg;

  import asw_pkg::*;

  localparam int LEVEL_W = 2;
  localparam int STRIP_ROWS = 8;
  localparam int ROW_W = 13;
  localparam int COLUMN_W = 9;
  localparam int LUMA_W = 8;
  localparam int VSUM_W = 12;
  localparam int LANES_IN = TILE_DIM;

  // A strip column is fed as 19 input rows, two above and two below its 16
  localparam int FEEDS = 2 * STRIP_ROWS + 3;
  localparam int FEED_W = $clog2(FEEDS);
  localparam int TILE_ROWS_MAX = 4;

  // Read beats buffered between the memory port and the feeder
  localparam int BEAT_FIFO_DEPTH = 256;
  localparam int BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);

  // Finished output tiles waiting for the write port
  localparam int TILE_FIFO_DEPTH = 4;
  localparam int TILE_COUNT_W = $clog2(TILE_FIFO_DEPTH + 1);

  typedef logic [LANES_IN-1:0][LUMA_W-1:0] luma_row_t;
  typedef logic [LANES_IN-1:0][VSUM_W-1:0] vsum_row_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COLUMN_W-1:0] column_t;

  // One strip as the controller hands it to the datapath
  typedef struct packed {
    ctx_t                                 ctx;
    logic                                 colour;
    texel_format_e                        format;
    coord_t                               in_width;
    column_t                              in_columns;
    coord_t                               out_width;
    logic [3:0]                           out_rows;
    row_t                                 first_row;
    row_t                                 last_row;
    logic [1:0]                           top_extra;
    logic [1:0]                           tile_rows;
    logic [TILE_ROWS_MAX-1:0][ADDR_W-1:0] in_row_addr;
    addr_t                                out_row_addr;
  } strip_t;

  // Output tile of 8x8 luma with a byte strobe
  typedef struct packed {
    addr_t        addr;
    logic [63:0]  strobe;
    logic [511:0] data;
  } out_tile_t;

endpackage
