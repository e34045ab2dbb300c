// Gradient unit sizes and the records passed between its stages
package asw_grad_pkg;

  import asw_pkg::*;
  import asw_flow_pkg::*;

  // Level geometry at the largest level (1080 pixels wide)
  localparam int MAX_LEVEL_WIDTH = 1080;
  localparam int MAX_TILE_COLS = (MAX_LEVEL_WIDTH + TILE_DIM - 1) / TILE_DIM;
  localparam int MAX_PAIRS = (MAX_TILE_COLS + 1) / 2;
  localparam int TILE_ROW_W = 8;
  localparam int PAIR_W = 7;
  localparam int COORD_S_W = 13;

  // I line buffer: three tile rows, each bank holds the tiles of one x parity as half tiles
  localparam int I_SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int SLOT_WORDS = 2 * MAX_PAIRS;
  localparam int I_WORDS = I_SLOTS * SLOT_WORDS;
  localparam int I_WORD_W = $clog2(I_WORDS);
  localparam int ROW_BURSTS = (MAX_LEVEL_WIDTH + 31) / 32;
  localparam int BURST_W = 6;
  localparam int I_USERS_W = 8;

  // J cache: 256 lines of two horizontally adjacent tiles, in four classes of 8 sets x 8 ways
  localparam int J_CLASSES = 4;
  localparam int J_SETS = 8;
  localparam int J_WAYS = 8;
  localparam int J_LINES = J_CLASSES * J_SETS * J_WAYS;
  localparam int J_LINE_W = 8;
  localparam int J_SET_W = 3;
  localparam int J_WAY_W = 3;
  localparam int J_WORDS = 2 * J_LINES;
  localparam int J_WORD_W = J_LINE_W + 1;
  localparam int J_PENDING_W = 7;
  localparam int J_FILL_BEATS = 4;

  // Half tile: four rows of eight pixels, one read beat and one RAM word
  localparam int HALF_W = 256;
  localparam int BANKS = 2;

  // Window sizes: 7x7 of I around the 5x5 window, 6x6 of J for the bilinear taps
  localparam int WINDOW = 5;
  localparam int I_SPAN = WINDOW + 2;
  localparam int J_SPAN = WINDOW + 1;
  localparam int READS = 3;
  localparam int FRAC_W = 5;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [J_LINE_W-1:0] line_t;
  typedef logic [LUMA_W-1:0] luma_t;
  typedef logic [TILE_ROW_W-1:0] tile_row_t;
  typedef logic [PAIR_W-1:0] pair_t;

  // Where a window row or column comes from: read number and row in the half, or index in 16 pixels
  typedef logic [3:0] pick_t;

  // One half-tile read a bank: word address and enable
  typedef struct packed {
    logic                enable;
    logic [I_WORD_W-1:0] word;
  } i_read_t;

  typedef struct packed {
    logic enable;
    logic y_high;
    logic half;
  } j_read_t;

  // A block on its way from the front to the data stage
  typedef struct packed {
    ctx_t                           ctx;
    logic [GRAD_USER_W-1:0]         user;
    logic [FRAC_W-1:0]              fx;
    logic [FRAC_W-1:0]              fy;
    slot_t                          slot_low;
    slot_t                          slot_high;
    i_read_t [READS-1:0][BANKS-1:0] i_reads;
    pick_t [I_SPAN-1:0]             i_rows;
    pick_t [I_SPAN-1:0]             i_cols;
    j_read_t [READS-1:0]            j_reads;
    logic [BANKS-1:0]               j_bank_enable;
    logic [BANKS-1:0]               j_bank_x_high;
    pick_t [J_SPAN-1:0]             j_rows;
    pick_t [J_SPAN-1:0]             j_cols;
    logic [1:0][1:0]                j_need;
    line_t [1:0][1:0]               j_lines;
  } block_t;

  // Entry into the J tag stage: a block or a surface change
  typedef struct packed {
    logic       surface;
    logic       invalidate;
    ctx_t       surface_ctx;
    addr_t      j_base;
    logic [7:0] pitch_high;
    pair_t      pair_low;
    tile_row_t  tile_row_low;
    block_t     block;
  } j_entry_t;

  // Gathered window
  typedef struct packed {
    luma_t [I_SPAN-1:0][I_SPAN-1:0] i_pixels;
    luma_t [J_SPAN-1:0][J_SPAN-1:0] j_pixels;
    logic [FRAC_W-1:0]              fx;
    logic [FRAC_W-1:0]              fy;
    ctx_t                           ctx;
    logic [GRAD_USER_W-1:0]         user;
  } pixel_window_t;

  typedef struct packed {
    grad_result_t result;
    ctx_t         ctx;
  } result_entry_t;

  // Tile row t lives in slot t mod 3, so two neighbouring tile rows never share a slot
  function automatic slot_t slot_of(tile_row_t tile_row);
    logic [3:0] digits;
    digits = 4'(tile_row[1:0]) + 4'(tile_row[3:2]) + 4'(tile_row[5:4]) + 4'(tile_row[7:6]);
    case (digits)
      4'd0, 4'd3, 4'd6, 4'd9, 4'd12: return 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Entry of a view padded to every index value, where entries past the end repeat the last
  function automatic int view_entry(int index, int count);
    return index < count ? index : count - 1;
  endfunction

  function automatic logic [I_WORD_W-1:0] slot_base(slot_t slot);
    return I_WORD_W'(slot) * I_WORD_W'(SLOT_WORDS);
  endfunction

endpackage
