// Tag stage of the vector cache, running ahead of the data stage. Each beat
// becomes one lookup pass (one pass a lane when its lanes do not fit a
// 3x3-block window) that names the lines holding its window rows. A miss takes
// a free line of the row's group, which reserves room for the whole segment,
// and issues an 8-beat read, and the pass moves on to the FIFO in front of the
// data stage without waiting for the data. Lines count their pending passes
// and are never replaced while a pass or a fill is outstanding.
module asw_warp_vec_tag
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  slot_info_t [  NUM_SLOTS-1:0]                        i_slot_info,
    input  logic                                                i_beat_valid,
    output logic                                                o_beat_ready,
    input  vec_beat_t                                           i_beat,
    output logic                                                o_pass_valid,
    input  logic                                                i_pass_ready,
    output vec_pass_t                                           o_pass,
    input  logic                                                i_release_valid,
    input  logic       [     GROUPS-1:0][      1:0]             i_release_used,
    input  logic       [     GROUPS-1:0][      1:0][LINE_W-1:0] i_release_line,
    output logic       [     GROUPS-1:0][LINES-1:0]             o_line_busy,
    output logic       [     GROUPS-1:0][LINES-1:0]             o_line_bad,
    output logic                                                o_fill_valid,
    output logic       [    GROUP_W-1:0]                        o_fill_group,
    output logic       [BANK_ADDR_W-1:0]                        o_fill_address,
    output beat_t                                               o_fill_data,
    input  logic                                                i_invalidate_valid,
    input  ctx_t                                                i_invalidate_ctx,
    output logic                                                o_rd_req_valid,
    input  logic                                                i_rd_req_ready,
    output mem_req_t                                            o_rd_req,
    input  logic                                                i_rd_cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The tag alone names the line, so the completion context is not needed
    input  rd_cpl_t                                             i_rd_cpl
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int BEAT_FIFO_DEPTH = 8;
  localparam int BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int REQ_FIFO_DEPTH = 4;
  localparam int REQ_COUNT_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int SEG_SHIFT = 6;
  localparam int PITCH_LOW = 8;
  localparam int PITCH_MID = 16;
  localparam int OFFSET_W = 33;

  typedef logic [SEG_X_W-1:0] seg_x_t;

  typedef struct packed {
    ctx_t   ctx;
    block_t row;
    seg_x_t seg;
  } line_tag_t;

  typedef struct packed {
    ctx_t                        ctx;
    logic                        zero;
    block_t                      col_lo;
    block_t                      col_hi;
    block_t                      row_lo;
    block_t                      row_hi;
    logic [LANES-1:0]            lanes;
    logic                        last;
    corners_t [LANES-1:0]        corners;
    logic [GROUPS-1:0][1:0]      need;
    line_tag_t [GROUPS-1:0][1:0] lookup;
  } pass_keys_t;

  typedef struct packed {
    slot_t              slot;
    logic [GROUP_W-1:0] group;
    line_t              line;
    block_t             row;
    seg_x_t             seg;
  } fill_req_t;

  // Keys of the first or a later pass of a beat
  /* verilator lint_off UNUSEDSIGNAL */
  // The positions of the beat are not part of the keys
  function automatic pass_keys_t make_keys(vec_beat_t beat, logic [1:0] lane, ctx_t ctx);
    pass_keys_t keys;
    keys.ctx  = ctx;
    keys.zero = beat.zero;
    if (beat.zero || beat.fits) begin
      keys.lanes  = beat.meta.lane_valid;
      keys.last   = 1'b1;
      keys.col_lo = beat.col_min;
      keys.col_hi = beat.col_max;
      keys.row_lo = beat.row_min;
      keys.row_hi = beat.row_max;
      for (int l = 0; l < LANES; l++) begin
        keys.corners[l].col0 = beat.blocks[l].col_offset;
        keys.corners[l].col1 = beat.blocks[l].col_offset + 2'(beat.blocks[l].col_step);
        keys.corners[l].row0 = beat.blocks[l].row_offset;
        keys.corners[l].row1 = beat.blocks[l].row_offset + 2'(beat.blocks[l].row_step);
      end
    end else begin
      keys.lanes  = LANES'(1) << lane;
      keys.last   = lane == 2'(LANES - 1) || !beat.meta.lane_valid[lane+1'b1];
      keys.col_lo = beat.blocks[lane].col;
      keys.col_hi = beat.blocks[lane].col + block_t'(beat.blocks[lane].col_step);
      keys.row_lo = beat.blocks[lane].row;
      keys.row_hi = beat.blocks[lane].row + block_t'(beat.blocks[lane].row_step);
      for (int l = 0; l < LANES; l++) begin
        keys.corners[l].col0 = 2'd0;
        keys.corners[l].col1 = 2'(beat.blocks[l].col_step);
        keys.corners[l].row0 = 2'd0;
        keys.corners[l].row1 = 2'(beat.blocks[l].row_step);
      end
    end

    // Window rows by group, with the segments of the first and last column
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_W-1:0] window_row;
      window_row = GROUP_W'(g) - keys.row_lo[GROUP_W-1:0];
      keys.need[g][0] = !keys.zero && block_t'(window_row) <= keys.row_hi - keys.row_lo;
      keys.need[g][1] = keys.need[g][0] && keys.col_hi[BLOCK_W-1:SEG_SHIFT] != keys.col_lo[BLOCK_W-1:SEG_SHIFT];
      for (int h = 0; h < 2; h++) begin
        keys.lookup[g][h].ctx = ctx;
        keys.lookup[g][h].row = keys.row_lo + block_t'(window_row);
        keys.lookup[g][h].seg = seg_x_t'((h == 0 ? keys.col_lo : keys.col_hi) >> SEG_SHIFT);
      end
    end
    return keys;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat FIFO in front of the tag stage
  logic                         head_valid;
  logic                         head_pop;
  vec_beat_t                    head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the registered ready of the FIFO is used
  logic      [BEAT_COUNT_W-1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  asw_fifo #(
      .WIDTH($bits(vec_beat_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_beat_valid),
      .o_in_ready (o_beat_ready),
      .i_in_data  (i_beat),
      .o_out_valid(head_valid),
      .i_out_ready(head_pop),
      .o_out_data (head),
      .o_count    (head_count)
  );

  // Line state
  line_tag_t  [GROUPS-1:0][LINES-1:0]                  tag_r;
  logic       [GROUPS-1:0][LINES-1:0]                  tag_valid_r;
  logic       [GROUPS-1:0][LINES-1:0]                  busy_r;
  logic       [GROUPS-1:0][LINES-1:0]                  bad_r;
  logic       [GROUPS-1:0][LINES-1:0][  PENDING_W-1:0] pending_r;
  logic       [GROUPS-1:0][LINES-1:0][FILL_BEAT_W-1:0] fill_beat_r;
  line_t      [GROUPS-1:0]                             pointer_r;

  // Current pass
  logic                                                pass_valid_r;
  vec_beat_t                                           pass_beat_r;
  logic       [       1:0]                             pass_lane_r;
  pass_keys_t                                          keys_r;

  // Lookup of the window rows, two segments per row at most
  logic       [GROUPS-1:0][      1:0]                  need;
  line_tag_t  [GROUPS-1:0][      1:0]                  lookup;
  logic       [GROUPS-1:0][      1:0][      LINES-1:0] match;
  logic       [GROUPS-1:0][      1:0]                  hit;
  line_t      [GROUPS-1:0][      1:0]                  hit_line;
  logic       [GROUPS-1:0][      1:0]                  miss;

  assign need   = pass_valid_r ? keys_r.need : '0;
  assign lookup = keys_r.lookup;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < 2; h++) begin
        hit_line[g][h] = '0;
        for (int n = 0; n < LINES; n++) begin
          match[g][h][n] = tag_valid_r[g][n] && tag_r[g][n] == lookup[g][h];
          if (match[g][h][n]) hit_line[g][h] = line_t'(n);
        end
        hit[g][h]  = |match[g][h];
        miss[g][h] = need[g][h] && !hit[g][h];
      end
    end
  end

  // Victim is an unused line, else the next free line after the pointer
  logic  [GROUPS-1:0][LINES-1:0] free;
  logic  [GROUPS-1:0]            victim_found;
  line_t [GROUPS-1:0]            victim;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [LINES-1:0] unused;
      logic [LINES-1:0] after_pointer;
      for (int n = 0; n < LINES; n++) begin
        free[g][n] = !busy_r[g][n] && pending_r[g][n] == '0 && !match[g][0][n] && !match[g][1][n];
      end
      unused          = free[g] & ~tag_valid_r[g];
      after_pointer   = free[g] & ({LINES{1'b1}} << pointer_r[g]);
      victim_found[g] = |free[g];
      victim[g]       = '0;
      for (int n = LINES - 1; n >= 0; n--) begin
        if (free[g][n]) victim[g] = line_t'(n);
      end
      for (int n = LINES - 1; n >= 0; n--) begin
        if (after_pointer[n]) victim[g] = line_t'(n);
      end
      for (int n = LINES - 1; n >= 0; n--) begin
        if (unused[n]) victim[g] = line_t'(n);
      end
    end
  end

  // One allocation a cycle, first miss first
  logic                   any_miss;
  logic [    GROUP_W-1:0] alloc_group;
  logic                   alloc_high;
  logic [REQ_COUNT_W-1:0] credits_r;
  logic                   alloc;
  logic                   push;
  logic                   pass_done;
  logic                   rd_req_taken;

  always_comb begin
    any_miss    = |miss;
    alloc_group = '0;
    alloc_high  = 1'b0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      for (int h = 1; h >= 0; h--) begin
        if (miss[g][h]) begin
          alloc_group = GROUP_W'(g);
          alloc_high  = h[0];
        end
      end
    end
  end

  assign alloc        = any_miss && victim_found[alloc_group] && credits_r != '0;
  assign o_pass_valid = pass_valid_r && !any_miss;
  assign push         = o_pass_valid && i_pass_ready;
  assign pass_done    = push && keys_r.last;

  // Pass register
  assign head_pop     = head_valid && (!pass_valid_r || pass_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
    end else if (!pass_valid_r || pass_done) begin
      pass_valid_r <= head_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      pass_beat_r <= head;
      pass_lane_r <= '0;
      keys_r      <= make_keys(head, 2'd0, i_slot_info[head.meta.slot].ctx);
    end else if (push && !keys_r.last) begin
      pass_lane_r <= pass_lane_r + 1'b1;
      keys_r      <= make_keys(pass_beat_r, pass_lane_r + 1'b1, keys_r.ctx);
    end
  end

  always_comb begin
    o_pass.meta       = pass_beat_r.meta;
    o_pass.px         = pass_beat_r.px;
    o_pass.py         = pass_beat_r.py;
    o_pass.zero       = keys_r.zero;
    o_pass.lanes      = keys_r.lanes;
    o_pass.last       = keys_r.last;
    o_pass.window_col = keys_r.col_lo;
    o_pass.window_row = keys_r.row_lo[GROUP_W-1:0];
    o_pass.line_used  = need;
    o_pass.line       = hit_line;
    o_pass.corners    = keys_r.corners;
  end

  // Completions, the tag names the line and beats arrive in order per line
  logic  [GROUP_W-1:0] cpl_group;
  line_t               cpl_line;
  logic                cpl_ok;

  assign cpl_group = i_rd_cpl.tag[LINE_W+:GROUP_W];
  assign cpl_line  = i_rd_cpl.tag[LINE_W-1:0];
  assign cpl_ok    = i_rd_cpl.status == CPL_OK;

  assign o_fill_valid   = i_rd_cpl_valid && cpl_ok;
  assign o_fill_group   = cpl_group;
  assign o_fill_address = {cpl_line, fill_beat_r[cpl_group][cpl_line]};
  assign o_fill_data    = i_rd_cpl.data;

  // Line state update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      busy_r      <= '0;
      bad_r       <= '0;
      pending_r   <= '0;
      fill_beat_r <= '0;
      pointer_r   <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int n = 0; n < LINES; n++) begin
          logic increment;
          logic decrement;
          increment = 1'b0;
          decrement = 1'b0;
          for (int h = 0; h < 2; h++) begin
            if (push && need[g][h] && hit_line[g][h] == line_t'(n)) increment = 1'b1;
            if (i_release_valid && i_release_used[g][h] && i_release_line[g][h] == line_t'(n)) begin
              decrement = 1'b1;
            end
          end
          pending_r[g][n] <= pending_r[g][n] + PENDING_W'(increment) - PENDING_W'(decrement);
          if (i_invalidate_valid && tag_r[g][n].ctx == i_invalidate_ctx) begin
            tag_valid_r[g][n] <= 1'b0;
          end
        end
      end

      if (i_rd_cpl_valid) begin
        fill_beat_r[cpl_group][cpl_line] <= fill_beat_r[cpl_group][cpl_line] + 1'b1;
        if (i_rd_cpl.last) begin
          fill_beat_r[cpl_group][cpl_line] <= '0;
          busy_r[cpl_group][cpl_line]      <= 1'b0;
        end
        if (!cpl_ok) begin
          tag_valid_r[cpl_group][cpl_line] <= 1'b0;
          bad_r[cpl_group][cpl_line]       <= 1'b1;
        end
      end

      if (alloc) begin
        tag_valid_r[alloc_group][victim[alloc_group]] <= 1'b1;
        busy_r[alloc_group][victim[alloc_group]]      <= 1'b1;
        bad_r[alloc_group][victim[alloc_group]]       <= 1'b0;
        fill_beat_r[alloc_group][victim[alloc_group]] <= '0;
        pointer_r[alloc_group]                        <= victim[alloc_group] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      tag_r[alloc_group][victim[alloc_group]] <= lookup[alloc_group][alloc_high];
    end
  end

  assign o_line_busy = busy_r;
  assign o_line_bad  = bad_r;

  // Segment address base + row * pitch + seg * 256, with the product split at bit 16
  logic                              req_m0_valid_r;
  fill_req_t                         req_m0_r;
  logic      [       31-PITCH_LOW:0] pitch_m0_r;
  logic                              req_m1_valid_r;
  fill_req_t                         req_m1_r;
  logic      [PITCH_MID+BLOCK_W-1:0] pitch_low_m1_r;
  logic      [PITCH_LOW+BLOCK_W-1:0] pitch_high_m1_r;
  logic                              req_m2_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The row has been used by the product stage
  fill_req_t                         req_m2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [         OFFSET_W-1:0] offset_m2_r;
  logic                              req_m3_valid_r;
  mem_req_t                          req_m3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_m0_valid_r <= 1'b0;
      req_m1_valid_r <= 1'b0;
      req_m2_valid_r <= 1'b0;
      req_m3_valid_r <= 1'b0;
    end else begin
      req_m0_valid_r <= alloc;
      req_m1_valid_r <= req_m0_valid_r;
      req_m2_valid_r <= req_m1_valid_r;
      req_m3_valid_r <= req_m2_valid_r;
    end
  end

  // The pitch is taken from the slot with the row, so that the product stage
  // starts at registers. Pitches are multiples of 256 bytes.
  always_ff @(posedge i_clk) begin
    req_m0_r.slot <= pass_beat_r.meta.slot;
    req_m0_r.group <= alloc_group;
    req_m0_r.line <= victim[alloc_group];
    req_m0_r.row <= lookup[alloc_group][alloc_high].row;
    req_m0_r.seg <= lookup[alloc_group][alloc_high].seg;
    pitch_m0_r <= i_slot_info[pass_beat_r.meta.slot].field_pitch[31:PITCH_LOW];

    req_m1_r <= req_m0_r;
    pitch_low_m1_r <= (PITCH_MID + BLOCK_W)'(req_m0_r.row)
        * (PITCH_MID + BLOCK_W)'(pitch_m0_r[PITCH_MID-1:0]);
    pitch_high_m1_r <= (PITCH_LOW + BLOCK_W)'(req_m0_r.row)
        * (PITCH_LOW + BLOCK_W)'(pitch_m0_r[31-PITCH_LOW:PITCH_MID]);

    req_m2_r <= req_m1_r;
    offset_m2_r <= OFFSET_W'(pitch_low_m1_r) + (OFFSET_W'(pitch_high_m1_r) << PITCH_MID)
        + OFFSET_W'(req_m1_r.seg);

    req_m3_r.ctx <= i_slot_info[req_m2_r.slot].ctx;
    req_m3_r.addr <= i_slot_info[req_m2_r.slot].field_base + (addr_t'(offset_m2_r) << PITCH_LOW);
    req_m3_r.len <= LEN_W'(FILL_BEATS - 1);
    req_m3_r.tag <= tag_t'({req_m2_r.group, req_m2_r.line});
  end

  // Request FIFO, with a credit for each free entry
  logic [REQ_COUNT_W-1:0] req_count;
  logic                   req_in_ready;

  asw_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(REQ_FIFO_DEPTH)
  ) u_req_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (req_m3_valid_r),
      .o_in_ready (req_in_ready),
      .i_in_data  (req_m3_r),
      .o_out_valid(o_rd_req_valid),
      .i_out_ready(i_rd_req_ready),
      .o_out_data (o_rd_req),
      .o_count    (req_count)
  );

  assign rd_req_taken = o_rd_req_valid && i_rd_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= REQ_COUNT_W'(REQ_FIFO_DEPTH);
    end else begin
      credits_r <= credits_r - REQ_COUNT_W'(alloc) + REQ_COUNT_W'(rd_req_taken);
    end
  end

`ifndef SYNTHESIS
  // Checks
  for (genvar g = 0; g < GROUPS; g++) begin : g_checks
    for (genvar h = 0; h < 2; h++) begin : g_half
      a_tags_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match[g][h]));

      a_release_of_pending :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_release_valid && i_release_used[g][h] |-> pending_r[g][i_release_line[g][h]] != '0
          && !busy_r[g][i_release_line[g][h]]);
    end

    for (genvar n = 0; n < LINES; n++) begin : g_line
      a_pending_bounded :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[g][n] != '1);

      a_victim_unused :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          alloc && alloc_group == GROUP_W'(g) && victim[g] == line_t'(n) |-> pending_r[g][n] == '0
          && !busy_r[g][n]);
    end
  end

  a_request_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_m3_valid_r |-> req_in_ready);

  a_credits_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credits_r) + 32'(req_count) + 32'(req_m0_valid_r) + 32'(req_m1_valid_r)
      + 32'(req_m2_valid_r) + 32'(req_m3_valid_r) == REQ_FIFO_DEPTH);

  a_fill_to_busy_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_cpl_valid |-> busy_r[cpl_group][cpl_line] && i_rd_cpl.tag[TAG_W-1:LINE_W+GROUP_W] == '0);

  a_release_of_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid && i_release_used[0][0] |-> pending_r[0][i_release_line[0][0]] != '0);

  a_pass_needs_window_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_valid_r && !keys_r.zero |-> need != '0 && keys_r.row_hi - keys_r.row_lo < block_t'(WINDOW)
      && keys_r.col_hi - keys_r.col_lo < block_t'(WINDOW));

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_request_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> o_rd_req.len == LEN_W'(FILL_BEATS - 1) && o_rd_req.addr[7:0] == '0);
`endif

endmodule
