// Final-row pass of the vector scatter.
//
// We read a final ring row in order, clear each entry behind the read, and
// look four entries ahead of the one being emitted, which is as far as a
// fillable hole reaches. The row-filled entries go into a row buffer that
// keeps the two rows before, and the row before this one is emitted with its
// remaining holes filled from the rows above and below. Words are packed into
// beats and bursts for the write path.
module asw_scat_fill
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_scat_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_row_start,
    // Pass without a final row, which emits the last row of the job
    input  logic       i_flush,
    // The pass emits the row before, which has a row above it
    input  logic       i_emit,
    input  logic       i_above,
    input  ring_row_t  i_ring_row,
    input  addr_t      i_row_addr,
    input  block_t     i_blocks_wide,
    input  logic       i_depth_enable,
    input  job_tag_t   i_tag,
    input  ctx_t       i_ctx,
    input  record_t    i_record,
    output logic       o_ring_read,
    output ring_addr_t o_ring_read_address,
    input  ring_word_t i_ring_read_data,
    output logic       o_ring_write,
    output ring_addr_t o_ring_write_address,
    output logic       o_beat_push,
    output wr_beat_t   o_beat,
    output logic       o_burst_push,
    output burst_t     o_burst,
    output logic       o_row_done,
    output logic       o_idle
);

  localparam int LOOKAHEAD = 4;
  localparam int WINDOW = LOOKAHEAD + 1;
  localparam int MAX_FILL = 4;
  localparam int RUN_W = 4;
  localparam int WORD_BYTES = 4;

  typedef struct packed {
    logic   exists;
    entry_t entry;
  } slot_t;

  // Reader and clear behind it. A word is read with its first entry, kept
  // for the other three, and cleared in the cycle after its read.
  logic             reading_r;
  block_t           read_col_r;
  ring_addr_t       read_addr_r;
  logic             word_read;
  logic             data_valid_r;
  ring_lane_t       data_lane_r;
  ring_word_t       held_r;
  logic             clear_r;
  ring_addr_t       clear_addr_r;
  logic             row_active_r;
  logic       [2:0] pad_count_r;
  logic             read_last;
  logic             flush_r;
  logic             emit_row_r;
  logic             above_r;

  assign read_last = read_col_r == i_blocks_wide - 1'b1;
  assign word_read = reading_r && !flush_r && read_col_r[RING_LANE_W-1:0] == '0;

  always_ff @(posedge i_clk) begin
    if (i_row_start) begin
      flush_r    <= i_flush;
      emit_row_r <= i_emit;
      above_r    <= i_above;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r    <= 1'b0;
      data_valid_r <= 1'b0;
      clear_r      <= 1'b0;
    end else begin
      data_valid_r <= reading_r;
      clear_r      <= word_read;
      if (i_row_start) begin
        reading_r <= 1'b1;
      end else if (read_last) begin
        reading_r <= 1'b0;
      end
    end

    if (i_row_start) begin
      read_col_r  <= '0;
      read_addr_r <= ring_base(i_ring_row);
    end else if (reading_r) begin
      read_col_r <= read_col_r + 1'b1;
      if (word_read) read_addr_r <= read_addr_r + 1'b1;
    end
    data_lane_r  <= read_col_r[RING_LANE_W-1:0];
    clear_addr_r <= read_addr_r;
    if (data_valid_r && data_lane_r == '0) held_r <= i_ring_read_data;
  end

  // Look-ahead window, newest entry at the top. Four empty slots follow the
  // last entry of the row to push it to the bottom.
  slot_t  [WINDOW-1:0] window_r;
  entry_t              read_entry;
  logic                fresh_r;
  logic                shift;
  logic                pad;
  logic                row_end;

  assign pad     = row_active_r && !reading_r && !data_valid_r && pad_count_r != '0;
  assign shift   = data_valid_r || pad;
  assign row_end = fresh_r && row_active_r && !reading_r && !data_valid_r && pad_count_r == '0;

  // Entries left by an earlier job read as empty
  always_comb begin
    read_entry = data_lane_r == '0 ? i_ring_read_data[0] : held_r[data_lane_r];
    read_entry.valid = read_entry.valid && read_entry.tag == i_tag && !flush_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r <= 1'b0;
      pad_count_r  <= '0;
      fresh_r      <= 1'b0;
      window_r     <= '0;
    end else begin
      fresh_r <= shift;
      if (i_row_start) begin
        row_active_r <= 1'b1;
        pad_count_r  <= 3'(LOOKAHEAD);
        window_r     <= '0;
      end else begin
        if (row_end) row_active_r <= 1'b0;
        if (pad) pad_count_r <= pad_count_r - 1'b1;
        if (shift) begin
          window_r <= {{data_valid_r, read_entry}, window_r[WINDOW-1:1]};
        end
      end
    end
  end

  // Hole fill of the bottom entry
  entry_t                   left_r;
  logic                     left_valid_r;
  logic       [  RUN_W-1:0] empties_r;
  slot_t                    current;
  logic                     emit;
  logic                     found;
  logic       [  VEC_W-1:0] right_x;
  logic       [  VEC_W-1:0] right_y;
  logic                     right_wins;
  logic       [  RUN_W-1:0] ahead;
  logic       [  RUN_W-1:0] reach;
  logic       [  RUN_W-1:0] run;
  logic       [LOOKAHEAD:1] background;
  logic                     fill;
  logic       [  VEC_W-1:0] source_x;
  logic       [  VEC_W-1:0] source_y;
  logic       [DEPTH_W-1:0] right_key;
  logic       [DEPTH_W-1:0] left_key;
  row_entry_t               row_entry;

  assign current = window_r[0];
  assign emit    = fresh_r && current.exists;

  always_comb begin
    for (int k = 1; k <= LOOKAHEAD; k++) begin
      background[k] = i_depth_enable ? window_r[k].entry.depth > left_r.depth :
          window_r[k].entry.metric < left_r.metric;
    end

    found = 1'b0;
    right_x = '0;
    right_y = '0;
    right_key = '0;
    right_wins = 1'b0;
    ahead = '0;
    reach = '0;
    for (int k = LOOKAHEAD; k >= 1; k--) begin
      if (window_r[k].exists && window_r[k].entry.valid) begin
        found = 1'b1;
        right_x = window_r[k].entry.sx[VEC_W-1:0];
        right_y = window_r[k].entry.sy[VEC_W-1:0];
        right_key = entry_key(window_r[k].entry.depth, window_r[k].entry.metric, i_depth_enable);
        right_wins = !left_valid_r || background[k];
        ahead = RUN_W'(k);
      end
    end
    for (int k = 1; k <= LOOKAHEAD; k++) begin
      reach = reach + RUN_W'(window_r[k].exists);
    end

    // A hole that runs off the row end takes its left neighbour only
    if (found) begin
      run  = empties_r + ahead;
      fill = run <= RUN_W'(MAX_FILL);
    end else begin
      run  = empties_r + reach + 1'b1;
      fill = left_valid_r && run <= RUN_W'(MAX_FILL);
    end
    left_key  = entry_key(left_r.depth, left_r.metric, i_depth_enable);
    source_x  = (found && right_wins) ? right_x : left_r.sx[VEC_W-1:0];
    source_y  = (found && right_wins) ? right_y : left_r.sy[VEC_W-1:0];

    row_entry = '0;
    if (current.entry.valid) begin
      row_entry.present = 1'b1;
      row_entry.key = entry_key(current.entry.depth, current.entry.metric, i_depth_enable);
      row_entry.sy = current.entry.sy[VEC_W-1:0];
      row_entry.sx = current.entry.sx[VEC_W-1:0];
    end else if (fill) begin
      row_entry.present = 1'b1;
      row_entry.filled = 1'b1;
      row_entry.key = (found && right_wins) ? right_key : left_key;
      row_entry.sy = source_y;
      row_entry.sx = source_x;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_start) begin
      left_valid_r <= 1'b0;
      empties_r    <= '0;
    end else if (emit) begin
      if (current.entry.valid) begin
        left_r       <= current.entry;
        left_valid_r <= 1'b1;
        empties_r    <= '0;
      end else if (empties_r <= RUN_W'(MAX_FILL)) begin
        empties_r <= empties_r + 1'b1;
      end
    end
  end

  // Row buffer, read for the column as it leaves the row fill and written
  // back a cycle later, so a read never meets the write of its own column
  logic       entry_valid_r;
  row_entry_t entry_r;
  logic       entry_last_r;
  block_t     entry_col_r;
  logic       below_valid_r;
  row_entry_t below_r;
  logic       below_last_r;
  block_t     below_col_r;
  row_pair_t  pair_read;
  row_pair_t  pair_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
      below_valid_r <= 1'b0;
    end else begin
      entry_valid_r <= emit;
      below_valid_r <= entry_valid_r;
    end
    entry_r      <= row_entry;
    entry_last_r <= row_end;
    if (i_row_start) begin
      entry_col_r <= '0;
    end else if (entry_valid_r) begin
      entry_col_r <= entry_col_r + 1'b1;
    end
    below_r      <= entry_r;
    below_last_r <= entry_last_r;
    below_col_r  <= entry_col_r;
  end

  assign pair_write.emitted = below_r;
  assign pair_write.above   = pair_read.emitted;

  asw_ram_1r1w #(
      .WORDS(RING_COLS),
      .WIDTH($bits(row_pair_t))
  ) u_rows (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (entry_valid_r),
      .i_read_address (entry_col_r),
      .o_read_data    (pair_read),
      .i_write_enable (below_valid_r && !flush_r),
      .i_write_address(below_col_r),
      .i_write_data   (pair_write)
  );

  // Fill between rows of the emitted row. An entry that its row fill left
  // empty takes the farther or slower of its neighbours above and below,
  // the upper one on a tie.
  row_entry_t        middle;
  row_entry_t        upper;
  row_entry_t        lower;
  logic              lower_wins;
  logic       [31:0] word;

  always_comb begin
    middle = pair_read.emitted;
    upper = pair_read.above;
    upper.present = upper.present && above_r;
    lower = below_r;
    lower.present = lower.present && !flush_r;
    lower_wins = !upper.present || (i_depth_enable ? lower.key > upper.key : lower.key < upper.key);

    if (middle.present) begin
      word = {middle.filled ? FLAG_FILLED : FLAG_SPLAT, middle.sy, middle.sx};
    end else if (lower.present && lower_wins) begin
      word = {FLAG_FILLED, lower.sy, lower.sx};
    end else if (upper.present) begin
      word = {FLAG_FILLED, upper.sy, upper.sx};
    end else begin
      word = {FLAG_EMPTY, 24'h0};
    end
  end

  // Words into beats, beats into bursts
  logic                     word_valid_r;
  logic     [         31:0] word_r;
  logic                     word_last_r;
  block_t                   word_col_r;
  beat_t                    beat_data_r;
  logic     [VEC_WORDS-1:0] beat_mask_r;
  logic     [    LEN_W-1:0] burst_beats_r;
  addr_t                    burst_addr_r;
  logic                     beat_push_r;
  wr_beat_t                 beat_r;
  logic                     burst_push_r;
  burst_t                   burst_r;
  logic                     done_r;
  logic                     beat_full;
  beat_t                    beat_data;
  logic     [VEC_WORDS-1:0] beat_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= below_valid_r;
    end
    word_r      <= word;
    word_last_r <= below_last_r;
    if (i_row_start) begin
      word_col_r <= '0;
    end else if (word_valid_r) begin
      word_col_r <= word_col_r + 1'b1;
    end
  end

  assign beat_full = word_col_r[2:0] == 3'd7 || word_last_r;

  always_comb begin
    beat_data = beat_data_r;
    beat_mask = beat_mask_r;
    beat_data[32*word_col_r[2:0]+:32] = word_r;
    beat_mask[word_col_r[2:0]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_push_r  <= 1'b0;
      burst_push_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      beat_push_r <= emit_row_r && word_valid_r && beat_full;
      burst_push_r <= emit_row_r && word_valid_r && beat_full &&
          (burst_beats_r == LEN_W'(MAX_BEATS - 1) || word_last_r);
      done_r <= word_valid_r && word_last_r;
    end

    if (i_row_start || (word_valid_r && beat_full)) begin
      beat_data_r <= '0;
      beat_mask_r <= '0;
    end else if (word_valid_r) begin
      beat_data_r <= beat_data;
      beat_mask_r <= beat_mask;
    end

    if (word_valid_r && beat_full) begin
      beat_r.data <= beat_data;
      beat_r.last <= burst_beats_r == LEN_W'(MAX_BEATS - 1) || word_last_r;
      for (int w = 0; w < VEC_WORDS; w++) begin
        beat_r.strobe[WORD_BYTES*w+:WORD_BYTES] <= {WORD_BYTES{beat_mask[w]}};
      end
      burst_r.ctx    <= i_ctx;
      burst_r.addr   <= burst_addr_r;
      burst_r.len    <= burst_beats_r;
      burst_r.record <= i_record;
    end

    if (i_row_start) begin
      burst_beats_r <= '0;
      burst_addr_r  <= i_row_addr;
    end else if (word_valid_r && beat_full) begin
      burst_beats_r <= burst_beats_r + 1'b1;
      if (burst_beats_r == LEN_W'(MAX_BEATS - 1)) begin
        burst_addr_r <= next_burst(burst_addr_r);
      end
    end
  end

  logic unused_fill;
  assign unused_fill = ^{left_r.valid, left_r.tag, middle.key, upper.filled, lower.filled};

  // Outputs
  assign o_ring_read = word_read;
  assign o_ring_read_address = read_addr_r;
  assign o_ring_write = clear_r;
  assign o_ring_write_address = clear_addr_r;
  assign o_beat_push = beat_push_r;
  assign o_beat = beat_r;
  assign o_burst_push = burst_push_r;
  assign o_burst = burst_r;
  assign o_row_done = done_r;
  assign o_idle = !(row_active_r || reading_r || data_valid_r || clear_r || entry_valid_r ||
      below_valid_r || word_valid_r || beat_push_r || done_r || i_row_start);

`ifndef SYNTHESIS
  // Checks
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_start |-> !row_active_r);

  a_row_fits_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reading_r |-> 32'(read_col_r) < RING_COLS);

  a_column_in_row_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_valid_r |-> 32'(entry_col_r) < RING_COLS);

  a_burst_with_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_push |-> o_beat_push && o_beat.last);
`endif

endmodule
