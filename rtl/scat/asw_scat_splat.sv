// Splat pipeline of the vector scatter.
//
// Each source block is scaled by the phase, moved by its parallax to its
// destination entry and merged into the ring by a read-modify-write of the RAM
// word that holds it.
// The ring read is registered before the compare, so three earlier results
// can still be on their way to the RAM when a splat compares. We match word
// addresses at the read and take the newest of those words instead of the RAM
// data, which keeps one splat a clock for any collision pattern.
module asw_scat_splat
  import asw_pkg::*;
  import asw_scat_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic signed [PHASE_W-1:0] i_phase,
    input  logic                      i_depth_enable,
    input  job_tag_t                  i_tag,
    input  block_t                    i_blocks_wide,
    input  block_t                    i_blocks_high,
    input  block_t                    i_row,
    input  ring_row_t                 i_ring_row,
    input  logic                      i_job_start,
    input  logic                      i_block_valid,
    input  block_in_t                 i_block,
    input  parallax_t                 i_du,
    input  parallax_t                 i_dv,
    input  logic                      i_held,
    input  logic                      i_near,
    output logic        [       31:0] o_count_saturated,
    output logic        [       31:0] o_count_near,
    output logic                      o_ring_read,
    output ring_addr_t                o_ring_read_address,
    input  ring_word_t                i_ring_read_data,
    output logic                      o_ring_write,
    output ring_addr_t                o_ring_write_address,
    output ring_word_t                o_ring_write_data,
    output ring_row_t                 o_write_row,
    output logic                      o_idle
);

  localparam int ROUND_SCALE = 128;
  localparam int ROUND_BLOCK = 64;
  localparam int FORWARDS = 3;

  localparam int PHASE_SPLIT = 5;

  // Only vx = -2048 at phase -256 scales to +2048, which is held at 2047
  localparam logic signed [VEC_W-1:0] VEC_MIN = {1'b1, {(VEC_W - 1) {1'b0}}};
  localparam logic signed [PHASE_W-1:0] PHASE_MIN = -PHASE_W'(256);
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = SCALED_W'(2047);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [VEC_W+PHASE_SPLIT:0] partial_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [ROW_W:0] position_t;

  // Multiply in two partial products, split at phase bit PHASE_SPLIT
  logic                                  product_valid_r;
  partial_t                              low_x_r;
  partial_t                              high_x_r;
  partial_t                              low_y_r;
  partial_t                              high_y_r;
  logic                                  hold_x_r;
  logic                                  hold_y_r;
  logic        [            DEPTH_W-1:0] product_depth_r;
  block_t                                product_bx_r;
  parallax_t                             product_du_r;
  parallax_t                             product_dv_r;
  logic                                  product_held_r;
  logic                                  product_near_r;
  logic signed [          PHASE_SPLIT:0] phase_low;
  logic signed [PHASE_W-PHASE_SPLIT-1:0] phase_high;

  assign phase_low  = {1'b0, i_phase[PHASE_SPLIT-1:0]};
  assign phase_high = i_phase[PHASE_W-1:PHASE_SPLIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= 1'b0;
    end else begin
      product_valid_r <= i_block_valid;
    end
    low_x_r         <= partial_t'(i_block.vx) * partial_t'(phase_low);
    high_x_r        <= partial_t'(i_block.vx) * partial_t'(phase_high);
    low_y_r         <= partial_t'(i_block.vy) * partial_t'(phase_low);
    high_y_r        <= partial_t'(i_block.vy) * partial_t'(phase_high);
    hold_x_r        <= i_phase == PHASE_MIN && i_block.vx == VEC_MIN;
    hold_y_r        <= i_phase == PHASE_MIN && i_block.vy == VEC_MIN;
    product_depth_r <= i_block.depth;
    product_bx_r    <= i_block.bx;
    product_du_r    <= i_du;
    product_dv_r    <= i_dv;
    product_held_r  <= i_held;
    product_near_r  <= i_near;
  end

  // Sum and round to the scaled vector
  logic                    scaled_valid_r;
  scaled_t                 sx_r;
  scaled_t                 sy_r;
  logic      [DEPTH_W-1:0] scaled_depth_r;
  block_t                  scaled_bx_r;
  parallax_t               scaled_du_r;
  parallax_t               scaled_dv_r;
  logic                    scaled_held_r;
  logic                    scaled_near_r;
  product_t                product_x;
  product_t                product_y;

  assign product_x = (product_t'(high_x_r) <<< PHASE_SPLIT) + product_t'(low_x_r);
  assign product_y = (product_t'(high_y_r) <<< PHASE_SPLIT) + product_t'(low_y_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scaled_valid_r <= 1'b0;
    end else begin
      scaled_valid_r <= product_valid_r;
    end
    sx_r <= hold_x_r ? SCALED_MAX : scaled_t'((product_x + product_t'(ROUND_SCALE)) >>> 8);
    sy_r <= hold_y_r ? SCALED_MAX : scaled_t'((product_y + product_t'(ROUND_SCALE)) >>> 8);
    scaled_depth_r <= product_depth_r;
    scaled_bx_r <= product_bx_r;
    scaled_du_r <= product_du_r;
    scaled_dv_r <= product_dv_r;
    scaled_held_r <= product_held_r;
    scaled_near_r <= product_near_r;
  end

  // Displacement, the scaled vector plus the parallax, clamped to the vector range. A near
  // block goes no further.
  typedef logic signed [SCALED_W+1:0] sum_t;

  localparam sum_t DISPLACEMENT_MIN = -sum_t'(2048);
  localparam sum_t DISPLACEMENT_MAX = sum_t'(2047);

  logic                  moved_valid_r;
  scaled_t               dx_r;
  scaled_t               dy_r;
  logic    [DEPTH_W-1:0] moved_depth_r;
  block_t                moved_bx_r;
  logic    [       31:0] saturated_r;
  logic    [       31:0] near_r;
  sum_t                  sum_x;
  sum_t                  sum_y;
  logic                  clamp_x;
  logic                  clamp_y;

  assign sum_x   = sum_t'(sx_r) + sum_t'(scaled_du_r);
  assign sum_y   = sum_t'(sy_r) + sum_t'(scaled_dv_r);
  assign clamp_x = sum_x < DISPLACEMENT_MIN || sum_x > DISPLACEMENT_MAX;
  assign clamp_y = sum_y < DISPLACEMENT_MIN || sum_y > DISPLACEMENT_MAX;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_valid_r <= 1'b0;
    end else begin
      moved_valid_r <= scaled_valid_r && !scaled_near_r;
    end
    dx_r <= sum_x < DISPLACEMENT_MIN ? -scaled_t'(2048) : sum_x > DISPLACEMENT_MAX ?
        scaled_t'(2047) : scaled_t'(sum_x);
    dy_r <= sum_y < DISPLACEMENT_MIN ? -scaled_t'(2048) : sum_y > DISPLACEMENT_MAX ?
        scaled_t'(2047) : scaled_t'(sum_y);
    moved_depth_r <= scaled_depth_r;
    moved_bx_r <= scaled_bx_r;
  end

  // Saturated and near blocks of the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      saturated_r <= '0;
      near_r      <= '0;
    end else if (scaled_valid_r) begin
      if (scaled_near_r) begin
        near_r <= near_r + 1'b1;
      end else if (scaled_held_r || clamp_x || clamp_y) begin
        saturated_r <= saturated_r + 1'b1;
      end
    end
  end

  // Block offsets and motion metric
  logic                   offset_valid_r;
  offset_t                offset_x_r;
  offset_t                offset_y_r;
  entry_t                 offset_entry_r;
  block_t                 offset_bx_r;
  logic    [METRIC_W-1:0] abs_x;
  logic    [METRIC_W-1:0] abs_y;

  assign abs_x = dx_r[SCALED_W-1] ? METRIC_W'(-dx_r) : METRIC_W'(dx_r);
  assign abs_y = dy_r[SCALED_W-1] ? METRIC_W'(-dy_r) : METRIC_W'(dy_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_valid_r <= 1'b0;
    end else begin
      offset_valid_r <= moved_valid_r;
    end
    offset_x_r            <= offset_t'((scaled_t'(dx_r) + scaled_t'(ROUND_BLOCK)) >>> 7);
    offset_y_r            <= offset_t'((scaled_t'(dy_r) + scaled_t'(ROUND_BLOCK)) >>> 7);
    offset_entry_r.valid  <= 1'b1;
    offset_entry_r.tag    <= i_tag;
    offset_entry_r.depth  <= moved_depth_r;
    offset_entry_r.metric <= abs_x + abs_y;
    offset_entry_r.sx     <= dx_r;
    offset_entry_r.sy     <= dy_r;
    offset_bx_r           <= moved_bx_r;
  end

  // Destination entry, dropped outside the field
  position_t                    dest_x;
  position_t                    dest_y;
  logic signed [RING_ROW_W+1:0] ring_sum;
  logic                         in_field;
  logic                         place_valid_r;
  ring_row_t                    place_row_r;
  block_t                       place_col_r;
  entry_t                       place_entry_r;

  assign dest_x = position_t'(offset_bx_r) + position_t'(offset_x_r);
  assign dest_y = position_t'(i_row) + position_t'(offset_y_r);
  assign ring_sum = (RING_ROW_W + 2)'(i_ring_row) + (RING_ROW_W + 2)'(offset_y_r);
  assign in_field = dest_x >= 0 && dest_x < position_t'(i_blocks_wide) &&
      dest_y >= 0 && dest_y < position_t'(i_blocks_high);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= 1'b0;
    end else begin
      place_valid_r <= offset_valid_r && in_field;
    end
    if (ring_sum < 0) begin
      place_row_r <= ring_row_t'(ring_sum + (RING_ROW_W + 2)'(RING_ROWS));
    end else if (ring_sum >= (RING_ROW_W + 2)'(RING_ROWS)) begin
      place_row_r <= ring_row_t'(ring_sum - (RING_ROW_W + 2)'(RING_ROWS));
    end else begin
      place_row_r <= ring_row_t'(ring_sum);
    end
    place_col_r   <= block_t'(dest_x);
    place_entry_r <= offset_entry_r;
  end

  // Read stage
  logic       read_valid_r;
  ring_addr_t read_addr_r;
  ring_lane_t read_lane_r;
  ring_row_t  read_row_r;
  entry_t     read_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= place_valid_r;
    end
    read_addr_r  <= ring_base(place_row_r) + ring_addr_t'(place_col_r[BLOCK_W-1:RING_LANE_W]);
    read_lane_r  <= place_col_r[RING_LANE_W-1:0];
    read_row_r   <= place_row_r;
    read_entry_r <= place_entry_r;
  end

  // Load stage: RAM data arrives and is registered
  logic                      load_valid_r;
  ring_addr_t                load_addr_r;
  ring_lane_t                load_lane_r;
  ring_row_t                 load_row_r;
  entry_t                    load_entry_r;
  logic       [FORWARDS-1:0] load_match_r;

  logic                      compare_valid_r;
  ring_addr_t                compare_addr_r;
  ring_lane_t                compare_lane_r;
  ring_row_t                 compare_row_r;
  entry_t                    compare_entry_r;
  logic       [FORWARDS-1:0] compare_match_r;
  ring_word_t                compare_ram_r;

  logic                      write_valid_r;
  ring_addr_t                write_addr_r;
  ring_lane_t                write_lane_r;
  ring_row_t                 write_row_r;
  ring_word_t                write_word_r;

  ring_word_t [FORWARDS-2:0] history_word_r;

  logic       [FORWARDS-1:0] read_match;

  // Newest first: the splat one, two and three ahead of this one
  assign read_match[0] = load_valid_r && load_addr_r == read_addr_r;
  assign read_match[1] = compare_valid_r && compare_addr_r == read_addr_r;
  assign read_match[2] = write_valid_r && write_addr_r == read_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r    <= 1'b0;
      compare_valid_r <= 1'b0;
    end else begin
      load_valid_r    <= read_valid_r;
      compare_valid_r <= load_valid_r;
    end
    load_addr_r     <= read_addr_r;
    load_lane_r     <= read_lane_r;
    load_row_r      <= read_row_r;
    load_entry_r    <= read_entry_r;
    load_match_r    <= read_valid_r ? read_match : '0;
    compare_addr_r  <= load_addr_r;
    compare_lane_r  <= load_lane_r;
    compare_row_r   <= load_row_r;
    compare_entry_r <= load_entry_r;
    compare_match_r <= load_match_r;
    compare_ram_r   <= i_ring_read_data;
  end

  // Compare and merge. An entry left by an earlier job counts as empty, also
  // in a forwarded word, which carries the other entries back unchanged.
  ring_word_t                resident_word;
  ring_word_t                merged_word;
  logic                      resident_live;
  logic       [ DEPTH_W-1:0] resident_depth;
  logic       [METRIC_W-1:0] resident_metric;

  always_comb begin
    if (compare_match_r[0]) begin
      resident_word = write_word_r;
    end else if (compare_match_r[1]) begin
      resident_word = history_word_r[0];
    end else if (compare_match_r[2]) begin
      resident_word = history_word_r[1];
    end else begin
      resident_word = compare_ram_r;
    end
    resident_live = resident_word[compare_lane_r].valid
        && resident_word[compare_lane_r].tag == i_tag;
    resident_depth = resident_word[compare_lane_r].depth;
    resident_metric = resident_word[compare_lane_r].metric;
    merged_word = resident_word;
    if (splat_wins(
            compare_entry_r.depth,
            compare_entry_r.metric,
            resident_live,
            resident_depth,
            resident_metric,
            i_depth_enable
        )) begin
      merged_word[compare_lane_r] = compare_entry_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= compare_valid_r;
    end
    write_addr_r   <= compare_addr_r;
    write_lane_r   <= compare_lane_r;
    write_row_r    <= compare_row_r;
    write_word_r   <= merged_word;
    history_word_r <= {history_word_r[FORWARDS-3:0], write_word_r};
  end

  // Ring ports. A read of the word written in the same cycle is not allowed,
  // and its value comes from the forward anyway.
  assign o_ring_read = read_valid_r && !read_match[2];
  assign o_ring_read_address = read_addr_r;
  assign o_ring_write = write_valid_r;
  assign o_ring_write_address = write_addr_r;
  assign o_ring_write_data = write_word_r;
  assign o_write_row = write_row_r;
  assign o_count_saturated = saturated_r;
  assign o_count_near = near_r;
  assign o_idle = !(product_valid_r || scaled_valid_r || moved_valid_r || offset_valid_r ||
      place_valid_r ||
      read_valid_r || load_valid_r || compare_valid_r || write_valid_r || i_block_valid);

`ifndef SYNTHESIS
  // Checks
  a_scaled_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_valid_r |-> offset_entry_r.sx >= -2048 && offset_entry_r.sx <= 2047
      && offset_entry_r.sy >= -2048 && offset_entry_r.sy <= 2047);

  a_offset_within_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_valid_r |-> 32'(offset_y_r) >= -REACH && 32'(offset_y_r) <= REACH);

  a_column_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r |-> 32'(place_col_r) < RING_COLS && 32'(place_row_r) < RING_ROWS);

  a_written_entry_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r |-> write_word_r[write_lane_r].valid && write_word_r[write_lane_r].tag == i_tag);
`endif

endmodule
