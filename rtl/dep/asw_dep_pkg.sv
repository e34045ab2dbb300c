// Types shared by the depth unit's submodules
package asw_dep_pkg;

  import asw_pkg::*;

  // Blocks of a row and block rows of a frame, 270 at most
  localparam int BLOCKS_W = 9;
  typedef logic [BLOCKS_W-1:0] blocks_t;

  // Reads in flight, enough for one beat a clock at 200 cycles of latency
  localparam int READS_MAX = 28;
  localparam int READS_W = $clog2(READS_MAX + 1);

  // Sample lanes of one beat: sixteen D16 or eight D32F samples
  localparam int LANES_D16 = 16;
  localparam int LANES_D32F = 8;
  localparam int KEY_W = 32;
  typedef logic [KEY_W-1:0] key_t;

  // Depth as a fraction of full scale in units of 2^-24, full scale included
  localparam int FRACTION_W = 25;
  typedef logic [FRACTION_W-1:0] fraction_t;

  // Row code buffer: two row slots of 32 words, 16 codes a word
  localparam int CODES_PER_WORD = 16;
  localparam int SLOT_WORDS = 32;
  localparam int WORD_INDEX_W = $clog2(SLOT_WORDS);
  localparam int CODE_RAM_WORDS = 2 * SLOT_WORDS;
  localparam int ROW_BURSTS_W = 2;
  typedef logic [WORD_INDEX_W-1:0] word_index_t;

  // IEEE single-precision constants
  localparam logic [31:0] FLOAT_ONE = 32'h3F80_0000;
  localparam logic [7:0] FLOAT_EXP_SPECIAL = 8'hFF;

  // Per-job constants, worked out once at the first start of a job
  typedef struct packed {
    depth_format_e format;
    logic          reversed;
    blocks_t       blocks;
    blocks_t       rows;
    blocks_t       bursts;
    logic          last_burst_short;
    logic [2:0]    last_columns;
    logic [2:0]    last_rows;
    word_index_t   words;
    logic [31:0]   proj_b;
    logic          proj_negative;
    logic [15:0]   a_mantissa;
    logic [5:0]    a_exponent;
    logic          a_zero;
  } dep_job_t;

  // One block row as the control hands it to the datapath
  typedef struct packed {
    ctx_t    ctx;
    blocks_t row;
    logic    slot;
    addr_t   src_addr;
    addr_t   dst_addr;
  } dep_row_t;

  // Nearest sample of one tile, on its way to the conversion
  typedef struct packed {
    logic slot;
    logic last;
  } block_tag_t;

endpackage
