// Data stage of the vector cache. Passes wait in a FIFO deep enough for the
// read latency until all their lines have landed, then read the 3x3-block
// window in one cycle from 16 banks (row group x block column mod 4) and
// interpolate each lane with the constant weight table. Passes of a beat that
// was split lane by lane are merged before the beat moves on.
module asw_warp_vec_data
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_advance,
    input  logic                                                i_pass_valid,
    output logic                                                o_pass_ready,
    input  vec_pass_t                                           i_pass,
    input  logic       [     GROUPS-1:0][LINES-1:0]             i_line_busy,
    input  logic       [     GROUPS-1:0][LINES-1:0]             i_line_bad,
    output logic                                                o_release_valid,
    output logic       [     GROUPS-1:0][      1:0]             o_release_used,
    output logic       [     GROUPS-1:0][      1:0][LINE_W-1:0] o_release_line,
    input  logic                                                i_fill_valid,
    input  logic       [    GROUP_W-1:0]                        i_fill_group,
    input  logic       [BANK_ADDR_W-1:0]                        i_fill_address,
    input  beat_t                                               i_fill_data,
    output logic                                                o_valid,
    output beat_meta_t                                          o_meta,
    output pos_t       [      LANES-1:0]                        o_px,
    output pos_t       [      LANES-1:0]                        o_py,
    output shift_t     [      LANES-1:0]                        o_vx,
    output shift_t     [      LANES-1:0]                        o_vy
);

  localparam int COUNT_W = $clog2(VEC_FIFO_DEPTH + 1);
  localparam int WORD_W = 32;
  localparam int VECTOR_W = 2 * VEC_W;
  localparam int PRODUCT_W = VEC_W + WEIGHT_W;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int CORNERS = 4;
  localparam int ROUND = 8;
  localparam int SEG_SHIFT = 6;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [VECTOR_W-1:0] vector_t;

  // Pass FIFO covering the read latency
  logic                    head_valid;
  logic                    head_ready;
  logic                    pop;
  vec_pass_t               head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the registered ready of the FIFO is used
  logic      [COUNT_W-1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  asw_fifo_ram #(
      .WIDTH($bits(vec_pass_t)),
      .DEPTH(VEC_FIFO_DEPTH)
  ) u_pass_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_pass_valid),
      .o_in_ready (o_pass_ready),
      .i_in_data  (i_pass),
      .o_out_valid(head_valid),
      .i_out_ready(pop),
      .o_out_data (head),
      .o_count    (head_count)
  );

  // A pass leaves once every line it names has been filled. A line whose read
  // failed holds no data, and we give its passes a zero vector so that nothing
  // undefined reaches the tile cache.
  logic head_bad;

  always_comb begin
    head_ready = 1'b1;
    head_bad   = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < 2; h++) begin
        if (head.line_used[g][h] && i_line_busy[g][head.line[g][h]]) head_ready = 1'b0;
        if (head.line_used[g][h] && i_line_bad[g][head.line[g][h]]) head_bad = 1'b1;
      end
    end
  end

  assign pop             = head_valid && head_ready && i_advance;
  assign o_release_valid = pop;
  assign o_release_used  = head.line_used;
  assign o_release_line  = head.line;

  // Bank addresses, window column i sits in bank (col + i) mod 4
  logic [GROUPS-1:0][BANKS-1:0]                  read_enable;
  logic [GROUPS-1:0][BANKS-1:0][BANK_ADDR_W-1:0] read_address;
  logic [ BANKS-1:0]                             bank_half;

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      logic   [1:0] column;
      /* verilator lint_off UNUSEDSIGNAL */
      // The bank is known, the column inside it is not needed
      block_t       col;
      /* verilator lint_on UNUSEDSIGNAL */
      logic         high;
      column       = 2'(k) - head.window_col[1:0];
      col          = head.window_col + block_t'(column);
      high         = col[BLOCK_W-1:SEG_SHIFT] != head.window_col[BLOCK_W-1:SEG_SHIFT];
      bank_half[k] = col[2];
      for (int g = 0; g < GROUPS; g++) begin
        read_enable[g][k]  = pop && column < 2'(WINDOW) && head.line_used[g][high];
        read_address[g][k] = {head.line[g][high], col[SEG_SHIFT-1:3]};
      end
    end
  end

  // Banks, each fill beat writes two words to every bank of its group
  logic [GROUPS-1:0][BANKS-1:0][BANK_DATA_W-1:0] bank_data;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      asw_ram_1r1w #(
          .WORDS(BANK_WORDS),
          .WIDTH(BANK_DATA_W)
      ) u_bank (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_read_enable  (read_enable[g][k]),
          .i_read_address (read_address[g][k]),
          .o_read_data    (bank_data[g][k]),
          .i_write_enable (i_fill_valid && i_fill_group == GROUP_W'(g)),
          .i_write_address(i_fill_address),
          .i_write_data   ({i_fill_data[(k+BANKS)*WORD_W+:WORD_W], i_fill_data[k*WORD_W+:WORD_W]})
      );
    end
  end

  // Bank read
  typedef struct packed {
    beat_meta_t                  meta;
    logic [LANES-1:0][POS_W-1:0] px;
    logic [LANES-1:0][POS_W-1:0] py;
    logic                        zero;
    logic [LANES-1:0]            lanes;
    logic                        last;
    logic [1:0]                  window_col;
    logic [GROUP_W-1:0]          window_row;
    corners_t [LANES-1:0]        corners;
  } read_pass_t;

  logic                   valid_c1_r;
  read_pass_t             pass_c1_r;
  logic       [BANKS-1:0] half_c1_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      pass_c1_r.meta       <= head.meta;
      pass_c1_r.px         <= head.px;
      pass_c1_r.py         <= head.py;
      pass_c1_r.zero       <= head.zero || head_bad;
      pass_c1_r.lanes      <= head.lanes;
      pass_c1_r.last       <= head.last;
      pass_c1_r.window_col <= head.window_col[1:0];
      pass_c1_r.window_row <= head.window_row;
      pass_c1_r.corners    <= head.corners;
      half_c1_r            <= bank_half;
    end
  end

  // Corner vectors and weights per lane
  logic                                valid_c2_r;
  beat_meta_t                          meta_c2_r;
  pos_t       [LANES-1:0]              px_c2_r;
  pos_t       [LANES-1:0]              py_c2_r;
  logic                                zero_c2_r;
  logic       [LANES-1:0]              lanes_c2_r;
  logic                                last_c2_r;
  vector_t    [LANES-1:0][CORNERS-1:0] corner_c2_r;
  weights_t   [LANES-1:0]              weights_c2_r;
  vector_t    [BANKS-1:0][ GROUPS-1:0] grid;

  // The window is 3x3 blocks. We fill a fourth row and column as well, which
  // are never selected, so that every corner index reads a defined entry.
  always_comb begin
    for (int i = 0; i < BANKS; i++) begin
      for (int j = 0; j < GROUPS; j++) begin
        logic [1:0] group;
        logic [1:0] bank;
        group = pass_c1_r.window_row + 2'(j);
        bank = pass_c1_r.window_col + 2'(i);
        grid[i][j] = half_c1_r[bank] ? vector_t'(bank_data[group][bank][2*WORD_W-1:WORD_W])
            : vector_t'(bank_data[group][bank][WORD_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      meta_c2_r  <= pass_c1_r.meta;
      px_c2_r    <= pass_c1_r.px;
      py_c2_r    <= pass_c1_r.py;
      zero_c2_r  <= pass_c1_r.zero;
      lanes_c2_r <= pass_c1_r.lanes;
      last_c2_r  <= pass_c1_r.last;
      for (int l = 0; l < LANES; l++) begin
        corners_t corners;
        logic [3:0] fx;
        logic [3:0] fy;
        corners = pass_c1_r.corners[l];
        corner_c2_r[l][0] <= grid[corners.col0][corners.row0];
        corner_c2_r[l][1] <= grid[corners.col1][corners.row0];
        corner_c2_r[l][2] <= grid[corners.col0][corners.row1];
        corner_c2_r[l][3] <= grid[corners.col1][corners.row1];
        fx = {~pass_c1_r.px[l][10], pass_c1_r.px[l][9:7]};
        fy = {~pass_c1_r.py[l][10], pass_c1_r.py[l][9:7]};
        weights_c2_r[l] <= WEIGHT_TABLE[{fy, fx}];
      end
    end
  end

  // Weighted corners
  logic                                     valid_c3_r;
  beat_meta_t                               meta_c3_r;
  pos_t       [LANES-1:0]                   px_c3_r;
  pos_t       [LANES-1:0]                   py_c3_r;
  logic                                     zero_c3_r;
  logic       [LANES-1:0]                   lanes_c3_r;
  logic                                     last_c3_r;
  product_t   [LANES-1:0][1:0][CORNERS-1:0] product_c3_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      meta_c3_r  <= meta_c2_r;
      px_c3_r    <= px_c2_r;
      py_c3_r    <= py_c2_r;
      zero_c3_r  <= zero_c2_r;
      lanes_c3_r <= lanes_c2_r;
      last_c3_r  <= last_c2_r;
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < 2; c++) begin
          for (int corner = 0; corner < CORNERS; corner++) begin
            product_c3_r[l][c][corner] <= product_t'(signed'(corner_c2_r[l][corner][c*VEC_W+:VEC_W]))
                * product_t'(signed'({1'b0, weights_c2_r[l][corner]}));
          end
        end
      end
    end
  end

  // Sum, round and merge the passes of a beat
  logic                        valid_c4_r;
  beat_meta_t                  meta_c4_r;
  pos_t       [LANES-1:0]      px_c4_r;
  pos_t       [LANES-1:0]      py_c4_r;
  shift_t     [LANES-1:0][1:0] vector_c4_r;
  shift_t     [LANES-1:0][1:0] merged_r;
  shift_t     [LANES-1:0][1:0] interpolated;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 2; c++) begin
        sum_t sum;
        sum = sum_t'(ROUND);
        for (int corner = 0; corner < CORNERS; corner++) begin
          sum = sum + sum_t'(product_c3_r[l][c][corner]);
        end
        interpolated[l][c] = zero_c3_r ? '0 : SHIFT_W'(sum >>> 4);
        if (!lanes_c3_r[l]) interpolated[l][c] = merged_r[l][c];
        if (!meta_c3_r.lane_valid[l]) interpolated[l][c] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      meta_c4_r   <= meta_c3_r;
      px_c4_r     <= px_c3_r;
      py_c4_r     <= py_c3_r;
      vector_c4_r <= interpolated;
      if (valid_c3_r) merged_r <= interpolated;
    end
  end

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_c1_r <= 1'b0;
      valid_c2_r <= 1'b0;
      valid_c3_r <= 1'b0;
      valid_c4_r <= 1'b0;
    end else if (i_advance) begin
      valid_c1_r <= pop;
      valid_c2_r <= valid_c1_r;
      valid_c3_r <= valid_c2_r;
      valid_c4_r <= valid_c3_r && last_c3_r;
    end
  end

  assign o_valid = valid_c4_r;
  assign o_meta  = meta_c4_r;
  assign o_px    = px_c4_r;
  assign o_py    = py_c4_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_vx[l] = vector_c4_r[l][0];
      o_vy[l] = vector_c4_r[l][1];
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_pass_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> head.lanes != '0 && (head.lanes & ~head.meta.lane_valid) == '0);

  a_window_lines_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop && !head.zero |-> head.line_used != '0);

  // Passes that are merged belong to one beat
  logic   split_open_r;
  coord_t split_x_r;
  coord_t split_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_open_r <= 1'b0;
    end else if (i_advance && valid_c3_r) begin
      split_open_r <= !last_c3_r;
      split_x_r    <= meta_c3_r.x;
      split_y_r    <= meta_c3_r.y;
    end
  end

  a_split_passes_of_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_c3_r && split_open_r |-> meta_c3_r.x == split_x_r && meta_c3_r.y == split_y_r);
`endif

endmodule
