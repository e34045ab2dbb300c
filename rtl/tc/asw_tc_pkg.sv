// Tile cache organisation, line identifiers and stage payloads
package asw_tc_pkg;

  import asw_pkg::*;
  import asw_axi_pkg::*;

  // Organisation
  localparam int NUM_CLASSES = 16;
  localparam int NUM_WAYS = 16;
  localparam int NUM_BANKS = 16;
  localparam int HALF_ROWS = 4;
  localparam int BANK_WORDS = 2 * NUM_WAYS;
  localparam int ROW_W = TILE_DIM * $bits(texel_t);
  localparam int NUM_TEXELS = LANES * QUAD_TEXELS;
  localparam int NUM_Y = 2 * LANES;

  // Half-tile (tx, 2ty+h) sits in bank (tx + 3(2ty+h)) mod 16 and tile class is (tx + 6ty) mod 16,
  // so a bottom half sits BOTTOM_SKEW banks after its class.
  localparam int CLASS_Y_FACTOR = 6;
  localparam int BOTTOM_SKEW = 3;

  // Limits
  localparam int MAX_FILLS = 32;
  localparam int FIFO_DEPTH = 256;
  localparam int PENDING_W = 10;
  localparam int FILL_COUNT_W = $clog2(MAX_FILLS + 1);
  localparam int FILL_BEATS = TILE_BYTES / BEAT_BYTES;

  // Widths
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int WAY_W = $clog2(NUM_WAYS);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int ROW_SEL_W = $clog2(HALF_ROWS);
  localparam int COLUMN_W = $clog2(TILE_DIM);
  localparam int TILE_ADDR_W = ADDR_W - $clog2(TILE_BYTES);
  localparam int TILE_COORD_W = COORD_W - $clog2(TILE_DIM);
  localparam int PITCH_TILES_W = 32 - $clog2(TILE_BYTES);

  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [ROW_SEL_W-1:0] row_sel_t;
  typedef logic [COLUMN_W-1:0] column_t;
  typedef logic [TILE_ADDR_W-1:0] tile_addr_t;
  typedef logic [TILE_COORD_W-1:0] tile_coord_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [ROW_W-1:0] texel_row_t;

  typedef struct packed {
    class_t way_class;
    way_t   way;
  } line_t;

  // Where a texel sits inside its line
  typedef struct packed {
    class_t   tile_class;
    logic     half;
    row_sel_t row;
    column_t  column;
  } texel_loc_t;

  // Word of a bank that one texel lane takes in the gather
  typedef struct packed {
    logic     hit;
    row_sel_t row;
    column_t  column;
  } texel_pick_t;

  typedef texel_pick_t [NUM_TEXELS-1:0] lane_picks_t;

  // One tag pass of a request, as queued for the data stage
  typedef struct packed {
    logic [TC_USER_W-1:0]        user;
    texel_loc_t [NUM_TEXELS-1:0] texels;
    logic [NUM_TEXELS-1:0]       served;
    logic [NUM_CLASSES-1:0]      used;
    way_t [NUM_CLASSES-1:0]      ways;
    logic                        last;
  } tc_pass_t;

  // One tag pass before lookup: one tile address for every class it uses
  typedef struct packed {
    ctx_t                         ctx;
    tile_addr_t [NUM_CLASSES-1:0] class_addr;
    logic [TC_USER_W-1:0]         user;
    texel_loc_t [NUM_TEXELS-1:0]  texels;
    logic [NUM_TEXELS-1:0]        served;
    logic [NUM_CLASSES-1:0]       used;
    logic                         last;
  } tc_lookup_t;

  // Fill beat on its way to a bank row
  typedef struct packed {
    line_t      line;
    bank_t      bank;
    row_sel_t   row;
    bank_addr_t address;
    texel_row_t data;
    logic       last;
    logic       failed;
  } tc_fill_beat_t;

  function automatic bank_t bank_of(class_t tile_class, logic half);
    return half ? tile_class + bank_t'(BOTTOM_SKEW) : tile_class;
  endfunction

  function automatic way_t onehot_index(logic [NUM_WAYS-1:0] onehot);
    way_t index = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (onehot[w]) index |= way_t'(w);
    end
    return index;
  endfunction

endpackage
