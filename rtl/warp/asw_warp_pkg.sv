// Warp pipeline internal widths and stage types
package asw_warp_pkg;

  import asw_pkg::*;

  // Strip-runs in flight at once, each with its own parameter slot
  localparam int NUM_SLOTS = 2;
  localparam int SLOT_W = 1;

  // Datapath widths
  localparam int DOT_W = 48;
  localparam int COEFF_W = 32;
  localparam int MANT_W = 24;
  localparam int AB_W = 24;
  localparam int RECIP_W = 25;
  localparam int POS_W = 24;
  localparam int VEC_W = 12;
  localparam int SHIFT_W = 17;
  localparam int FRAC_W = 8;
  localparam int CHANNEL_W = 10;
  localparam int CHANNELS = 4;
  localparam int WEIGHT_W = 9;

  // Walk
  localparam int ROWS_W = 7;
  localparam int BLOCK_COL_W = 6;
  localparam int ROW_IN_STRIP_W = 6;
  localparam int BEAT_W = 4;
  localparam int BEATS_PER_SEGMENT = SEGMENT_PIXELS / LANES;

  // Vector cache of four row groups (block row mod 4) with 16 lines each. A line
  // holds a 256-byte row segment of 64 blocks, banked by block column mod 4.
  localparam int BLOCK_W = 9;
  localparam int SEG_X_W = 3;
  localparam int GROUPS = 4;
  localparam int GROUP_W = 2;
  localparam int LINES = 16;
  localparam int LINE_W = 4;
  localparam int BANKS = 4;
  localparam int FILL_BEATS = 8;
  localparam int FILL_BEAT_W = 3;
  localparam int BANK_WORDS = LINES * FILL_BEATS;
  localparam int BANK_ADDR_W = LINE_W + FILL_BEAT_W;
  localparam int BANK_DATA_W = 64;
  localparam int WINDOW = 3;
  localparam int PENDING_W = 10;
  localparam int VEC_FIFO_DEPTH = 256;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic signed [DOT_W-1:0] dot_t;
  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [LINE_W-1:0] line_t;

  // Parameters of one strip-run, held while its beats are in flight
  typedef struct packed {
    ctx_t                   ctx;
    logic [SEG_INDEX_W-1:0] strip;
    coord_t                 width;
    coord_t                 height;
    block_t                 blocks_wide;
    block_t                 blocks_high;
    texel_format_e          format;
    logic                   zero_field;
    addr_t                  field_base;
    logic [31:0]            field_pitch;
    addr_t                  src_base;
    logic [31:0]            src_pitch;
  } slot_info_t;

  // Walk of one strip-run, from the start point to the end of the strip
  typedef struct packed {
    slot_t                     slot;
    coord_t                    top;
    logic [ROWS_W-1:0]         rows;
    logic [BLOCK_COL_W-1:0]    blocks;
    logic [BEAT_W:0]           last_beats;
    logic [LANES-1:0]          last_lanes;
    logic [BLOCK_COL_W-1:0]    block;
    logic [ROW_IN_STRIP_W-1:0] row;
    logic [SEG_INDEX_W-1:0]    segment;
  } run_t;

  // Position and marks of a beat of four pixels
  typedef struct packed {
    slot_t            slot;
    coord_t           x;
    coord_t           y;
    logic [LANES-1:0] lane_valid;
    logic             segment_last;
    logic             strip_last;
  } beat_meta_t;

  // Clamped block corners of one lane
  typedef struct packed {
    block_t     col;
    logic       col_step;
    block_t     row;
    logic       row_step;
    logic [1:0] col_offset;
    logic [1:0] row_offset;
  } lane_blocks_t;

  // Beat after the vector prep stages
  typedef struct packed {
    beat_meta_t                  meta;
    logic [LANES-1:0][POS_W-1:0] px;
    logic [LANES-1:0][POS_W-1:0] py;
    logic                        zero;
    logic                        fits;
    block_t                      col_min;
    block_t                      col_max;
    block_t                      row_min;
    block_t                      row_max;
    lane_blocks_t [LANES-1:0]    blocks;
  } vec_beat_t;

  // Window positions of the four corners of a lane, 0 to 2
  typedef struct packed {
    logic [1:0] col0;
    logic [1:0] col1;
    logic [1:0] row0;
    logic [1:0] row1;
  } corners_t;

  // One lookup pass from the tag stage to the data stage
  typedef struct packed {
    beat_meta_t                         meta;
    logic [LANES-1:0][POS_W-1:0]        px;
    logic [LANES-1:0][POS_W-1:0]        py;
    logic                               zero;
    logic [LANES-1:0]                   lanes;
    logic                               last;
    block_t                             window_col;
    logic [GROUP_W-1:0]                 window_row;
    logic [GROUPS-1:0][1:0]             line_used;
    logic [GROUPS-1:0][1:0][LINE_W-1:0] line;
    corners_t [LANES-1:0]               corners;
  } vec_pass_t;

  // Payload that travels through the tile cache
  typedef struct packed {
    beat_meta_t                   meta;
    logic [LANES-1:0][FRAC_W-1:0] ax;
    logic [LANES-1:0][FRAC_W-1:0] ay;
  } tc_user_t;

  // Beat waiting for the pixel port
  typedef struct packed {
    beat_meta_t             meta;
    logic [LANES-1:0][31:0] pixels;
  } out_beat_t;

  // Interpolation weights w00, w10, w01, w11 for fractions (fx, fy) in sixteenths
  typedef logic [3:0][WEIGHT_W-1:0] weights_t;
  typedef weights_t [255:0] weight_table_t;

  function automatic weight_table_t make_weight_table();
    weight_table_t table_value;
    for (int fy = 0; fy < 16; fy++) begin
      for (int fx = 0; fx < 16; fx++) begin
        table_value[fy*16+fx][0] = WEIGHT_W'((16 - fx) * (16 - fy));
        table_value[fy*16+fx][1] = WEIGHT_W'(fx * (16 - fy));
        table_value[fy*16+fx][2] = WEIGHT_W'((16 - fx) * fy);
        table_value[fy*16+fx][3] = WEIGHT_W'(fx * fy);
      end
    end
    return table_value;
  endfunction

  localparam weight_table_t WEIGHT_TABLE = make_weight_table();

endpackage
