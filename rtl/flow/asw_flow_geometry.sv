// Level geometry of a flow job and the addresses of one block row. Sizes,
// pitches and offsets of all four levels follow the descriptor over a few
// cycles, and the row's addresses follow the level and row within six.
module asw_flow_geometry
  import asw_pkg::*;
  import asw_flow_pkg::*;
(
    input  logic                             i_clk,
    input  flow_job_t                        i_job,
    input  logic         [              1:0] i_level,
    input  block_index_t                     i_row,
    output level_dim_t                       o_width,
    output level_dim_t                       o_height,
    output block_index_t                     o_blocks_wide,
    output block_index_t                     o_blocks_high,
    output block_index_t                     o_coarse_blocks_wide,
    output logic         [LEVEL_PITCH_W-1:0] o_pitch,
    output addr_t                            o_i_base,
    output addr_t                            o_j_base,
    output addr_t                            o_out_base,
    output addr_t                            o_coarse_a_addr,
    output addr_t                            o_coarse_b_addr
);

  // Level geometry: sizes, pitches and offsets of all four levels
  level_dim_t [FLOW_LEVELS-1:0] width_r;
  level_dim_t [FLOW_LEVELS-1:0] height_r;
  block_index_t [FLOW_LEVELS-1:0] blocks_wide_r;
  block_index_t [FLOW_LEVELS-1:0] blocks_high_r;
  logic [FLOW_LEVELS-1:0][5:0] pyramid_pitch_r;
  logic [FLOW_LEVELS-1:0][8:0] pyramid_rows_r;
  logic [FLOW_LEVELS-1:0][2:0] scratch_pitch_r;
  logic [FLOW_LEVELS-1:0][15:0] pyramid_size_r;
  logic [FLOW_LEVELS-1:0][11:0] scratch_size_r;
  logic [FLOW_LEVELS-1:0][17:0] pyramid_offset_r;
  logic [FLOW_LEVELS-1:0][12:0] scratch_offset_r;

  always_ff @(posedge i_clk) begin
    width_r[0]  <= level_dim_t'(i_job.width);
    height_r[0] <= level_dim_t'(i_job.height);
    for (int level = 1; level < FLOW_LEVELS; level++) begin
      width_r[level]  <= level_dim_t'((i_job.width + (COORD_W'(1) << level) - 1'b1) >> level);
      height_r[level] <= level_dim_t'((i_job.height + (COORD_W'(1) << level) - 1'b1) >> level);
    end
    for (int level = 0; level < FLOW_LEVELS; level++) begin
      blocks_wide_r[level]   <= block_index_t'((width_r[level] + level_dim_t'(3)) >> 2);
      blocks_high_r[level]   <= block_index_t'((height_r[level] + level_dim_t'(3)) >> 2);
      pyramid_pitch_r[level] <= 6'((width_r[level] + level_dim_t'(31)) >> 5);
      pyramid_rows_r[level]  <= 9'((height_r[level] + level_dim_t'(7)) >> 3);
      scratch_pitch_r[level] <= 3'((blocks_wide_r[level] + block_index_t'(63)) >> 6);
      pyramid_size_r[level]  <= 16'(pyramid_pitch_r[level]) * 16'(pyramid_rows_r[level]);
      scratch_size_r[level]  <= 12'(scratch_pitch_r[level]) * 12'(blocks_high_r[level]);
    end
    pyramid_offset_r[0] <= '0;
    scratch_offset_r[0] <= '0;
    scratch_offset_r[1] <= '0;
    for (int level = 1; level < FLOW_LEVELS; level++) begin
      pyramid_offset_r[level] <= pyramid_offset_r[level-1] + 18'(pyramid_size_r[level-1]);
    end
    for (int level = 2; level < FLOW_LEVELS; level++) begin
      scratch_offset_r[level] <= scratch_offset_r[level-1] + 13'(scratch_size_r[level-1]);
    end
  end

  // Addresses of the row
  logic         [1:0] coarse_level;
  block_index_t       coarse_high;
  block_index_t       coarse_middle;
  block_index_t       coarse_other;

  assign coarse_level  = i_level + 1'b1;
  assign coarse_high   = blocks_high_r[coarse_level];
  assign coarse_middle = i_row >> 1;
  always_comb begin
    if (!i_row[0]) begin
      coarse_other = coarse_middle == '0 ? '0 : coarse_middle - 1'b1;
    end else begin
      coarse_other = coarse_middle + 1'b1 < coarse_high ? coarse_middle + 1'b1 : coarse_middle;
    end
  end

  addr_t               i_base_r;
  addr_t               j_base_r;
  logic         [31:0] field_pitch_r;
  block_index_t        row_product_r;
  logic         [40:0] field_offset;
  logic         [12:0] scratch_row_r;
  logic         [12:0] coarse_a_row_r;
  logic         [12:0] coarse_b_row_r;
  addr_t               out_base_r;
  addr_t               coarse_a_addr_r;
  addr_t               coarse_b_addr_r;

  asw_flow_mul #(
      .A_W(32),
      .B_W(BLOCK_INDEX_W)
  ) u_mul_field_row (
      .i_clk    (i_clk),
      .i_a      (field_pitch_r),
      .i_b      (row_product_r),
      .o_product(field_offset)
  );

  always_ff @(posedge i_clk) begin
    field_pitch_r <= i_job.field_pitch;
    row_product_r <= i_row;
    i_base_r <= i_job.new_pyramid_base + ADDR_W'({pyramid_offset_r[i_level], 8'h00});
    j_base_r <= i_job.old_pyramid_base + ADDR_W'({pyramid_offset_r[i_level], 8'h00});
    scratch_row_r <= scratch_offset_r[i_level] + 13'(i_row) * 13'(scratch_pitch_r[i_level]);
    coarse_a_row_r <= scratch_offset_r[coarse_level]
        + 13'(coarse_middle) * 13'(scratch_pitch_r[coarse_level]);
    coarse_b_row_r <= scratch_offset_r[coarse_level]
        + 13'(coarse_other) * 13'(scratch_pitch_r[coarse_level]);
    out_base_r <= (i_level == '0) ? i_job.field_base + ADDR_W'(field_offset)
        : i_job.scratch_base + ADDR_W'({scratch_row_r, 8'h00});
    coarse_a_addr_r <= i_job.scratch_base + ADDR_W'({coarse_a_row_r, 8'h00});
    coarse_b_addr_r <= i_job.scratch_base + ADDR_W'({coarse_b_row_r, 8'h00});
  end

  assign o_width = width_r[i_level];
  assign o_height = height_r[i_level];
  assign o_blocks_wide = blocks_wide_r[i_level];
  assign o_blocks_high = blocks_high_r[i_level];
  assign o_coarse_blocks_wide = blocks_wide_r[coarse_level];
  assign o_pitch = LEVEL_PITCH_W'({pyramid_pitch_r[i_level], 8'h00});
  assign o_i_base = i_base_r;
  assign o_j_base = j_base_r;
  assign o_out_base = out_base_r;
  assign o_coarse_a_addr = coarse_a_addr_r;
  assign o_coarse_b_addr = coarse_b_addr_r;

  logic unused;
  assign unused = ^{field_offset[40], i_job.top_level};

endmodule
