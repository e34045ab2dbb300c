// Vector scatter types and ring geometry
package asw_scat_pkg;

  import asw_pkg::*;

  // Destination ring
  localparam int REACH = 16;
  localparam int RING_ROWS = 2 * REACH + 2;
  localparam int RING_COLS = 270;
  localparam int RING_ROW_W = $clog2(RING_ROWS);

  // Four entries a RAM word, so a scrub clears a ring row in 68 cycles
  localparam int RING_LANES = 4;
  localparam int RING_LANE_W = $clog2(RING_LANES);
  localparam int RING_ROW_WORDS = (RING_COLS + RING_LANES - 1) / RING_LANES;
  localparam int RING_WORDS = RING_ROWS * RING_ROW_WORDS;
  localparam int RING_ADDR_W = $clog2(RING_WORDS);

  // Job tags; an entry whose tag is not the running job's reads as empty
  localparam int JOB_TAG_W = 2;
  localparam int NUM_JOB_TAGS = 2 ** JOB_TAG_W;

  // Field sizes in blocks
  localparam int BLOCK_W = 9;
  localparam int ROW_W = BLOCK_W + 1;

  // Vector arithmetic
  localparam int VEC_W = 12;
  localparam int PHASE_W = 10;
  localparam int PRODUCT_W = VEC_W + PHASE_W;
  localparam int SCALED_W = 13;
  localparam int METRIC_W = 13;
  localparam int OFFSET_W = 6;
  localparam int DEPTH_W = 16;

  // Parallax in 1/16 pixel, held at 4095 before the sum with the motion
  localparam int PARALLAX_W = 13;
  localparam logic signed [PARALLAX_W-1:0] PARALLAX_MAX = PARALLAX_W'(4095);

  // Source buffer: two slots of one source row each
  localparam int NUM_SLOTS = 2;
  localparam int VEC_BEAT_W = 6;
  localparam int DEPTH_BEAT_W = 5;
  localparam int BURST_W = 3;
  localparam int VEC_WORDS = 8;

  // Completion records, one per segment
  localparam int NUM_RECORDS = 4;
  localparam int RECORD_W = $clog2(NUM_RECORDS);

  // Destination word flags
  localparam logic [7:0] FLAG_SPLAT = 8'h00;
  localparam logic [7:0] FLAG_FILLED = 8'h40;
  localparam logic [7:0] FLAG_EMPTY = 8'h80;

  typedef logic [RING_ADDR_W-1:0] ring_addr_t;
  typedef logic [RING_LANE_W-1:0] ring_lane_t;
  typedef logic [RING_ROW_W-1:0] ring_row_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [JOB_TAG_W-1:0] job_tag_t;
  typedef logic signed [PARALLAX_W-1:0] parallax_t;

  // One ring entry; the metric is kept so that no compare needs an adder
  typedef struct packed {
    logic                       valid;
    job_tag_t                   tag;
    logic [DEPTH_W-1:0]         depth;
    logic [METRIC_W-1:0]        metric;
    logic signed [SCALED_W-1:0] sx;
    logic signed [SCALED_W-1:0] sy;
  } entry_t;

  typedef entry_t [RING_LANES-1:0] ring_word_t;

  // Entry of a destination row after its row fill. The key is the depth, or
  // the motion without depth, of the splat that the entry holds or copies.
  typedef struct packed {
    logic               present;
    logic               filled;
    logic [DEPTH_W-1:0] key;
    logic [VEC_W-1:0]   sy;
    logic [VEC_W-1:0]   sx;
  } row_entry_t;

  // Row buffer word: the row before the one emitted, then the emitted row
  typedef struct packed {
    row_entry_t emitted;
    row_entry_t above;
  } row_pair_t;

  // Source block as read from the row buffer
  typedef struct packed {
    logic signed [VEC_W-1:0] vx;
    logic signed [VEC_W-1:0] vy;
    logic [DEPTH_W-1:0]      depth;
    block_t                  bx;
  } block_in_t;

  // Job fields held for the whole job, with the context of its first segment
  typedef struct packed {
    ctx_t         ctx;
    scatter_job_t desc;
  } scat_job_t;

  // Write burst queued for the sender
  typedef struct packed {
    ctx_t                          ctx;
    addr_t                         addr;
    logic [asw_axi_pkg::LEN_W-1:0] len;
    record_t                       record;
  } burst_t;

  // Bursts start on 256-byte boundaries, so the next one is an increment of bits 39:8
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t next_burst(addr_t addr);
    /* verilator lint_on UNUSEDSIGNAL */
    return {addr[ADDR_W-1:8] + 1'b1, 8'h00};
  endfunction

  function automatic ring_addr_t ring_base(ring_row_t row);
    return ring_addr_t'(row) * ring_addr_t'(RING_ROW_WORDS);
  endfunction

  // Index of the leading one, 0 for a zero value
  function automatic logic [5:0] leading_one(logic [35:0] value);
    logic [5:0] index;
    index = '0;
    for (int b = 0; b < 36; b++) begin
      if (value[b]) index = 6'(b);
    end
    return index;
  endfunction

  // Product shifted right by shift - 1, so that bit 0 is the rounding bit
  function automatic logic [25:0] round_shift(logic [31:0] product, logic [6:0] shift);
    logic [6:0] amount;
    amount = shift - 1'b1;
    if (amount >= 7'd32) return '0;
    return 26'(product >> amount);
  endfunction

  // Key of the fill compares: the depth, or the motion without depth
  function automatic logic [DEPTH_W-1:0] entry_key(logic [DEPTH_W-1:0] depth,
                                                   logic [METRIC_W-1:0] metric, logic depth_enable);
    return depth_enable ? depth : DEPTH_W'(metric);
  endfunction

  // Replacement rule of a splat against the entry it lands on
  function automatic logic splat_wins(logic [DEPTH_W-1:0] depth, logic [METRIC_W-1:0] metric,
                                      logic resident_valid, logic [DEPTH_W-1:0] resident_depth,
                                      logic [METRIC_W-1:0] resident_metric, logic depth_enable);
    logic nearer;
    logic same_depth;
    logic faster;
    nearer = depth < resident_depth;
    same_depth = depth == resident_depth;
    faster = metric > resident_metric;
    if (!resident_valid) return 1'b1;
    if (!depth_enable) return faster;
    return nearer || (same_depth && faster);
  endfunction

endpackage
