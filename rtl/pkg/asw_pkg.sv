// Anandpur-ASW shared widths, formats, descriptors and register map
package asw_pkg;

  // Block-wide sizes
  localparam int NUM_CTX = 8;
  localparam int CTX_W = 3;
  localparam int ADDR_W = 40;
  localparam int TIME_W = 64;
  localparam int COORD_W = 12;
  localparam int MAX_FRAME = 2160;
  localparam int MIN_FRAME = 8;
  localparam int NUM_WINDOWS = 4;
  localparam int LANES = 4;
  localparam int SEGMENT_PIXELS = 64;
  localparam int TILE_DIM = 8;
  localparam int TILE_BYTES = 256;
  localparam int LUMA_TILE_BYTES = 64;
  localparam int DESC_BYTES = 128;
  localparam int DESC_WORDS = 32;
  localparam int RING_LOG2_MIN = 1;
  localparam int RING_LOG2_MAX = 12;
  localparam int RING_INDEX_W = 12;
  localparam int SEG_INDEX_W = 16;
  localparam int BYTE_COUNT_W = 32;

  // Variants
  localparam int VARIANT_FLOW = 0;
  localparam int VARIANT_MV = 1;

  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [COORD_W-1:0] coord_t;

  // Units that run segments
  localparam int NUM_UNITS = 5;
  localparam int UNIT_W = 3;
  typedef enum logic [UNIT_W-1:0] {
    UNIT_PYR  = 3'd0,
    UNIT_FLOW = 3'd1,
    UNIT_SCAT = 3'd2,
    UNIT_WARP = 3'd3,
    UNIT_DEP  = 3'd4
  } unit_e;

  typedef enum logic [3:0] {
    JOB_PYR  = 4'd1,
    JOB_FLOW = 4'd2,
    JOB_SCAT = 4'd3,
    JOB_WARP = 4'd4,
    JOB_DEP  = 4'd5
  } job_type_e;

  typedef enum logic {
    FMT_RGBA8   = 1'b0,
    FMT_RGB10A2 = 1'b1
  } texel_format_e;

  typedef enum logic {
    DEPTH_D16  = 1'b0,
    DEPTH_D32F = 1'b1
  } depth_format_e;

  // Block depth code: unsigned float of millimetres, all ones for the far value
  localparam int DEPTH_CODE_W = 16;
  localparam int DEPTH_EXP_W = 5;
  localparam int DEPTH_MANT_W = 11;
  localparam logic [DEPTH_CODE_W-1:0] DEPTH_CODE_FAR = '1;
  typedef logic [DEPTH_CODE_W-1:0] depth_code_t;

  // Context state as seen in CTX_STATUS
  typedef enum logic [1:0] {
    CTX_IDLE     = 2'd0,
    CTX_RUN      = 2'd1,
    CTX_STOPPING = 2'd2,
    CTX_STOPPED  = 2'd3
  } ctx_state_e;

  typedef enum logic [3:0] {
    FAULT_NONE       = 4'd0,
    FAULT_WINDOW_RD  = 4'd1,
    FAULT_WINDOW_WR  = 4'd2,
    FAULT_RESP_RD    = 4'd3,
    FAULT_RESP_WR    = 4'd4,
    FAULT_DESC_TYPE  = 4'd5,
    FAULT_DESC_ALIGN = 4'd6,
    FAULT_DESC_SIZE  = 4'd7
  } fault_cause_e;

  // Per-context event bits (CTX_EVENT, CTX_EVENT_EN)
  localparam int EVENT_FENCE = 0;
  localparam int EVENT_FAULT = 1;
  localparam int EVENT_STOPPED = 2;
  localparam int EVENT_MISS = 3;
  localparam int EVENT_W = 4;

  // Global interrupt bits above the eight context bits
  localparam int IRQ_STREAM_WATCHDOG = 8;
  localparam int IRQ_AXI_PROTOCOL = 9;
  localparam int IRQ_W = 10;

  // Homography fixed point: h00 h01 h10 h11 h22, h02 h12, h20 h21
  localparam int H_LINEAR_FRAC = 28;
  localparam int H_SHIFT_FRAC = 16;
  localparam int H_PERSPECTIVE_FRAC = 40;
  localparam int H_COEFFS = 9;
  typedef logic signed [31:0] h_coeff_t;

  typedef struct packed {
    addr_t base;
    addr_t limit;
    logic  read_enable;
    logic  write_enable;
  } window_t;

  // Shadowed per-context configuration (active copy)
  typedef struct packed {
    logic                      deadline_class;
    logic                      bucket_enable;
    logic [7:0]                weight;
    logic [5:0]                read_quota;
    logic [4:0]                write_quota;
    logic [15:0]               bucket_rate;
    logic [23:0]               bucket_depth;
    addr_t                     save_base;
    window_t [NUM_WINDOWS-1:0] windows;
    h_coeff_t [H_COEFFS-1:0]   homography;
    logic [15:0]               flow_threshold;
  } ctx_cfg_t;

  // Descriptor as fetched: word 0 at index 0, little-endian in memory
  typedef logic [DESC_WORDS-1:0][31:0] desc_t;

  // Common descriptor header
  typedef struct packed {
    job_type_e   job_type;
    logic        wait_enable;
    logic        signal_enable;
    logic        irq_enable;
    logic [31:0] wait_value;
    time_t       deadline;
    logic [31:0] strip_interval;
  } job_header_t;

  typedef struct packed {
    coord_t        width;
    coord_t        height;
    texel_format_e format;
    logic          zero_field;
    logic          to_stream;
    logic [1:0]    channel;
    logic [6:0]    strip_rows;
    addr_t         src_base;
    logic [31:0]   src_pitch;
    addr_t         field_base;
    logic [31:0]   field_pitch;
    addr_t         out_base;
    logic [31:0]   out_pitch;
  } warp_job_t;

  typedef struct packed {
    logic [8:0]         blocks_wide;
    logic [8:0]         blocks_high;
    logic signed [9:0]  phase;
    logic               depth_enable;
    logic               parallax_enable;
    logic               motion_enable;
    addr_t              src_base;
    logic [31:0]        src_pitch;
    addr_t              depth_base;
    logic [31:0]        depth_pitch;
    addr_t              dst_base;
    logic [31:0]        dst_pitch;
    logic signed [15:0] tx;
    logic signed [15:0] ty;
    logic signed [15:0] tz;
    logic [15:0]        focal;
    logic [15:0]        cx;
    logic [15:0]        cy;
  } scatter_job_t;

  typedef struct packed {
    coord_t        width;
    coord_t        height;
    depth_format_e format;
    logic          reversed;
    addr_t         src_base;
    logic [31:0]   src_pitch;
    addr_t         dst_base;
    logic [31:0]   dst_pitch;
    logic [31:0]   proj_a;
    logic [31:0]   proj_b;
    logic          proj_negative;
  } depth_job_t;

  typedef struct packed {
    coord_t        width;
    coord_t        height;
    texel_format_e format;
    logic [1:0]    last_level;
    addr_t         src_base;
    logic [31:0]   src_pitch;
    addr_t         pyramid_base;
  } pyramid_job_t;

  typedef struct packed {
    coord_t      width;
    coord_t      height;
    logic [1:0]  top_level;
    addr_t       new_pyramid_base;
    addr_t       old_pyramid_base;
    addr_t       scratch_base;
    addr_t       field_base;
    logic [31:0] field_pitch;
  } flow_job_t;

  // Descriptor word indices
  localparam int DW_CONTROL = 0;
  localparam int DW_WAIT = 1;
  localparam int DW_DEADLINE_LO = 2;
  localparam int DW_DEADLINE_HI = 3;
  localparam int DW_INTERVAL = 4;
  localparam int DW_SIZE = 8;
  localparam int DW_MODE = 9;
  localparam int DW_SURFACE = 10;

  // Register map: global block
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CONFIG = 16'h0004;
  localparam logic [15:0] REG_CONTROL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_BE_CAP = 16'h0018;
  localparam logic [15:0] REG_DRR_QUANTUM = 16'h001C;
  localparam logic [15:0] REG_STREAM_WATCHDOG = 16'h0020;
  localparam logic [15:0] REG_FLOW_QUANTUM = 16'h0024;
  localparam logic [31:0] ID_VALUE = 32'h4153_0100;

  // Register map: context blocks at CTX_BLOCK * (ctx + 1)
  localparam logic [15:0] CTX_BLOCK = 16'h0100;
  localparam logic [7:0] CTX_RING_BASE_LO = 8'h00;
  localparam logic [7:0] CTX_RING_BASE_HI = 8'h04;
  localparam logic [7:0] CTX_RING_SIZE = 8'h08;
  localparam logic [7:0] CTX_RING_HEAD = 8'h0C;
  localparam logic [7:0] CTX_RING_TAIL = 8'h10;
  localparam logic [7:0] CTX_CONTROL = 8'h14;
  localparam logic [7:0] CTX_STATUS = 8'h18;
  localparam logic [7:0] CTX_EVENT = 8'h1C;
  localparam logic [7:0] CTX_EVENT_ENABLE = 8'h20;
  localparam logic [7:0] CTX_FENCE = 8'h24;
  localparam logic [7:0] CTX_FENCE_ADDR_LO = 8'h28;
  localparam logic [7:0] CTX_FENCE_ADDR_HI = 8'h2C;
  localparam logic [7:0] CTX_FAULT_CAUSE = 8'h30;
  localparam logic [7:0] CTX_FAULT_ADDR_LO = 8'h34;
  localparam logic [7:0] CTX_FAULT_ADDR_HI = 8'h38;
  localparam logic [7:0] CTX_MISS_COUNT = 8'h3C;
  localparam logic [7:0] CTX_CLASS = 8'h40;
  localparam logic [7:0] CTX_WEIGHT = 8'h44;
  localparam logic [7:0] CTX_QUOTA = 8'h48;
  localparam logic [7:0] CTX_BUCKET_RATE = 8'h4C;
  localparam logic [7:0] CTX_BUCKET_DEPTH = 8'h50;
  localparam logic [7:0] CTX_SAVE_BASE_LO = 8'h54;
  localparam logic [7:0] CTX_SAVE_BASE_HI = 8'h58;
  localparam logic [7:0] CTX_FLOW_THRESHOLD = 8'h5C;
  localparam logic [7:0] CTX_WINDOW = 8'h60;
  localparam logic [7:0] CTX_WINDOW_STRIDE = 8'h10;
  localparam logic [7:0] CTX_HOMOGRAPHY = 8'hA0;
  localparam logic [7:0] CTX_PARALLAX_SATURATED = 8'hC4;
  localparam logic [7:0] CTX_PARALLAX_NEAR = 8'hC8;

  // CTX_CONTROL bits
  localparam int CONTROL_ENABLE = 0;
  localparam int CONTROL_ABORT = 1;
  localparam int CONTROL_RESET = 2;
  localparam int CONTROL_COMMIT = 3;

  // Tile cache request: one bilinear quad per lane
  localparam int TC_USER_W = 128;
  localparam int QUAD_TEXELS = 4;
  typedef logic [31:0] texel_t;

  typedef struct packed {
    coord_t x0;
    coord_t y0;
    coord_t x1;
    coord_t y1;
  } texel_quad_t;

  typedef struct packed {
    ctx_t                    ctx;
    addr_t                   src_base;
    logic [31:0]             src_pitch;
    texel_quad_t [LANES-1:0] quads;
  } tc_req_t;

  // Lane l holds (x0,y0) (x1,y0) (x0,y1) (x1,y1) at 4l+0 to 4l+3
  typedef texel_t [LANES*QUAD_TEXELS-1:0] tc_texels_t;

  // Warp output, four horizontally adjacent pixels
  typedef struct packed {
    ctx_t                   ctx;
    logic [SEG_INDEX_W-1:0] strip;
    coord_t                 x;
    coord_t                 y;
    logic [LANES-1:0]       lane_valid;
    logic [LANES-1:0][31:0] pixels;
    logic                   segment_last;
    logic                   strip_last;
  } pixel_beat_t;

  // Sum of two 32-bit counts and a carry in, the upper half formed for both
  // carries of the lower one. Counters and differences of counters that
  // synthesis built as one 32-bit carry chain, too long for the period, take
  // their sums through it.
  localparam int COUNT_SUM_W = 32;
  localparam int COUNT_SUM_LOW_W = COUNT_SUM_W / 2;
  localparam int COUNT_SUM_HIGH_W = COUNT_SUM_W - COUNT_SUM_LOW_W;

  function automatic logic [COUNT_SUM_W-1:0] select_count_sum(
      logic [COUNT_SUM_W-1:0] left, logic [COUNT_SUM_W-1:0] right, logic carry_in);
    logic [COUNT_SUM_LOW_W:0] low;
    logic [COUNT_SUM_HIGH_W-1:0] high;
    logic [COUNT_SUM_HIGH_W-1:0] high_carry;
    low = {1'b0, left[COUNT_SUM_LOW_W-1:0]} + {1'b0, right[COUNT_SUM_LOW_W-1:0]} +
        (COUNT_SUM_LOW_W + 1)'(carry_in);
    high = left[COUNT_SUM_W-1:COUNT_SUM_LOW_W] + right[COUNT_SUM_W-1:COUNT_SUM_LOW_W];
    high_carry = left[COUNT_SUM_W-1:COUNT_SUM_LOW_W] + right[COUNT_SUM_W-1:COUNT_SUM_LOW_W] +
        COUNT_SUM_HIGH_W'(1);
    return {low[COUNT_SUM_LOW_W] ? high_carry : high, low[COUNT_SUM_LOW_W-1:0]};
  endfunction

endpackage
