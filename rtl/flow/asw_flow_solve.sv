// Flow solver datapath: one 2x2 solve per clock, free running. From the
// structure tensor and mismatch sums it forms det(G), its reciprocal through
// the shared Newton-Raphson unit, the update step and the minimum-eigenvalue
// confidence. A window whose det is not positive or whose confidence falls
// under the threshold keeps the vector it came in with.
module asw_flow_solve
  import asw_flow_pkg::*;
  import asw_recip_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  grad_result_t                   i_result,
    input  flow_vec_t                      i_vx,
    input  flow_vec_t                      i_vy,
    input  logic         [           15:0] i_threshold,
    output logic                           o_valid,
    output flow_vec_t                      o_vx,
    output flow_vec_t                      o_vy,
    output logic         [            7:0] o_confidence,
    output logic                           o_singular,
    output logic         [GRAD_USER_W-1:0] o_user
);

  // Operand and product widths
  localparam int MUL_LATENCY = 3;
  localparam int MAG_W = G_CROSS_W;
  localparam int BMAG_W = B_SUM_W;
  localparam int DET_A_W = 2 * G_DIAG_W;
  localparam int SQUARE_W = 2 * MAG_W;
  localparam int TERM_W = MAG_W + BMAG_W;
  localparam int DET_W = SQUARE_W + 1;
  localparam int DISC_W = SQUARE_W + 3;
  localparam int N_W = TERM_W + 2;
  localparam int K_W = 6;
  localparam int SHIFTED_W = N_W + 4;
  localparam int A_W = 24;
  localparam int AR_W = A_W + RECIP_W;
  localparam int Q_W = AR_W + 1 - 24;
  localparam int SUM_W = G_DIAG_W + 1;
  localparam int ROOT_W = (DISC_W + 1) / 2;
  localparam int ISQRT_LATENCY = ROOT_W + 1;
  localparam int VEC_PAIR_W = 2 * FLOW_VEC_W;
  localparam int VEC_MAX = (1 << (FLOW_VEC_W - 1)) - 1;
  localparam int VEC_MIN = -(1 << (FLOW_VEC_W - 1));

  // Stage numbers of the results that the branches meet at
  localparam int STAGE_PRODUCT = 1 + MUL_LATENCY;
  localparam int STAGE_NORM = STAGE_PRODUCT + 3;
  localparam int STAGE_A = STAGE_NORM + 1;
  localparam int STAGE_RECIP = STAGE_NORM + LATENCY;
  localparam int STAGE_STEP = STAGE_RECIP + MUL_LATENCY;
  localparam int STAGE_UPDATE = STAGE_STEP + 4;
  localparam int STAGE_ROOT = STAGE_PRODUCT + 1 + ISQRT_LATENCY;
  localparam int STAGE_LAMBDA = STAGE_ROOT + 1;
  localparam int STAGE_DECIDE = STAGE_LAMBDA + 1;
  localparam int STAGE_OUT = STAGE_DECIDE + 1;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [BMAG_W-1:0] bmag_t;

  // Valid along the whole pipeline
  logic [STAGE_OUT:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGE_OUT-1:0], i_valid};
    end
  end

  // Input register (stage 0)
  grad_result_t                  result_s0_r;
  logic         [          15:0] threshold_s0_r;
  logic         [VEC_PAIR_W-1:0] vector_s0_r;

  always_ff @(posedge i_clk) begin
    result_s0_r    <= i_result;
    threshold_s0_r <= i_threshold;
    vector_s0_r    <= {i_vy, i_vx};
  end

  // Magnitudes and signs (stage 1)
  logic        [G_DIAG_W-1:0] gxx_s1_r;
  logic        [G_DIAG_W-1:0] gyy_s1_r;
  mag_t                       gxy_mag_s1_r;
  mag_t                       diff_mag_s1_r;
  bmag_t                      bx_mag_s1_r;
  bmag_t                      by_mag_s1_r;
  logic        [   SUM_W-1:0] gsum_s1_r;
  logic                       gxy_neg_s1_r;
  logic                       bx_neg_s1_r;
  logic                       by_neg_s1_r;
  logic signed [   SUM_W-1:0] diff;

  assign diff = $signed({1'b0, result_s0_r.gxx}) - $signed({1'b0, result_s0_r.gyy});

  always_ff @(posedge i_clk) begin
    gxx_s1_r <= result_s0_r.gxx;
    gyy_s1_r <= result_s0_r.gyy;
    gxy_mag_s1_r  <= result_s0_r.gxy[G_CROSS_W-1] ? mag_t'(-result_s0_r.gxy) : mag_t'(result_s0_r.gxy);
    diff_mag_s1_r <= diff[SUM_W-1] ? mag_t'(-diff) : mag_t'(diff);
    bx_mag_s1_r <= result_s0_r.bx[B_SUM_W-1] ? bmag_t'(-result_s0_r.bx) : bmag_t'(result_s0_r.bx);
    by_mag_s1_r <= result_s0_r.by[B_SUM_W-1] ? bmag_t'(-result_s0_r.by) : bmag_t'(result_s0_r.by);
    gsum_s1_r <= SUM_W'(result_s0_r.gxx) + SUM_W'(result_s0_r.gyy);
    gxy_neg_s1_r <= result_s0_r.gxy[G_CROSS_W-1];
    bx_neg_s1_r <= result_s0_r.bx[B_SUM_W-1];
    by_neg_s1_r <= result_s0_r.by[B_SUM_W-1];
  end

  // Products (stages 2 to 4)
  logic [ DET_A_W-1:0] det_a;
  logic [SQUARE_W-1:0] gxy_square;
  logic [SQUARE_W-1:0] diff_square;
  logic [  TERM_W-1:0] nx_a;
  logic [  TERM_W-1:0] nx_b;
  logic [  TERM_W-1:0] ny_a;
  logic [  TERM_W-1:0] ny_b;

  asw_flow_mul #(
      .A_W(G_DIAG_W),
      .B_W(G_DIAG_W)
  ) u_mul_det (
      .i_clk    (i_clk),
      .i_a      (gxx_s1_r),
      .i_b      (gyy_s1_r),
      .o_product(det_a)
  );

  asw_flow_mul #(
      .A_W(MAG_W),
      .B_W(MAG_W)
  ) u_mul_gxy (
      .i_clk    (i_clk),
      .i_a      (gxy_mag_s1_r),
      .i_b      (gxy_mag_s1_r),
      .o_product(gxy_square)
  );

  asw_flow_mul #(
      .A_W(MAG_W),
      .B_W(MAG_W)
  ) u_mul_diff (
      .i_clk    (i_clk),
      .i_a      (diff_mag_s1_r),
      .i_b      (diff_mag_s1_r),
      .o_product(diff_square)
  );

  asw_flow_mul #(
      .A_W(MAG_W),
      .B_W(BMAG_W)
  ) u_mul_nx_a (
      .i_clk    (i_clk),
      .i_a      (mag_t'(gyy_s1_r)),
      .i_b      (bx_mag_s1_r),
      .o_product(nx_a)
  );

  asw_flow_mul #(
      .A_W(MAG_W),
      .B_W(BMAG_W)
  ) u_mul_nx_b (
      .i_clk    (i_clk),
      .i_a      (gxy_mag_s1_r),
      .i_b      (by_mag_s1_r),
      .o_product(nx_b)
  );

  asw_flow_mul #(
      .A_W(MAG_W),
      .B_W(BMAG_W)
  ) u_mul_ny_a (
      .i_clk    (i_clk),
      .i_a      (mag_t'(gxx_s1_r)),
      .i_b      (by_mag_s1_r),
      .o_product(ny_a)
  );

  asw_flow_mul #(
      .A_W(MAG_W),
      .B_W(BMAG_W)
  ) u_mul_ny_b (
      .i_clk    (i_clk),
      .i_a      (gxy_mag_s1_r),
      .i_b      (bx_mag_s1_r),
      .o_product(ny_b)
  );

  // Signs of the four update terms, delayed to the products
  logic [3:0] term_neg;
  logic [SUM_W-1:0] gsum_product;

  asw_flow_delay #(
      .WIDTH(4),
      .DEPTH(MUL_LATENCY)
  ) u_delay_signs (
      .i_clk (i_clk),
      .i_data({gxy_neg_s1_r ^ bx_neg_s1_r, by_neg_s1_r, gxy_neg_s1_r ^ by_neg_s1_r, bx_neg_s1_r}),
      .o_data(term_neg)
  );

  asw_flow_delay #(
      .WIDTH(SUM_W),
      .DEPTH(MUL_LATENCY)
  ) u_delay_gsum (
      .i_clk (i_clk),
      .i_data(gsum_s1_r),
      .o_data(gsum_product)
  );

  // det, the discriminant and the signed terms (stage 5)
  logic signed [ DET_W-1:0] det_s5_r;
  logic        [DISC_W-1:0] disc_s5_r;
  logic signed [   N_W-1:0] nx_a_s5_r;
  logic signed [   N_W-1:0] nx_b_s5_r;
  logic signed [   N_W-1:0] ny_a_s5_r;
  logic signed [   N_W-1:0] ny_b_s5_r;
  logic        [ SUM_W-1:0] gsum_s5_r;

  always_ff @(posedge i_clk) begin
    det_s5_r  <= $signed(DET_W'(det_a)) - $signed(DET_W'(gxy_square));
    disc_s5_r <= DISC_W'(diff_square) + (DISC_W'(gxy_square) << 2);
    nx_a_s5_r <= term_neg[0] ? -$signed(N_W'(nx_a)) : $signed(N_W'(nx_a));
    nx_b_s5_r <= term_neg[1] ? $signed(N_W'(nx_b)) : -$signed(N_W'(nx_b));
    ny_a_s5_r <= term_neg[2] ? -$signed(N_W'(ny_a)) : $signed(N_W'(ny_a));
    ny_b_s5_r <= term_neg[3] ? $signed(N_W'(ny_b)) : -$signed(N_W'(ny_b));
    gsum_s5_r <= gsum_product;
  end

  // Nx, Ny and the leading one of det (stage 6)
  logic signed [  N_W-1:0] nx_s6_r;
  logic signed [  N_W-1:0] ny_s6_r;
  logic        [DET_W-2:0] det_s6_r;
  logic                    det_positive_s6_r;
  logic        [  K_W-1:0] k_s6_r;
  logic        [  K_W-1:0] leading_one;

  always_comb begin
    leading_one = '0;
    for (int bit_index = 0; bit_index < DET_W - 1; bit_index++) begin
      if (det_s5_r[bit_index]) begin
        leading_one = K_W'(bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    nx_s6_r <= nx_a_s5_r + nx_b_s5_r;
    ny_s6_r <= ny_a_s5_r + ny_b_s5_r;
    det_s6_r <= det_s5_r[DET_W-2:0];
    det_positive_s6_r <= !det_s5_r[DET_W-1] && det_s5_r != '0;
    k_s6_r <= leading_one;
  end

  // Mantissa and the scaled N (stage 7)
  localparam int K_MANTISSA = MANTISSA_W - 1;
  localparam int K_STEP = 4;

  logic        [MANTISSA_W-1:0] mantissa_s7_r;
  logic signed [ SHIFTED_W-1:0] ax_s7_r;
  logic signed [ SHIFTED_W-1:0] ay_s7_r;

  always_ff @(posedge i_clk) begin
    if (k_s6_r >= K_W'(K_MANTISSA)) begin
      mantissa_s7_r <= MANTISSA_W'(det_s6_r >> (k_s6_r - K_W'(K_MANTISSA)));
    end else begin
      mantissa_s7_r <= MANTISSA_W'(det_s6_r << (K_W'(K_MANTISSA) - k_s6_r));
    end
    if (k_s6_r >= K_W'(K_STEP)) begin
      ax_s7_r <= SHIFTED_W'(nx_s6_r >>> (k_s6_r - K_W'(K_STEP)));
      ay_s7_r <= SHIFTED_W'(ny_s6_r >>> (k_s6_r - K_W'(K_STEP)));
    end else begin
      ax_s7_r <= SHIFTED_W'(nx_s6_r) <<< (K_W'(K_STEP) - k_s6_r);
      ay_s7_r <= SHIFTED_W'(ny_s6_r) <<< (K_W'(K_STEP) - k_s6_r);
    end
  end

  // Reciprocal of the mantissa (stages 8 to STAGE_RECIP)
  logic               recip_valid;
  logic [RECIP_W-1:0] reciprocal;
  logic               recip_user;

  // An all-zero det still runs through the unit. Bit 23 is forced so that
  // the unit sees a legal mantissa, and the result is discarded as singular.
  asw_recip #(
      .USER_W(1)
  ) u_recip (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (1'b1),
      .i_valid     (valid_r[STAGE_NORM]),
      .i_mantissa  (mantissa_s7_r | MANTISSA_W'(1 << K_MANTISSA)),
      .i_user      (1'b0),
      .o_valid     (recip_valid),
      .o_reciprocal(reciprocal),
      .o_user      (recip_user)
  );

  // Clamp of A (stage 8)
  localparam logic signed [SHIFTED_W-1:0] A_MAX = SHIFTED_W'((1 << (A_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] A_MIN = -SHIFTED_W'(1 << (A_W - 1));

  function automatic logic [A_W:0] clamp_a(logic signed [SHIFTED_W-1:0] value);
    logic signed [SHIFTED_W-1:0] clamped;
    clamped = value > A_MAX ? A_MAX : (value < A_MIN ? A_MIN : value);
    return {clamped[SHIFTED_W-1], clamped[SHIFTED_W-1] ? A_W'(-clamped) : A_W'(clamped)};
  endfunction

  logic [A_W:0] ax_s8_r;
  logic [A_W:0] ay_s8_r;

  always_ff @(posedge i_clk) begin
    ax_s8_r <= clamp_a(ax_s7_r);
    ay_s8_r <= clamp_a(ay_s7_r);
  end

  logic [A_W:0] ax_recip;
  logic [A_W:0] ay_recip;

  asw_flow_delay #(
      .WIDTH(2 * (A_W + 1)),
      .DEPTH(STAGE_RECIP - STAGE_A)
  ) u_delay_a (
      .i_clk (i_clk),
      .i_data({ay_s8_r, ax_s8_r}),
      .o_data({ay_recip, ax_recip})
  );

  // A*R as magnitudes (stages STAGE_RECIP+1 to STAGE_STEP)
  logic [AR_W-1:0] ax_r;
  logic [AR_W-1:0] ay_r;
  logic [     1:0] a_neg;

  asw_flow_mul #(
      .A_W(A_W),
      .B_W(RECIP_W)
  ) u_mul_step_x (
      .i_clk    (i_clk),
      .i_a      (ax_recip[A_W-1:0]),
      .i_b      (reciprocal),
      .o_product(ax_r)
  );

  asw_flow_mul #(
      .A_W(A_W),
      .B_W(RECIP_W)
  ) u_mul_step_y (
      .i_clk    (i_clk),
      .i_a      (ay_recip[A_W-1:0]),
      .i_b      (reciprocal),
      .o_product(ay_r)
  );

  asw_flow_delay #(
      .WIDTH(2),
      .DEPTH(MUL_LATENCY)
  ) u_delay_a_sign (
      .i_clk (i_clk),
      .i_data({ay_recip[A_W], ax_recip[A_W]}),
      .o_data(a_neg)
  );

  // Signed product, rounded before the negation so that a zero mismatch
  // gives a zero step
  logic signed [ AR_W:0] px_r;
  logic signed [ AR_W:0] py_r;
  logic signed [Q_W-1:0] px_round;
  logic signed [Q_W-1:0] py_round;
  logic signed [Q_W-1:0] step_x_r;
  logic signed [Q_W-1:0] step_y_r;

  always_ff @(posedge i_clk) begin
    px_r <= a_neg[0] ? -$signed((AR_W + 1)'(ax_r)) : $signed((AR_W + 1)'(ax_r));
    py_r <= a_neg[1] ? -$signed((AR_W + 1)'(ay_r)) : $signed((AR_W + 1)'(ay_r));
  end

  assign px_round = Q_W'((px_r + (AR_W + 1)'(1 << 23)) >>> 24);
  assign py_round = Q_W'((py_r + (AR_W + 1)'(1 << 23)) >>> 24);

  always_ff @(posedge i_clk) begin
    step_x_r <= -px_round;
    step_y_r <= -py_round;
  end

  // d + step, clamped
  logic [VEC_PAIR_W-1:0] vector_step;
  logic signed [Q_W:0] sum_x_r;
  logic signed [Q_W:0] sum_y_r;
  flow_vec_t update_x_r;
  flow_vec_t update_y_r;

  asw_flow_delay #(
      .WIDTH(VEC_PAIR_W),
      .DEPTH(STAGE_UPDATE - 2)
  ) u_delay_vector_step (
      .i_clk (i_clk),
      .i_data(vector_s0_r),
      .o_data(vector_step)
  );

  function automatic flow_vec_t clamp_vec(logic signed [Q_W:0] value);
    if (value > (Q_W + 1)'(VEC_MAX)) begin
      return flow_vec_t'(VEC_MAX);
    end else if (value < (Q_W + 1)'(VEC_MIN)) begin
      return flow_vec_t'(VEC_MIN);
    end
    return flow_vec_t'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    sum_x_r <= (Q_W + 1)'($signed(vector_step[FLOW_VEC_W-1:0])) + (Q_W + 1)'(step_x_r);
    sum_y_r <= (Q_W + 1)'($signed(vector_step[VEC_PAIR_W-1:FLOW_VEC_W])) + (Q_W + 1)'(step_y_r);
  end

  always_ff @(posedge i_clk) begin
    update_x_r <= clamp_vec(sum_x_r);
    update_y_r <= clamp_vec(sum_y_r);
  end

  // Square root of the discriminant (stages 6 to STAGE_ROOT)
  logic [ROOT_W-1:0] root;
  logic              root_valid;
  logic              root_user;

  asw_flow_isqrt #(
      .IN_W  (DISC_W),
      .USER_W(1)
  ) u_isqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[STAGE_PRODUCT+1]),
      .i_value(disc_s5_r),
      .i_user (1'b0),
      .o_valid(root_valid),
      .o_root (root),
      .o_user (root_user)
  );

  // Minimum eigenvalue
  localparam int LAMBDA_W = ROOT_W + 2;

  logic [SUM_W-1:0] gsum_root;
  logic signed [LAMBDA_W-1:0] lambda_r;

  asw_flow_delay #(
      .WIDTH(SUM_W),
      .DEPTH(STAGE_ROOT - STAGE_PRODUCT - 1)
  ) u_delay_gsum_root (
      .i_clk (i_clk),
      .i_data(gsum_s5_r),
      .o_data(gsum_root)
  );

  always_ff @(posedge i_clk) begin
    lambda_r <= ($signed(LAMBDA_W'(gsum_root)) - $signed(LAMBDA_W'(root))) >>> 1;
  end

  // Threshold test and confidence
  logic [15:0] threshold_lambda;
  logic        singular_r;
  logic [ 7:0] confidence_r;

  asw_flow_delay #(
      .WIDTH(16),
      .DEPTH(STAGE_LAMBDA)
  ) u_delay_threshold (
      .i_clk (i_clk),
      .i_data(threshold_s0_r),
      .o_data(threshold_lambda)
  );

  logic det_positive_late;

  asw_flow_delay #(
      .WIDTH(1),
      .DEPTH(STAGE_LAMBDA - 6)
  ) u_delay_det_positive (
      .i_clk (i_clk),
      .i_data(det_positive_s6_r),
      .o_data(det_positive_late)
  );

  always_ff @(posedge i_clk) begin
    singular_r <= !det_positive_late || lambda_r < $signed(LAMBDA_W'({threshold_lambda, 4'b0000}));
    if (lambda_r[LAMBDA_W-1]) begin
      confidence_r <= '0;
    end else if ((lambda_r >>> 10) > 255) begin
      confidence_r <= 8'hFF;
    end else begin
      confidence_r <= 8'(lambda_r >>> 10);
    end
  end

  // Output selection
  logic [VEC_PAIR_W-1:0] vector_decide;
  logic [VEC_PAIR_W-1:0] update_decide;
  logic [GRAD_USER_W-1:0] user_decide;
  flow_vec_t out_x_r;
  flow_vec_t out_y_r;
  logic [7:0] confidence_out_r;
  logic singular_out_r;
  logic [GRAD_USER_W-1:0] user_out_r;

  asw_flow_delay #(
      .WIDTH(VEC_PAIR_W + GRAD_USER_W),
      .DEPTH(STAGE_DECIDE)
  ) u_delay_vector_out (
      .i_clk (i_clk),
      .i_data({vector_s0_r, result_s0_r.user}),
      .o_data({vector_decide, user_decide})
  );

  asw_flow_delay #(
      .WIDTH(VEC_PAIR_W),
      .DEPTH(STAGE_DECIDE - STAGE_UPDATE)
  ) u_delay_update (
      .i_clk (i_clk),
      .i_data({update_y_r, update_x_r}),
      .o_data(update_decide)
  );

  always_ff @(posedge i_clk) begin
    {out_y_r, out_x_r} <= singular_r ? vector_decide : update_decide;
    confidence_out_r <= confidence_r;
    singular_out_r <= singular_r;
    user_out_r <= user_decide;
  end

  assign o_valid = valid_r[STAGE_OUT] && i_rst_n;
  assign o_vx = out_x_r;
  assign o_vy = out_y_r;
  assign o_confidence = confidence_out_r;
  assign o_singular = singular_out_r;
  assign o_user = user_out_r;

  logic unused;
  assign unused = ^{recip_user, root_user};

`ifndef SYNTHESIS
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid == valid_r[STAGE_RECIP]);

  a_root_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) root_valid == valid_r[STAGE_ROOT]);
`endif

endmodule
