// Block coordinates of the vector lookup. Each lane reads the blocks at
// columns clamp(bx) and clamp(bx + 1) and rows clamp(by) and clamp(by + 1), so
// no read leaves the field. We also find the 3x3-block window that holds all
// lanes of the beat. A beat that does not fit is looked up lane by lane later.
module asw_warp_vec_prep
  import asw_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_advance,
    input  slot_info_t [NUM_SLOTS-1:0] i_slot_info,
    input  logic                       i_valid,
    input  beat_meta_t                 i_meta,
    input  pos_t       [    LANES-1:0] i_px,
    input  pos_t       [    LANES-1:0] i_py,
    output logic                       o_valid,
    output vec_beat_t                  o_beat
);

  localparam int CENTER = 1024;
  localparam int BLOCK_SHIFT = 11;
  localparam int INDEX_W = POS_W - BLOCK_SHIFT + 1;

  typedef logic signed [INDEX_W-1:0] index_t;

  // First block of one axis and whether the second differs
  function automatic logic [BLOCK_W:0] clamp_corner(pos_t position, block_t blocks);
    logic signed [POS_W:0] centered;
    index_t                index;
    centered = (POS_W + 1)'(position) - (POS_W + 1)'(CENTER);
    index    = INDEX_W'(centered >>> BLOCK_SHIFT);
    if (index < 0) return '0;
    if (index >= index_t'({1'b0, blocks}) - 1) return {blocks - 1'b1, 1'b0};
    return {block_t'(index), 1'b1};
  endfunction

  // Clamped corners per lane
  logic                   valid_v1_r;
  beat_meta_t             meta_v1_r;
  pos_t       [LANES-1:0] px_v1_r;
  pos_t       [LANES-1:0] py_v1_r;
  logic                   zero_v1_r;
  block_t     [LANES-1:0] col_v1_r;
  block_t     [LANES-1:0] row_v1_r;
  logic       [LANES-1:0] col_step_v1_r;
  logic       [LANES-1:0] row_step_v1_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      meta_v1_r <= i_meta;
      px_v1_r   <= i_px;
      py_v1_r   <= i_py;
      zero_v1_r <= i_slot_info[i_meta.slot].zero_field;
      for (int l = 0; l < LANES; l++) begin
        {col_v1_r[l], col_step_v1_r[l]} <= clamp_corner(
            i_px[l], i_slot_info[i_meta.slot].blocks_wide
        );
        {row_v1_r[l], row_step_v1_r[l]} <= clamp_corner(
            i_py[l], i_slot_info[i_meta.slot].blocks_high
        );
      end
    end
  end

  // Window over the valid lanes
  logic                   valid_v2_r;
  beat_meta_t             meta_v2_r;
  pos_t       [LANES-1:0] px_v2_r;
  pos_t       [LANES-1:0] py_v2_r;
  logic                   zero_v2_r;
  block_t     [LANES-1:0] col_v2_r;
  block_t     [LANES-1:0] row_v2_r;
  logic       [LANES-1:0] col_step_v2_r;
  logic       [LANES-1:0] row_step_v2_r;
  block_t                 col_min_v2_r;
  block_t                 col_max_v2_r;
  block_t                 row_min_v2_r;
  block_t                 row_max_v2_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      block_t col_min;
      block_t col_max;
      block_t row_min;
      block_t row_max;
      col_min = col_v1_r[0];
      col_max = col_v1_r[0] + block_t'(col_step_v1_r[0]);
      row_min = row_v1_r[0];
      row_max = row_v1_r[0] + block_t'(row_step_v1_r[0]);
      for (int l = 1; l < LANES; l++) begin
        if (meta_v1_r.lane_valid[l]) begin
          if (col_v1_r[l] < col_min) col_min = col_v1_r[l];
          if (col_v1_r[l] + block_t'(col_step_v1_r[l]) > col_max) begin
            col_max = col_v1_r[l] + block_t'(col_step_v1_r[l]);
          end
          if (row_v1_r[l] < row_min) row_min = row_v1_r[l];
          if (row_v1_r[l] + block_t'(row_step_v1_r[l]) > row_max) begin
            row_max = row_v1_r[l] + block_t'(row_step_v1_r[l]);
          end
        end
      end
      meta_v2_r     <= meta_v1_r;
      px_v2_r       <= px_v1_r;
      py_v2_r       <= py_v1_r;
      zero_v2_r     <= zero_v1_r;
      col_v2_r      <= col_v1_r;
      row_v2_r      <= row_v1_r;
      col_step_v2_r <= col_step_v1_r;
      row_step_v2_r <= row_step_v1_r;
      col_min_v2_r  <= col_min;
      col_max_v2_r  <= col_max;
      row_min_v2_r  <= row_min;
      row_max_v2_r  <= row_max;
    end
  end

  // Fit test and offsets inside the window
  logic      valid_v3_r;
  vec_beat_t beat_v3_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      beat_v3_r.meta <= meta_v2_r;
      beat_v3_r.px <= px_v2_r;
      beat_v3_r.py <= py_v2_r;
      beat_v3_r.zero <= zero_v2_r;
      beat_v3_r.fits    <= col_max_v2_r - col_min_v2_r < block_t'(WINDOW)
          && row_max_v2_r - row_min_v2_r < block_t'(WINDOW);
      beat_v3_r.col_min <= col_min_v2_r;
      beat_v3_r.col_max <= col_max_v2_r;
      beat_v3_r.row_min <= row_min_v2_r;
      beat_v3_r.row_max <= row_max_v2_r;
      for (int l = 0; l < LANES; l++) begin
        beat_v3_r.blocks[l].col        <= col_v2_r[l];
        beat_v3_r.blocks[l].col_step   <= col_step_v2_r[l];
        beat_v3_r.blocks[l].row        <= row_v2_r[l];
        beat_v3_r.blocks[l].row_step   <= row_step_v2_r[l];
        beat_v3_r.blocks[l].col_offset <= 2'(col_v2_r[l] - col_min_v2_r);
        beat_v3_r.blocks[l].row_offset <= 2'(row_v2_r[l] - row_min_v2_r);
      end
    end
  end

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_v1_r <= 1'b0;
      valid_v2_r <= 1'b0;
      valid_v3_r <= 1'b0;
    end else if (i_advance) begin
      valid_v1_r <= i_valid;
      valid_v2_r <= valid_v1_r;
      valid_v3_r <= valid_v2_r;
    end
  end

  assign o_valid = valid_v3_r;
  assign o_beat  = beat_v3_r;

`ifndef SYNTHESIS
  // Checks
  a_window_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_v2_r |-> col_min_v2_r <= col_max_v2_r && row_min_v2_r <= row_max_v2_r);

  a_window_in_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_v3_r |-> beat_v3_r.col_max < i_slot_info[beat_v3_r.meta.slot].blocks_wide
      && beat_v3_r.row_max < i_slot_info[beat_v3_r.meta.slot].blocks_high);
`endif

endmodule
