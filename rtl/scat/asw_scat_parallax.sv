// Parallax stage of the vector scatter.
//
// Each block's parallax comes from its depth code and the job's translation
// and camera, one block a clock. The numerators are stepped along the row and
// down the rows, so only the job constants take full multiplies. The depth is
// decoded and offset by tz, normalized and sent through the shared reciprocal,
// and each component is the product of two 16-bit mantissas, shifted and
// rounded. The block and its parallax leave the stage together.
module asw_scat_parallax
  import asw_pkg::*;
  import asw_scat_pkg::*;
  import asw_recip_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_enable,
    input  logic signed [15:0] i_tx,
    input  logic signed [15:0] i_ty,
    input  logic signed [15:0] i_tz,
    input  logic        [15:0] i_focal,
    input  logic        [15:0] i_cx,
    input  logic        [15:0] i_cy,
    input  block_t             i_row,
    input  logic               i_block_valid,
    input  block_in_t          i_block,
    output logic               o_block_valid,
    output block_in_t          o_block,
    output parallax_t          o_du,
    output parallax_t          o_dv,
    output logic               o_held,
    output logic               o_near,
    output logic               o_idle
);

  localparam int NUMERATOR_W = 34;
  localparam int MAGNITUDE_W = NUMERATOR_W - 1;
  localparam int DEPTH_FIXED_W = 35;
  localparam int SUM_W = DEPTH_FIXED_W + 1;
  localparam int LEAD_W = 6;
  localparam int SHIFT_W = 7;
  localparam int HALF_W = 16;
  localparam int MANTISSA_PRODUCT_W = 2 * HALF_W;
  localparam int ROUND_W = 26;

  // S below 100 mm in 1/256 mm is near
  localparam logic signed [SUM_W-1:0] NEAR_LIMIT = SUM_W'(25_600);
  localparam int H_OFFSET = 50;
  localparam logic [RECIP_W-1:0] RECIP_ONE = RECIP_W'(1) << 24;

  typedef logic signed [NUMERATOR_W-1:0] numerator_t;
  typedef logic [MAGNITUDE_W-1:0] magnitude_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Job constants, products in stages of their own
  numerator_t         focal_tx_r;
  numerator_t         focal_ty_r;
  numerator_t         column_start_r;
  numerator_t         row_start_r;
  numerator_t         step;
  logic signed [16:0] column_offset_r;
  logic signed [16:0] row_offset_r;
  logic signed [32:0] focal_tx;
  logic signed [32:0] focal_ty;
  logic signed [32:0] column_start;
  logic signed [32:0] row_start;
  sum_t               tz_fixed;

  assign step = numerator_t'(i_tz) <<< 7;
  assign tz_fixed = sum_t'(i_tz) <<< 4;
  assign focal_tx = $signed({1'b0, i_focal}) * i_tx;
  assign focal_ty = $signed({1'b0, i_focal}) * i_ty;
  assign column_start = column_offset_r * i_tz;
  assign row_start = row_offset_r * i_tz;

  // Centre offsets a stage ahead of their products
  always_ff @(posedge i_clk) begin
    column_offset_r <= 17'sd64 - $signed({1'b0, i_cx});
    row_offset_r <= 17'sd64 - $signed({1'b0, i_cy});
  end

  always_ff @(posedge i_clk) begin
    focal_tx_r     <= numerator_t'(focal_tx);
    focal_ty_r     <= numerator_t'(focal_ty);
    column_start_r <= numerator_t'(column_start);
    row_start_r    <= numerator_t'(row_start);
  end

  // Row term, stepped once a row; the first block of a row comes several
  // cycles after the row number changes
  block_t row_seen_r;
  numerator_t row_term_r;
  numerator_t numerator_y_row_r;

  always_ff @(posedge i_clk) begin
    row_seen_r <= i_row;
    if (i_row == '0) begin
      row_term_r <= row_start_r;
    end else if (i_row != row_seen_r) begin
      row_term_r <= row_term_r + step;
    end
    numerator_y_row_r <= focal_ty_r - row_term_r;
  end

  // Column term and depth decode
  logic                           valid_1_r;
  block_in_t                      block_1_r;
  numerator_t                     column_term_r;
  numerator_t                     numerator_y_1_r;
  logic       [DEPTH_FIXED_W-1:0] depth_1_r;
  logic                           far_1_r;
  logic       [  DEPTH_EXP_W-1:0] exponent;
  logic       [   DEPTH_MANT_W:0] significand;
  logic       [DEPTH_FIXED_W+7:0] shifted;

  assign exponent = i_block.depth[DEPTH_W-1-:DEPTH_EXP_W];
  assign significand = {exponent != '0, i_block.depth[DEPTH_MANT_W-1:0]};
  assign shifted = (DEPTH_FIXED_W + 8)'(significand) << (exponent == '0 ? 1 : exponent);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
    end else begin
      valid_1_r <= i_block_valid;
    end
    if (i_block_valid) begin
      column_term_r <= i_block.bx == '0 ? column_start_r : column_term_r + step;
    end
    block_1_r       <= i_block;
    numerator_y_1_r <= numerator_y_row_r;
    depth_1_r       <= shifted[DEPTH_FIXED_W+7:8];
    far_1_r         <= i_block.depth == DEPTH_CODE_FAR;
  end

  // Numerator x and S = Z + tz
  logic       valid_2_r;
  block_in_t  block_2_r;
  numerator_t numerator_x_2_r;
  numerator_t numerator_y_2_r;
  sum_t       sum_2_r;
  logic       far_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
    block_2_r       <= block_1_r;
    numerator_x_2_r <= focal_tx_r - column_term_r;
    numerator_y_2_r <= numerator_y_1_r;
    sum_2_r         <= sum_t'({1'b0, depth_1_r}) + tz_fixed;
    far_2_r         <= far_1_r;
  end

  // Near test, leading one of S, magnitudes of the numerators
  logic                    valid_3_r;
  block_in_t               block_3_r;
  sum_t                    sum_3_r;
  logic       [LEAD_W-1:0] lead_sum_3_r;
  logic                    far_3_r;
  logic                    near_3_r;
  magnitude_t              magnitude_x_3_r;
  magnitude_t              magnitude_y_3_r;
  logic                    negative_x_3_r;
  logic                    negative_y_3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_3_r <= 1'b0;
    end else begin
      valid_3_r <= valid_2_r;
    end
    block_3_r <= block_2_r;
    sum_3_r <= sum_2_r;
    lead_sum_3_r <= LEAD_W'(leading_one(SUM_W'(sum_2_r)));
    far_3_r <= far_2_r;
    near_3_r <= !far_2_r && sum_2_r < NEAR_LIMIT;
    magnitude_x_3_r <= magnitude_t'(numerator_x_2_r[NUMERATOR_W-1] ? -numerator_x_2_r :
        numerator_x_2_r);
    magnitude_y_3_r <= magnitude_t'(numerator_y_2_r[NUMERATOR_W-1] ? -numerator_y_2_r :
        numerator_y_2_r);
    negative_x_3_r <= numerator_x_2_r[NUMERATOR_W-1];
    negative_y_3_r <= numerator_y_2_r[NUMERATOR_W-1];
  end

  // Mantissa of S, leading ones of the numerators
  logic                        valid_4_r;
  block_in_t                   block_4_r;
  logic       [MANTISSA_W-1:0] mantissa_s_4_r;
  logic       [    LEAD_W-1:0] lead_sum_4_r;
  logic                        far_4_r;
  logic                        near_4_r;
  magnitude_t                  magnitude_x_4_r;
  magnitude_t                  magnitude_y_4_r;
  logic       [    LEAD_W-1:0] lead_x_4_r;
  logic       [    LEAD_W-1:0] lead_y_4_r;
  logic                        negative_x_4_r;
  logic                        negative_y_4_r;
  logic       [     SUM_W-1:0] normal_s;

  assign normal_s = SUM_W'(sum_3_r) << (LEAD_W'(SUM_W - 1) - lead_sum_3_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_4_r <= 1'b0;
    end else begin
      valid_4_r <= valid_3_r;
    end
    block_4_r <= block_3_r;
    // Far and near blocks send a legal mantissa through the reciprocal
    mantissa_s_4_r <= (far_3_r || near_3_r) ? MANTISSA_W'(1) << (MANTISSA_W - 1) :
        normal_s[SUM_W-1-:MANTISSA_W];
    lead_sum_4_r <= lead_sum_3_r;
    far_4_r <= far_3_r;
    near_4_r <= near_3_r;
    magnitude_x_4_r <= magnitude_x_3_r;
    magnitude_y_4_r <= magnitude_y_3_r;
    lead_x_4_r <= LEAD_W'(leading_one(SUM_W'(magnitude_x_3_r)));
    lead_y_4_r <= LEAD_W'(leading_one(SUM_W'(magnitude_y_3_r)));
    negative_x_4_r <= negative_x_3_r;
    negative_y_4_r <= negative_y_3_r;
  end

  // Numerator mantissas and the shifts before kR
  typedef struct packed {
    block_in_t          block;
    logic               far_block;
    logic               near_block;
    logic               zero_x;
    logic               zero_y;
    logic               negative_x;
    logic               negative_y;
    logic [HALF_W-1:0]  mantissa_x;
    logic [HALF_W-1:0]  mantissa_y;
    logic [SHIFT_W-1:0] shift_x;
    logic [SHIFT_W-1:0] shift_y;
  } side_t;

  logic                    valid_5_r;
  logic  [ MANTISSA_W-1:0] mantissa_s_5_r;
  side_t                   side_5_r;
  logic  [MAGNITUDE_W-1:0] normal_x;
  logic  [MAGNITUDE_W-1:0] normal_y;

  assign normal_x = magnitude_x_4_r << (LEAD_W'(MAGNITUDE_W - 1) - lead_x_4_r);
  assign normal_y = magnitude_y_4_r << (LEAD_W'(MAGNITUDE_W - 1) - lead_y_4_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_5_r <= 1'b0;
    end else begin
      valid_5_r <= valid_4_r;
    end
    mantissa_s_5_r      <= mantissa_s_4_r;
    side_5_r.block      <= block_4_r;
    side_5_r.far_block  <= far_4_r;
    side_5_r.near_block <= near_4_r;
    side_5_r.zero_x     <= magnitude_x_4_r == '0;
    side_5_r.zero_y     <= magnitude_y_4_r == '0;
    side_5_r.negative_x <= negative_x_4_r;
    side_5_r.negative_y <= negative_y_4_r;
    side_5_r.mantissa_x <= normal_x[MAGNITUDE_W-1-:HALF_W];
    side_5_r.mantissa_y <= normal_y[MAGNITUDE_W-1-:HALF_W];
    side_5_r.shift_x    <= SHIFT_W'(lead_sum_4_r) + SHIFT_W'(H_OFFSET) - SHIFT_W'(lead_x_4_r);
    side_5_r.shift_y    <= SHIFT_W'(lead_sum_4_r) + SHIFT_W'(H_OFFSET) - SHIFT_W'(lead_y_4_r);
  end

  // Reciprocal of S, shared by both components
  logic                recip_valid;
  logic  [RECIP_W-1:0] reciprocal;
  side_t               recip_side;
  logic  [LATENCY-1:0] recip_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_busy_r <= '0;
    end else begin
      recip_busy_r <= {recip_busy_r[LATENCY-2:0], valid_5_r};
    end
  end

  asw_recip #(
      .USER_W($bits(side_t))
  ) u_recip (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (1'b1),
      .i_valid     (valid_5_r),
      .i_mantissa  (mantissa_s_5_r),
      .i_user      (side_5_r),
      .o_valid     (recip_valid),
      .o_reciprocal(reciprocal),
      .o_user      (recip_side)
  );

  // Mantissa of R and the final shifts h = kS + 50 - kX - kR
  logic               valid_6_r;
  side_t              side_6_r;
  logic  [HALF_W-1:0] mantissa_r_6_r;
  logic               recip_one;

  assign recip_one = reciprocal == RECIP_ONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_6_r <= 1'b0;
    end else begin
      valid_6_r <= recip_valid;
    end
    side_6_r         <= recip_side;
    side_6_r.shift_x <= recip_side.shift_x - (recip_one ? SHIFT_W'(24) : SHIFT_W'(23));
    side_6_r.shift_y <= recip_side.shift_y - (recip_one ? SHIFT_W'(24) : SHIFT_W'(23));
    mantissa_r_6_r   <= recip_one ? HALF_W'(16'h8000) : reciprocal[23:8];
  end

  // Products of the mantissas
  logic                           valid_7_r;
  side_t                          side_7_r;
  logic  [MANTISSA_PRODUCT_W-1:0] product_x_7_r;
  logic  [MANTISSA_PRODUCT_W-1:0] product_y_7_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_7_r <= 1'b0;
    end else begin
      valid_7_r <= valid_6_r;
    end
    side_7_r      <= side_6_r;
    product_x_7_r <= side_6_r.mantissa_x * mantissa_r_6_r;
    product_y_7_r <= side_6_r.mantissa_y * mantissa_r_6_r;
  end

  // Shift by h - 1, which leaves the rounding bit at the bottom
  logic                valid_8_r;
  side_t               side_8_r;
  logic  [ROUND_W-1:0] half_x_8_r;
  logic  [ROUND_W-1:0] half_y_8_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_8_r <= 1'b0;
    end else begin
      valid_8_r <= valid_7_r;
    end
    side_8_r   <= side_7_r;
    half_x_8_r <= round_shift(product_x_7_r, side_7_r.shift_x);
    half_y_8_r <= round_shift(product_y_7_r, side_7_r.shift_y);
  end

  // Round half up, hold at 4095 and sign
  logic      valid_9_r;
  block_in_t block_9_r;
  parallax_t du_9_r;
  parallax_t dv_9_r;
  logic      held_9_r;
  logic      near_9_r;
  logic      held_x;
  logic      held_y;
  parallax_t du;
  parallax_t dv;

  always_comb begin
    logic [ROUND_W-1:0] magnitude_x;
    logic [ROUND_W-1:0] magnitude_y;
    logic               still;
    magnitude_x = (half_x_8_r + 1'b1) >> 1;
    magnitude_y = (half_y_8_r + 1'b1) >> 1;
    still = !i_enable || side_8_r.far_block || side_8_r.near_block;
    held_x = !still && !side_8_r.zero_x && magnitude_x > ROUND_W'(PARALLAX_MAX);
    held_y = !still && !side_8_r.zero_y && magnitude_y > ROUND_W'(PARALLAX_MAX);
    du = held_x ? PARALLAX_MAX : parallax_t'(magnitude_x);
    dv = held_y ? PARALLAX_MAX : parallax_t'(magnitude_y);
    if (side_8_r.negative_x) du = -du;
    if (side_8_r.negative_y) dv = -dv;
    if (still || side_8_r.zero_x) du = '0;
    if (still || side_8_r.zero_y) dv = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_9_r <= 1'b0;
    end else begin
      valid_9_r <= valid_8_r;
    end
    block_9_r <= side_8_r.block;
    du_9_r    <= du;
    dv_9_r    <= dv;
    held_9_r  <= held_x || held_y;
    near_9_r  <= i_enable && side_8_r.near_block;
  end

  // Bits below the mantissas and the side fields spent before the rounding
  logic unused_parallax;
  assign unused_parallax = ^{shifted[7:0], normal_s[SUM_W-MANTISSA_W-1:0],
      normal_x[MAGNITUDE_W-HALF_W-1:0], normal_y[MAGNITUDE_W-HALF_W-1:0], side_8_r.mantissa_x,
      side_8_r.mantissa_y, side_8_r.shift_x, side_8_r.shift_y};

  // Outputs
  assign o_block_valid = valid_9_r;
  assign o_block = block_9_r;
  assign o_du = du_9_r;
  assign o_dv = dv_9_r;
  assign o_held = held_9_r;
  assign o_near = near_9_r;
  assign o_idle = !(i_block_valid || valid_1_r || valid_2_r || valid_3_r || valid_4_r ||
      valid_5_r || recip_busy_r != '0 || valid_6_r || valid_7_r || valid_8_r || valid_9_r);

`ifndef SYNTHESIS
  // Checks
  a_numerator_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_3_r && i_enable |-> magnitude_x_3_r < (MAGNITUDE_W'(1) << 32) && magnitude_y_3_r < (MAGNITUDE_W'(1) << 32));

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_8_r && i_enable && !side_8_r.far_block && !side_8_r.near_block |->
      side_8_r.shift_x >= SHIFT_W'(9) && side_8_r.shift_y >= SHIFT_W'(9));
`endif

endmodule
