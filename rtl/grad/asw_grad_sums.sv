// Gradient arithmetic. A gathered window is walked one window row a cycle
// through a fixed pipeline of five lanes: central differences, the bilinear J
// sample (horizontal taps first, then vertical), the temporal difference, the
// five products and a lane sum, which is accumulated over the five rows. A
// window is started only when the result FIFO has room for its result.
module asw_grad_sums
  import asw_pkg::*;
  import asw_flow_pkg::*;
  import asw_grad_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_window_valid,
    output logic          o_window_ready,
    input  pixel_window_t i_window,
    output logic          o_result_valid,
    input  logic          i_result_ready,
    output result_entry_t o_result,
    output logic          o_busy
);

  localparam int RESULT_FIFO_DEPTH = 4;
  localparam int RESULT_COUNT_W = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam int DIFF_W = LUMA_W + 1;
  localparam int TAP_W = LUMA_W + FRAC_W;
  localparam int SAMPLE_W = LUMA_W + 2 * FRAC_W;
  localparam int TEMPORAL_W = 12;
  localparam int SQUARE_W = 2 * DIFF_W;
  localparam int MISMATCH_W = DIFF_W + TEMPORAL_W;
  localparam int ROW_SUM_W = MISMATCH_W + 3;
  localparam int ACC_HALF = B_SUM_W / 2;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [TAP_W-1:0] tap_t;
  typedef logic [SAMPLE_W-1:0] sample_t;
  typedef logic signed [TEMPORAL_W-1:0] temporal_t;
  typedef logic signed [ROW_SUM_W-1:0] row_sum_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [MISMATCH_W-1:0] mismatch_t;
  typedef logic [2:0] row_t;

  typedef struct packed {
    logic                   first;
    logic                   last;
    ctx_t                   ctx;
    logic [GRAD_USER_W-1:0] user;
  } tag_t;

  // Window walk
  logic    running_r;
  row_t    row_r;
  pixel_window_t window_r;
  logic    [RESULT_COUNT_W-1:0] credits_r;
  logic    start;
  logic    result_push_r;

  assign o_window_ready = (!running_r || row_r == row_t'(WINDOW - 1)) && credits_r != '0;
  assign start          = i_window_valid && o_window_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      row_r     <= '0;
    end else if (start) begin
      running_r <= 1'b1;
      row_r     <= '0;
    end else if (running_r) begin
      running_r <= row_r != row_t'(WINDOW - 1);
      row_r     <= row_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) window_r <= i_window;
  end

  // Window rows for every row_r and the two rows below it. The walk rests at
  // row 5 with stage 1 still loading, so rows past the window repeat the last
  // one to keep those loads defined.
  localparam int ROW_VIEW = 2 ** $bits(row_t) + 2;

  luma_t [ROW_VIEW-1:0][I_SPAN-1:0] i_rows;
  luma_t [ROW_VIEW-1:0][J_SPAN-1:0] j_rows;

  always_comb begin
    for (int r = 0; r < ROW_VIEW; r++) begin
      i_rows[r] = window_r.i_pixels[view_entry(r, I_SPAN)];
      j_rows[r] = window_r.j_pixels[view_entry(r, J_SPAN)];
    end
  end

  // Stage 1: the row's taps
  logic                         s1_valid_r;
  tag_t                         s1_tag_r;
  logic  [FRAC_W-1:0]           s1_fx_r;
  logic  [FRAC_W-1:0]           s1_fy_r;
  luma_t [WINDOW-1:0]           s1_left_r;
  luma_t [WINDOW-1:0]           s1_right_r;
  luma_t [WINDOW-1:0]           s1_up_r;
  luma_t [WINDOW-1:0]           s1_down_r;
  luma_t [WINDOW-1:0]           s1_centre_r;
  luma_t [WINDOW-1:0][1:0][1:0] s1_j_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= running_r;
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r.first <= row_r == '0;
    s1_tag_r.last  <= row_r == row_t'(WINDOW - 1);
    s1_tag_r.ctx   <= window_r.ctx;
    s1_tag_r.user  <= window_r.user;
    s1_fx_r        <= window_r.fx;
    s1_fy_r        <= window_r.fy;
    for (int c = 0; c < WINDOW; c++) begin
      s1_left_r[c]   <= i_rows[32'(row_r)+1][c];
      s1_right_r[c]  <= i_rows[32'(row_r)+1][c+2];
      s1_up_r[c]     <= i_rows[row_r][c+1];
      s1_down_r[c]   <= i_rows[32'(row_r)+2][c+1];
      s1_centre_r[c] <= i_rows[32'(row_r)+1][c+1];
      for (int y = 0; y < 2; y++) begin
        for (int x = 0; x < 2; x++) s1_j_r[c][y][x] <= j_rows[32'(row_r)+y][c+x];
      end
    end
  end

  // Stage 2: differences and horizontal taps
  logic                    s2_valid_r;
  tag_t                    s2_tag_r;
  logic  [FRAC_W-1:0]      s2_fy_r;
  diff_t [WINDOW-1:0]      s2_ix_r;
  diff_t [WINDOW-1:0]      s2_iy_r;
  luma_t [WINDOW-1:0]      s2_centre_r;
  tap_t  [WINDOW-1:0][1:0] s2_tap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r    <= s1_tag_r;
    s2_fy_r     <= s1_fy_r;
    s2_centre_r <= s1_centre_r;
    for (int c = 0; c < WINDOW; c++) begin
      s2_ix_r[c] <= diff_t'({1'b0, s1_right_r[c]}) - diff_t'({1'b0, s1_left_r[c]});
      s2_iy_r[c] <= diff_t'({1'b0, s1_down_r[c]}) - diff_t'({1'b0, s1_up_r[c]});
      for (int y = 0; y < 2; y++) begin
        s2_tap_r[c][y] <= ((tap_t'(32) - tap_t'(s1_fx_r)) * tap_t'(s1_j_r[c][y][0])) +
            (tap_t'(s1_fx_r) * tap_t'(s1_j_r[c][y][1]));
      end
    end
  end

  // Stage 3: vertical taps
  logic                 s3_valid_r;
  tag_t                 s3_tag_r;
  diff_t   [WINDOW-1:0] s3_ix_r;
  diff_t   [WINDOW-1:0] s3_iy_r;
  luma_t   [WINDOW-1:0] s3_centre_r;
  sample_t [WINDOW-1:0] s3_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s3_tag_r    <= s2_tag_r;
    s3_ix_r     <= s2_ix_r;
    s3_iy_r     <= s2_iy_r;
    s3_centre_r <= s2_centre_r;
    for (int c = 0; c < WINDOW; c++) begin
      s3_sample_r[c] <= ((sample_t'(32) - sample_t'(s2_fy_r)) * sample_t'(s2_tap_r[c][0])) +
          (sample_t'(s2_fy_r) * sample_t'(s2_tap_r[c][1]));
    end
  end

  // Stage 4: temporal difference
  logic                   s4_valid_r;
  tag_t                   s4_tag_r;
  diff_t     [WINDOW-1:0] s4_ix_r;
  diff_t     [WINDOW-1:0] s4_iy_r;
  temporal_t [WINDOW-1:0] s4_it_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s4_valid_r <= 1'b0;
    else s4_valid_r <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s4_tag_r <= s3_tag_r;
    s4_ix_r  <= s3_ix_r;
    s4_iy_r  <= s3_iy_r;
    for (int c = 0; c < WINDOW; c++) begin
      s4_it_r[c] <= temporal_t'((s3_sample_r[c] + sample_t'(128)) >> 8) -
          temporal_t'({s3_centre_r[c], 2'b00});
    end
  end

  // Stage 5: products
  logic                   s5_valid_r;
  tag_t                   s5_tag_r;
  square_t   [WINDOW-1:0] s5_xx_r;
  square_t   [WINDOW-1:0] s5_xy_r;
  square_t   [WINDOW-1:0] s5_yy_r;
  mismatch_t [WINDOW-1:0] s5_xt_r;
  mismatch_t [WINDOW-1:0] s5_yt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s5_valid_r <= 1'b0;
    else s5_valid_r <= s4_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s5_tag_r <= s4_tag_r;
    for (int c = 0; c < WINDOW; c++) begin
      s5_xx_r[c] <= square_t'(s4_ix_r[c]) * square_t'(s4_ix_r[c]);
      s5_xy_r[c] <= square_t'(s4_ix_r[c]) * square_t'(s4_iy_r[c]);
      s5_yy_r[c] <= square_t'(s4_iy_r[c]) * square_t'(s4_iy_r[c]);
      s5_xt_r[c] <= mismatch_t'(s4_ix_r[c]) * mismatch_t'(s4_it_r[c]);
      s5_yt_r[c] <= mismatch_t'(s4_iy_r[c]) * mismatch_t'(s4_it_r[c]);
    end
  end

  // Stage 6: lanes added in pairs
  logic            part_valid_r;
  tag_t            part_tag_r;
  square_t   [2:0] part_xx_r;
  square_t   [2:0] part_xy_r;
  square_t   [2:0] part_yy_r;
  mismatch_t [2:0] part_xt_r;
  mismatch_t [2:0] part_yt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) part_valid_r <= 1'b0;
    else part_valid_r <= s5_valid_r;
  end

  // A pair still fits the lane width, because two squares stay below 2^17 and two mismatches below 2^20
  always_ff @(posedge i_clk) begin
    part_tag_r <= s5_tag_r;
    for (int p = 0; p < 2; p++) begin
      part_xx_r[p] <= s5_xx_r[2*p] + s5_xx_r[2*p+1];
      part_xy_r[p] <= s5_xy_r[2*p] + s5_xy_r[2*p+1];
      part_yy_r[p] <= s5_yy_r[2*p] + s5_yy_r[2*p+1];
      part_xt_r[p] <= s5_xt_r[2*p] + s5_xt_r[2*p+1];
      part_yt_r[p] <= s5_yt_r[2*p] + s5_yt_r[2*p+1];
    end
    part_xx_r[2] <= s5_xx_r[WINDOW-1];
    part_xy_r[2] <= s5_xy_r[WINDOW-1];
    part_yy_r[2] <= s5_yy_r[WINDOW-1];
    part_xt_r[2] <= s5_xt_r[WINDOW-1];
    part_yt_r[2] <= s5_yt_r[WINDOW-1];
  end

  // Stage 7: lane sums
  logic     s6_valid_r;
  tag_t     s6_tag_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The row sums share one width, and the tensor sums need fewer bits
  row_sum_t s6_xx_r;
  row_sum_t s6_xy_r;
  row_sum_t s6_yy_r;
  /* verilator lint_on UNUSEDSIGNAL */
  row_sum_t s6_xt_r;
  row_sum_t s6_yt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s6_valid_r <= 1'b0;
    else s6_valid_r <= part_valid_r;
  end

  always_ff @(posedge i_clk) begin
    row_sum_t xx;
    row_sum_t xy;
    row_sum_t yy;
    row_sum_t xt;
    row_sum_t yt;
    xx = '0;
    xy = '0;
    yy = '0;
    xt = '0;
    yt = '0;
    for (int p = 0; p < 3; p++) begin
      xx = xx + row_sum_t'(part_xx_r[p]);
      xy = xy + row_sum_t'(part_xy_r[p]);
      yy = yy + row_sum_t'(part_yy_r[p]);
      xt = xt + row_sum_t'(part_xt_r[p]);
      yt = yt + row_sum_t'(part_yt_r[p]);
    end
    s6_tag_r <= part_tag_r;
    s6_xx_r  <= xx;
    s6_xy_r  <= xy;
    s6_yy_r  <= yy;
    s6_xt_r  <= xt;
    s6_yt_r  <= yt;
  end

  // Stage 8: accumulate over the window rows
  //
  // The upper half is added both with and without a carry, and the carry of
  // the lower half picks one. The synthesis of the whole top built the plain
  // 24-bit accumulate as a ripple chain that missed its timing.
  function automatic logic [B_SUM_W-1:0] accumulate(logic [B_SUM_W-1:0] sum,
                                                    logic [B_SUM_W-1:0] row);
    logic [          ACC_HALF:0] low;
    logic [B_SUM_W-ACC_HALF-1:0] high;
    logic [B_SUM_W-ACC_HALF-1:0] high_carry;
    low = {1'b0, sum[ACC_HALF-1:0]} + {1'b0, row[ACC_HALF-1:0]};
    high = sum[B_SUM_W-1:ACC_HALF] + row[B_SUM_W-1:ACC_HALF];
    high_carry = sum[B_SUM_W-1:ACC_HALF] + row[B_SUM_W-1:ACC_HALF] + 1'b1;
    return {low[ACC_HALF] ? high_carry : high, low[ACC_HALF-1:0]};
  endfunction

  grad_result_t sum_r;
  ctx_t         result_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) result_push_r <= 1'b0;
    else result_push_r <= s6_valid_r && s6_tag_r.last;
  end

  always_ff @(posedge i_clk) begin
    if (s6_valid_r) begin
      if (s6_tag_r.first) begin
        sum_r.gxx <= G_DIAG_W'(s6_xx_r);
        sum_r.gxy <= G_CROSS_W'(s6_xy_r);
        sum_r.gyy <= G_DIAG_W'(s6_yy_r);
        sum_r.bx  <= B_SUM_W'(s6_xt_r);
        sum_r.by  <= B_SUM_W'(s6_yt_r);
      end else begin
        sum_r.gxx <= G_DIAG_W'(accumulate(B_SUM_W'(sum_r.gxx), B_SUM_W'(s6_xx_r)));
        sum_r.gxy <= G_CROSS_W'(accumulate(B_SUM_W'(sum_r.gxy), B_SUM_W'(s6_xy_r)));
        sum_r.gyy <= G_DIAG_W'(accumulate(B_SUM_W'(sum_r.gyy), B_SUM_W'(s6_yy_r)));
        sum_r.bx  <= accumulate(sum_r.bx, B_SUM_W'(s6_xt_r));
        sum_r.by  <= accumulate(sum_r.by, B_SUM_W'(s6_yt_r));
      end
      sum_r.user   <= s6_tag_r.user;
      result_ctx_r <= s6_tag_r.ctx;
    end
  end

  // Result FIFO, room reserved when a window starts
  logic                               fifo_ready;
  logic          [RESULT_COUNT_W-1:0] fifo_count;
  logic                               result_pop;
  result_entry_t                      result_entry;

  assign result_entry.result = sum_r;
  assign result_entry.ctx    = result_ctx_r;
  assign result_pop          = o_result_valid && i_result_ready;

  asw_fifo #(
      .WIDTH($bits(result_entry_t)),
      .DEPTH(RESULT_FIFO_DEPTH)
  ) u_result_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (result_push_r),
      .o_in_ready (fifo_ready),
      .i_in_data  (result_entry),
      .o_out_valid(o_result_valid),
      .i_out_ready(i_result_ready),
      .o_out_data (o_result),
      .o_count    (fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credits_r <= RESULT_COUNT_W'(RESULT_FIFO_DEPTH);
    else credits_r <= credits_r - RESULT_COUNT_W'(start) + RESULT_COUNT_W'(result_pop);
  end

  assign o_busy = running_r || s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r ||
      s5_valid_r || part_valid_r || s6_valid_r || result_push_r || fifo_count != '0;

`ifndef SYNTHESIS
  // Checks
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_push_r |-> fifo_ready);

  a_credits_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credits_r) + 32'(fifo_count) <= RESULT_FIFO_DEPTH);
`endif

endmodule
