// Types and descriptor field helpers shared inside the command processor
package asw_cmd_pkg;

  import asw_pkg::*;
  import asw_seg_pkg::*;

  // Descriptor words 0 to 22 carry every field that is decoded
  localparam int DECODED_WORDS = 23;
  localparam int DESC_BEATS = 4;
  localparam int CAPTURED_BEATS = 3;
  localparam int BEAT_INDEX_W = 2;

  typedef logic [DECODED_WORDS-1:0][31:0] desc_words_t;
  typedef logic [RING_INDEX_W-1:0] ring_index_t;

  // Signal retire and fence write-back queue depths, per context
  localparam int ORDER_DEPTH = NUM_UNITS;
  localparam int WRITEBACK_DEPTH = 2;

  // Minimum cycles in STOPPING, so that a start or request already on its way is seen
  localparam int STOP_SETTLE_CYCLES = 4;

  // Descriptor read progress of one context
  typedef enum logic [2:0] {
    FETCH_IDLE   = 3'd0,
    FETCH_READ   = 3'd1,
    FETCH_FULL   = 3'd2,
    FETCH_SETTLE = 3'd3,
    FETCH_HOLD   = 3'd4
  } fetch_state_e;

  // Decoder result handed to the job slots
  typedef struct packed {
    ctx_t        ctx;
    unit_e       unit;
    logic        wait_enable;
    logic        signal_enable;
    logic        irq_enable;
    logic [31:0] wait_value;
    time_t       deadline;
    logic [31:0] strip_interval;
    seg_index_t  num_segments;
    desc_words_t words;
  } decoded_t;

  function automatic logic type_known(logic [3:0] job_type);
    return job_type >= 4'(JOB_PYR) && job_type <= 4'(JOB_DEP);
  endfunction

  function automatic unit_e type_unit(logic [3:0] job_type);
    unit_e unit;
    case (job_type)
      4'(JOB_PYR): unit = UNIT_PYR;
      4'(JOB_FLOW): unit = UNIT_FLOW;
      4'(JOB_SCAT): unit = UNIT_SCAT;
      4'(JOB_DEP): unit = UNIT_DEP;
      default: unit = UNIT_WARP;
    endcase
    return unit;
  endfunction

  // Bit of a unit in a per-unit vector, without reading past the last unit
  function automatic logic unit_bit(logic [NUM_UNITS-1:0] bits, unit_e unit);
    logic value;
    value = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) if (unit == unit_e'(u)) value = bits[u];
    return value;
  endfunction

  // Field extraction, one function a job type. Each type reads only some bits of the words, and
  // the upper bits of an address's high word are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t word_address(logic [31:0] low, logic [31:0] high);
    return {high[7:0], low};
  endfunction

  function automatic logic [3:0] desc_type(logic [31:0] word0);
    return word0[3:0];
  endfunction

  function automatic warp_job_t warp_fields(desc_words_t words);
    warp_job_t job;
    job.width = words[8][11:0];
    job.height = words[8][27:16];
    job.format = texel_format_e'(words[9][0]);
    job.zero_field = words[9][1];
    job.to_stream = words[9][2];
    job.channel = words[9][5:4];
    job.strip_rows = words[9][14:8];
    job.src_base = word_address(words[10], words[11]);
    job.src_pitch = words[12];
    job.field_base = word_address(words[13], words[14]);
    job.field_pitch = words[15];
    job.out_base = word_address(words[16], words[17]);
    job.out_pitch = words[18];
    return job;
  endfunction

  function automatic scatter_job_t scatter_fields(desc_words_t words);
    scatter_job_t job;
    job.blocks_wide = words[8][8:0];
    job.blocks_high = words[8][24:16];
    job.phase = words[9][9:0];
    job.depth_enable = words[9][16];
    job.parallax_enable = words[9][17];
    job.motion_enable = words[9][18];
    job.src_base = word_address(words[10], words[11]);
    job.src_pitch = words[12];
    job.depth_base = word_address(words[13], words[14]);
    job.depth_pitch = words[15];
    job.dst_base = word_address(words[16], words[17]);
    job.dst_pitch = words[18];
    job.tx = words[19][15:0];
    job.ty = words[19][31:16];
    job.tz = words[20][15:0];
    job.focal = words[21][15:0];
    job.cx = words[22][15:0];
    job.cy = words[22][31:16];
    return job;
  endfunction

  function automatic pyramid_job_t pyramid_fields(desc_words_t words);
    pyramid_job_t job;
    job.width = words[8][11:0];
    job.height = words[8][27:16];
    job.format = texel_format_e'(words[9][0]);
    job.last_level = words[9][5:4];
    job.src_base = word_address(words[10], words[11]);
    job.src_pitch = words[12];
    job.pyramid_base = word_address(words[13], words[14]);
    return job;
  endfunction

  function automatic flow_job_t flow_fields(desc_words_t words);
    flow_job_t job;
    job.width = words[8][11:0];
    job.height = words[8][27:16];
    job.top_level = words[9][5:4];
    job.new_pyramid_base = word_address(words[10], words[11]);
    job.old_pyramid_base = word_address(words[12], words[13]);
    job.scratch_base = word_address(words[14], words[15]);
    job.field_base = word_address(words[16], words[17]);
    job.field_pitch = words[18];
    return job;
  endfunction

  function automatic depth_job_t depth_fields(desc_words_t words);
    depth_job_t job;
    job.width = words[8][11:0];
    job.height = words[8][27:16];
    job.format = depth_format_e'(words[9][0]);
    job.reversed = words[9][1];
    job.src_base = word_address(words[10], words[11]);
    job.src_pitch = words[12];
    job.dst_base = word_address(words[13], words[14]);
    job.dst_pitch = words[15];
    job.proj_a = words[16];
    job.proj_b = words[17];
    job.proj_negative = words[18][0];
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
