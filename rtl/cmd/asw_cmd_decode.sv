// Descriptor decoder, shared by all contexts.
// It takes one staged descriptor at a time, round robin among contexts whose job slot is free,
// reads its first three beats from the staging RAM, checks it against the malformed-descriptor
// rules and computes the job's segment count. A warp job's strip count is found by a short
// shift-subtract division, so every descriptor takes the same number of cycles.
module asw_cmd_decode
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_cmd_pkg::*;
#(
    parameter int VARIANT = VARIANT_FLOW,
    parameter logic [NUM_UNITS-1:0] UNITS_PRESENT = '1,
    parameter logic STREAM_PRESENT = 1'b0,
    localparam int RAM_ADDR_W = $clog2(NUM_CTX * DESC_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_CTX-1:0]      i_full,
    input logic  [NUM_CTX-1:0][3:0] i_type,
    input addr_t [NUM_CTX-1:0]      i_desc_addr,
    input logic  [NUM_CTX-1:0]      i_stop,

    // Slot (unit, context) can take a job
    input logic [NUM_UNITS-1:0][NUM_CTX-1:0] i_slot_free,

    // Staging RAM
    output logic                   o_ram_read_enable,
    output logic  [RAM_ADDR_W-1:0] o_ram_read_address,
    input  beat_t                  i_ram_read_data,

    // Outcome
    output logic     o_done,
    output ctx_t     o_done_ctx,
    output logic     o_commit,
    output decoded_t o_decoded,
    output logic     o_fault_valid,
    output fault_t   o_fault
);

  localparam int QUOTIENT_W = 10;
  localparam int DIVISOR_W = 4;

  typedef enum logic [2:0] {
    DEC_IDLE   = 3'd0,
    DEC_READ   = 3'd1,
    DEC_CHECK  = 3'd2,
    DEC_CAUSE  = 3'd3,
    DEC_DIVIDE = 3'd4,
    DEC_DONE   = 3'd5
  } decode_state_e;

  // Sizes that a descriptor may give, per job type
  localparam logic [11:0] WARP_MIN = 12'd8;
  localparam logic [11:0] WARP_MAX = 12'd2160;
  localparam logic [8:0] SCATTER_MAX = 9'd270;
  localparam logic [11:0] PYRAMID_MIN = 12'd16;
  localparam logic [11:0] PYRAMID_MAX = 12'd2160;
  localparam logic [11:0] FLOW_MIN = 12'd8;
  localparam logic [11:0] FLOW_MAX = 12'd1080;
  localparam logic [11:0] DEPTH_MIN = 12'd8;
  localparam logic [11:0] DEPTH_MAX = 12'd2160;
  localparam logic signed [9:0] PHASE_MIN = -10'sd256;
  localparam logic signed [9:0] PHASE_MAX = 10'sd256;
  localparam logic [6:0] STRIP_ROWS_MAX = 7'd64;

  decode_state_e                              state_r;
  ctx_t                                       ctx_r;
  logic          [                       1:0] step_r;
  desc_words_t                                words_r;

  // Check results
  logic                                       type_bad_r;
  logic                                       align_bad_r;
  logic                                       size_bad_r;
  fault_cause_e                               cause_r;
  seg_index_t                                 segments_r;

  // Strip count division
  logic          [            QUOTIENT_W-1:0] dividend_r;
  logic          [             DIVISOR_W-1:0] divisor_r;
  logic          [             DIVISOR_W-1:0] remainder_r;
  logic          [            QUOTIENT_W-1:0] quotient_r;
  logic          [  $clog2(QUOTIENT_W+1)-1:0] divide_count_r;
  logic          [               DIVISOR_W:0] remainder_shift;
  logic                                       divide_take;

  logic          [               NUM_CTX-1:0] candidate;
  logic          [               NUM_CTX-1:0] grant;
  ctx_t                                       grant_index;
  logic                                       start;
  logic                                       stopped;

  // Decoded view of the captured words
  logic          [                       3:0] job_type;
  unit_e                                      unit;
  logic                                       is_warp;
  logic                                       is_scatter;
  logic                                       is_pyramid;
  logic                                       is_flow;
  logic                                       is_depth;
  logic          [DECODED_WORDS-1:DW_SURFACE] misaligned;
  logic                                       zero_field;
  logic                                       to_stream;
  logic                                       depth_enable;
  logic                                       parallax_enable;
  logic                                       source_used;
  logic                                       strip_rows_bad;
  logic                                       warp_align_bad;
  logic                                       warp_pitch_bad;
  logic                                       warp_size_bad;
  logic                                       scatter_align_bad;
  logic                                       scatter_pitch_bad;
  logic                                       scatter_size_bad;
  logic                                       pyramid_align_bad;
  logic                                       pyramid_size_bad;
  logic                                       flow_align_bad;
  logic                                       flow_size_bad;
  logic                                       depth_align_bad;
  logic                                       depth_size_bad;
  logic                                       type_bad;
  logic                                       align_bad;
  logic                                       size_bad;
  logic          [                      11:0] width;
  logic          [                      11:0] height;
  logic          [                       8:0] blocks_wide;
  logic          [                       8:0] blocks_high;
  logic signed   [                       9:0] phase;
  logic          [                       6:0] strip_rows;
  logic          [                       9:0] width_blocks;
  logic          [                      10:0] width_quads;
  logic          [                       9:0] height_blocks;
  logic          [                      19:0] tile_row_bytes;
  logic          [                      19:0] block_row_bytes;
  logic          [                      19:0] pixel_row_bytes;
  logic          [                      19:0] flow_row_bytes;
  logic          [                      19:0] scatter_row_bytes;
  logic          [                      19:0] depth_row_bytes;
  logic          [                      19:0] depth_tile_row_bytes;
  logic          [                      19:0] block_depth_row_bytes;
  logic          [            QUOTIENT_W-1:0] strip_blocks;
  seg_index_t                                 pyramid_segments;
  seg_index_t                                 flow_segments;

  function automatic logic type_allowed(logic [3:0] value);
    logic allowed;
    allowed = type_known(value) && unit_bit(UNITS_PRESENT, type_unit(value));
    if (VARIANT == VARIANT_MV && (value == 4'(JOB_PYR) || value == 4'(JOB_FLOW))) allowed = 1'b0;
    return allowed;
  endfunction

  function automatic logic low_byte_set(logic [7:0] low);
    return low != 8'd0;
  endfunction

  // pitch >= bytes, with the pitch as a full 32-bit value
  function automatic logic pitch_short(logic [31:0] pitch, logic [19:0] bytes);
    return pitch[31:20] == '0 && pitch[19:0] < bytes;
  endfunction

  function automatic logic outside(logic [11:0] value, logic [11:0] low, logic [11:0] high);
    return value < low || value > high;
  endfunction

  // ceil(value / 2^shift) summed over levels 0 to last
  function automatic seg_index_t level_rows(logic [11:0] value, logic [1:0] last, int shift);
    seg_index_t total;
    logic [12:0] rounded;
    logic [12:0] rows;
    total = '0;
    for (int level = 0; level < 4; level++) begin
      rounded = 13'(value) + 13'((1 << (level + shift)) - 1);
      rows = rounded >> (level + shift);
      if (2'(level) <= last) total = total + seg_index_t'(rows);
    end
    return total;
  endfunction

  // Selection of the next descriptor
  logic [NUM_CTX-1:0][NUM_UNITS-1:0] slot_free_by_ctx;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int u = 0; u < NUM_UNITS; u++) slot_free_by_ctx[c][u] = i_slot_free[u][c];
      candidate[c] = i_full[c] && !i_stop[c] &&
          (!type_allowed(i_type[c]) || unit_bit(slot_free_by_ctx[c], type_unit(i_type[c])));
    end
  end

  assign start = state_r == DEC_IDLE && candidate != '0;

  asw_rr_arb #(
      .N(NUM_CTX)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (candidate),
      .i_advance    (start),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  assign stopped = i_stop[ctx_r];

  logic unused_grant;
  assign unused_grant = ^grant;

  always_comb begin
    o_ram_read_enable  = 1'b0;
    o_ram_read_address = '0;
    if (start) begin
      o_ram_read_enable  = 1'b1;
      o_ram_read_address = {grant_index, 2'd0};
    end else if (state_r == DEC_READ && step_r != 2'd2 && !stopped) begin
      o_ram_read_enable  = 1'b1;
      o_ram_read_address = {ctx_r, step_r + 2'd1};
    end
  end

  // Field view
  assign job_type = desc_type(words_r[DW_CONTROL]);
  assign unit = type_unit(job_type);
  assign is_warp = job_type == 4'(JOB_WARP);
  assign is_scatter = job_type == 4'(JOB_SCAT);
  assign is_pyramid = job_type == 4'(JOB_PYR);
  assign is_flow = job_type == 4'(JOB_FLOW);
  assign is_depth = job_type == 4'(JOB_DEP);
  assign width = words_r[DW_SIZE][11:0];
  assign height = words_r[DW_SIZE][27:16];
  assign blocks_wide = words_r[DW_SIZE][8:0];
  assign blocks_high = words_r[DW_SIZE][24:16];
  assign phase = words_r[DW_MODE][9:0];
  assign strip_rows = words_r[DW_MODE][14:8];

  // Row sizes in bytes
  assign width_blocks = 10'((13'(width) + 13'd7) >> 3);
  assign width_quads = 11'((13'(width) + 13'd3) >> 2);
  assign height_blocks = 10'((13'(height) + 13'd7) >> 3);
  assign tile_row_bytes = {2'd0, width_blocks, 8'd0};
  assign block_row_bytes = {8'd0, width_blocks, 2'd0};
  assign pixel_row_bytes = {6'd0, width, 2'd0};
  assign flow_row_bytes = {7'd0, width_quads, 2'd0};
  assign scatter_row_bytes = {9'd0, blocks_wide, 2'd0};
  assign depth_row_bytes = {10'd0, blocks_wide, 1'b0};
  assign depth_tile_row_bytes = words_r[DW_MODE][0] ? tile_row_bytes : {3'd0, width_blocks, 7'd0};
  assign block_depth_row_bytes = {9'd0, width_blocks, 1'b0};

  // Malformed-descriptor checks
  always_comb begin
    for (int w = DW_SURFACE; w < DECODED_WORDS; w++) misaligned[w] = low_byte_set(words_r[w][7:0]);
  end

  // Words 11 and 17 hold the upper bits of an address, and words 19 to 22 the scatter's
  // camera fields, so none of them needs alignment
  logic unused_high_words;
  assign unused_high_words = ^{misaligned[11], misaligned[17], misaligned[DECODED_WORDS-1:19]};

  assign zero_field = words_r[DW_MODE][1];
  assign to_stream = words_r[DW_MODE][2];
  assign depth_enable = words_r[DW_MODE][16];
  assign parallax_enable = words_r[DW_MODE][17];
  assign source_used = !parallax_enable || words_r[DW_MODE][18];
  assign strip_rows_bad = strip_rows == '0 || strip_rows[2:0] != '0
      || strip_rows > STRIP_ROWS_MAX || (to_stream && strip_rows != 7'd8 && strip_rows != 7'd16);

  // Warp
  assign warp_align_bad = misaligned[10] || misaligned[12]
      || (!zero_field && (misaligned[13] || misaligned[15]))
      || (!to_stream && (misaligned[16] || misaligned[18]));
  assign warp_pitch_bad = pitch_short(
      words_r[12], tile_row_bytes
  ) || (!zero_field && pitch_short(
      words_r[15], block_row_bytes
  )) || (!to_stream && pitch_short(
      words_r[18], pixel_row_bytes
  ));
  assign warp_size_bad = outside(
      width, WARP_MIN, WARP_MAX
  ) || outside(
      height, WARP_MIN, WARP_MAX
  ) || strip_rows_bad || warp_pitch_bad;

  // Scatter, whose source field is not read with parallax on and motion off
  assign scatter_align_bad = (source_used && (misaligned[10] || misaligned[12])) || misaligned[16]
      || misaligned[18] || (depth_enable && (misaligned[13] || misaligned[15]));
  assign scatter_pitch_bad = (source_used && pitch_short(
      words_r[12], scatter_row_bytes
  )) || pitch_short(
      words_r[18], scatter_row_bytes
  ) || (depth_enable && pitch_short(
      words_r[15], depth_row_bytes
  ));
  assign scatter_size_bad = blocks_wide == '0 || blocks_wide > SCATTER_MAX
      || blocks_high == '0 || blocks_high > SCATTER_MAX || phase < PHASE_MIN
      || phase > PHASE_MAX || scatter_pitch_bad || (parallax_enable && !depth_enable);

  // Pyramid and flow
  assign pyramid_align_bad = misaligned[10] || misaligned[12] || misaligned[13];
  assign pyramid_size_bad = outside(
      width, PYRAMID_MIN, PYRAMID_MAX
  ) || outside(
      height, PYRAMID_MIN, PYRAMID_MAX
  ) || pitch_short(
      words_r[12], tile_row_bytes
  );
  assign flow_align_bad = misaligned[10] || misaligned[12] || misaligned[14] || misaligned[16]
      || misaligned[18];
  assign flow_size_bad = outside(
      width, FLOW_MIN, FLOW_MAX
  ) || outside(
      height, FLOW_MIN, FLOW_MAX
  ) || pitch_short(
      words_r[18], flow_row_bytes
  );

  // Depth
  assign depth_align_bad = misaligned[10] || misaligned[12] || misaligned[13] || misaligned[15];
  assign depth_size_bad = outside(
      width, DEPTH_MIN, DEPTH_MAX
  ) || outside(
      height, DEPTH_MIN, DEPTH_MAX
  ) || pitch_short(
      words_r[12], depth_tile_row_bytes
  ) || pitch_short(
      words_r[15], block_depth_row_bytes
  );

  always_comb begin
    type_bad = !type_allowed(job_type);
    if (is_warp && to_stream && (VARIANT == VARIANT_FLOW || !STREAM_PRESENT)) type_bad = 1'b1;

    align_bad = 1'b0;
    size_bad  = 1'b0;
    case (1'b1)
      is_warp: begin
        align_bad = warp_align_bad;
        size_bad  = warp_size_bad;
      end
      is_scatter: begin
        align_bad = scatter_align_bad;
        size_bad  = scatter_size_bad;
      end
      is_pyramid: begin
        align_bad = pyramid_align_bad;
        size_bad  = pyramid_size_bad;
      end
      is_flow: begin
        align_bad = flow_align_bad;
        size_bad  = flow_size_bad;
      end
      is_depth: begin
        align_bad = depth_align_bad;
        size_bad  = depth_size_bad;
      end
      default: ;
    endcase
  end

  // Segment counts without a divider
  assign strip_blocks = height_blocks + QUOTIENT_W'(strip_rows[6:3]) - QUOTIENT_W'(1);
  assign pyramid_segments = level_rows(height, words_r[DW_MODE][5:4], 4);
  assign flow_segments = level_rows(height, words_r[DW_MODE][5:4], 2);

  assign remainder_shift = {remainder_r, dividend_r[QUOTIENT_W-1]};
  assign divide_take = remainder_shift >= {1'b0, divisor_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DEC_IDLE;
      ctx_r <= '0;
      step_r <= '0;
      words_r <= '0;
      type_bad_r <= 1'b0;
      align_bad_r <= 1'b0;
      size_bad_r <= 1'b0;
      cause_r <= FAULT_NONE;
      segments_r <= '0;
      dividend_r <= '0;
      divisor_r <= '0;
      remainder_r <= '0;
      quotient_r <= '0;
      divide_count_r <= '0;
    end else begin
      case (state_r)
        DEC_IDLE: begin
          if (start) begin
            state_r <= DEC_READ;
            ctx_r   <= grant_index;
            step_r  <= '0;
          end
        end
        DEC_READ: begin
          case (step_r)
            2'd0: words_r[7:0] <= i_ram_read_data;
            2'd1: words_r[15:8] <= i_ram_read_data;
            default: words_r[DECODED_WORDS-1:16] <= i_ram_read_data[32*(DECODED_WORDS-16)-1:0];
          endcase
          step_r <= step_r + 2'd1;
          if (step_r == 2'd2) state_r <= DEC_CHECK;
        end
        DEC_CHECK: begin
          type_bad_r <= type_bad;
          align_bad_r <= align_bad;
          size_bad_r <= size_bad;
          dividend_r <= strip_blocks;
          divisor_r <= strip_rows[6:3];
          state_r <= DEC_CAUSE;
        end
        DEC_CAUSE: begin
          if (type_bad_r) cause_r <= FAULT_DESC_TYPE;
          else if (align_bad_r) cause_r <= FAULT_DESC_ALIGN;
          else if (size_bad_r) cause_r <= FAULT_DESC_SIZE;
          else cause_r <= FAULT_NONE;
          case (1'b1)
            is_scatter: segments_r <= seg_index_t'(blocks_high);
            is_pyramid: segments_r <= pyramid_segments;
            is_flow: segments_r <= flow_segments;
            is_depth: segments_r <= seg_index_t'(height_blocks);
            default: segments_r <= '0;
          endcase
          remainder_r <= '0;
          quotient_r <= '0;
          divide_count_r <= '0;
          state_r <= DEC_DIVIDE;
        end
        DEC_DIVIDE: begin
          remainder_r <= DIVISOR_W'(divide_take ? remainder_shift - {1'b0, divisor_r}
              : remainder_shift);
          quotient_r <= {quotient_r[QUOTIENT_W-2:0], divide_take};
          dividend_r <= dividend_r << 1;
          divide_count_r <= divide_count_r + 1'b1;
          if (divide_count_r == ($clog2(QUOTIENT_W + 1))'(QUOTIENT_W - 1)) state_r <= DEC_DONE;
        end
        default: begin
          state_r <= DEC_IDLE;
        end
      endcase

      // A stop abandons the descriptor; the fetch side drops it as well
      if (state_r != DEC_IDLE && stopped) state_r <= DEC_IDLE;
    end
  end

  // Outcome
  assign o_done = state_r == DEC_DONE && !stopped;
  assign o_done_ctx = ctx_r;
  assign o_commit = o_done && cause_r == FAULT_NONE;
  assign o_fault_valid = o_done && cause_r != FAULT_NONE;

  always_comb begin
    o_decoded = '0;
    o_decoded.ctx = ctx_r;
    o_decoded.unit = unit;
    o_decoded.wait_enable = words_r[DW_CONTROL][4];
    o_decoded.signal_enable = words_r[DW_CONTROL][5];
    o_decoded.irq_enable = words_r[DW_CONTROL][6];
    o_decoded.wait_value = words_r[DW_WAIT];
    o_decoded.deadline = {words_r[DW_DEADLINE_HI], words_r[DW_DEADLINE_LO]};
    o_decoded.strip_interval = words_r[DW_INTERVAL];
    o_decoded.num_segments = is_warp ? seg_index_t'(quotient_r) : segments_r;
    o_decoded.words = words_r;

    o_fault = '0;
    o_fault.ctx = ctx_r;
    o_fault.cause = cause_r;
    o_fault.addr = i_desc_addr[ctx_r];
  end

`ifndef SYNTHESIS
  // A job goes only to a free slot of a unit that exists
  a_commit_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit |-> i_slot_free[o_decoded.unit][o_decoded.ctx] && UNITS_PRESENT[o_decoded.unit]);

  a_done_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> i_full[ctx_r]);

  a_outcome_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit && o_fault_valid));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != DEC_IDLE |-> !start);

  // A warp job with legal sizes gets ceil(height / strip rows) strips
  a_strip_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit && is_warp |-> 32'(quotient_r) * 32'(strip_rows) >= 32'(height)
      && (32'(quotient_r) - 1) * 32'(strip_rows) < 32'(height));
`endif

endmodule
