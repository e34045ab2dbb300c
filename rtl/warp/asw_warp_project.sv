// Projection of the four lanes to source positions Px and Py in 1/256 pixel.
// D is clamped and normalized to a 24-bit mantissa for the reciprocal units,
// while X and Y are shifted by the same exponent and saturated to A and B.
// The products A*R and B*R are built from 8-bit slices of A, put together as
// 16x16 partial products in the next stage, summed over two more, and rounded.
module asw_warp_project
  import asw_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_advance,
    input  logic                   i_valid,
    input  beat_meta_t             i_meta,
    input  dot_t       [LANES-1:0] i_x,
    input  dot_t       [LANES-1:0] i_y,
    input  dot_t       [LANES-1:0] i_d,
    output logic                   o_valid,
    output beat_meta_t             o_meta,
    output pos_t       [LANES-1:0] o_px,
    output pos_t       [LANES-1:0] o_py
);

  localparam int RECIP_LATENCY = asw_recip_pkg::LATENCY;
  localparam int STAGES = 3 + RECIP_LATENCY + 4;
  localparam int K_MIN = 37;
  localparam int K_STEPS = 10;
  localparam int K_INDEX_W = 4;
  localparam int MANT_LOW = K_MIN - (MANT_W - 1);
  localparam int D_TOP_W = DOT_W - 1 - MANT_LOW;
  localparam int AB_SHIFT_MIN = K_MIN - 20;
  localparam int AB_RAW_W = DOT_W - AB_SHIFT_MIN;
  localparam int HALF_W = 16;
  localparam int AB_HI_W = AB_W - HALF_W;
  localparam int RECIP_HI_W = RECIP_W - HALF_W;
  localparam int ROUND_BIT = 23;
  localparam int POS_SHIFT = 24;
  localparam int UPPER_W = 34;
  localparam int TOTAL_W = UPPER_W + HALF_W;
  localparam int LOWER_W = 2 * HALF_W + RECIP_HI_W + 1;
  localparam int BYTE_W = 8;

  typedef logic signed [AB_W-1:0] ab_t;
  typedef logic signed [AB_RAW_W-1:0] ab_raw_t;
  typedef logic signed [AB_HI_W+HALF_W:0] high_low_t;
  typedef logic signed [AB_HI_W+RECIP_HI_W:0] high_high_t;
  typedef logic signed [UPPER_W-1:0] upper_t;

  // Beat metadata along the whole stage chain
  logic       [STAGES-1:0] valid_r;
  beat_meta_t              meta_r  [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      meta_r[0] <= i_meta;
      for (int s = 1; s < STAGES; s++) begin
        meta_r[s] <= meta_r[s-1];
      end
    end
  end

  // Clamp D and find its leading one
  logic [LANES-1:0][K_INDEX_W-1:0] k_index_s1_r;
  logic [LANES-1:0][  D_TOP_W-1:0] d_top_s1_r;
  dot_t [LANES-1:0]                x_s1_r;
  dot_t [LANES-1:0]                y_s1_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int l = 0; l < LANES; l++) begin
        x_s1_r[l]       <= i_x[l];
        y_s1_r[l]       <= i_y[l];
        k_index_s1_r[l] <= '0;
        d_top_s1_r[l]   <= D_TOP_W'(i_d[l][DOT_W-2:MANT_LOW]);
        if (i_d[l][DOT_W-1] || i_d[l][DOT_W-2:K_MIN] == '0) begin
          d_top_s1_r[l] <= D_TOP_W'(1) << (MANT_W - 1);
        end else begin
          for (int k = 0; k < K_STEPS; k++) begin
            if (i_d[l][K_MIN+k]) k_index_s1_r[l] <= K_INDEX_W'(k);
          end
        end
      end
    end
  end

  // Normalize
  logic    [LANES-1:0][MANT_W-1:0] mant_s2_r;
  ab_raw_t [LANES-1:0]             a_raw_s2_r;
  ab_raw_t [LANES-1:0]             b_raw_s2_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int l = 0; l < LANES; l++) begin
        mant_s2_r[l]  <= MANT_W'(d_top_s1_r[l] >> k_index_s1_r[l]);
        a_raw_s2_r[l] <= AB_RAW_W'(x_s1_r[l] >>> (AB_SHIFT_MIN + 32'(k_index_s1_r[l])));
        b_raw_s2_r[l] <= AB_RAW_W'(y_s1_r[l] >>> (AB_SHIFT_MIN + 32'(k_index_s1_r[l])));
      end
    end
  end

  // Saturate A and B
  function automatic ab_t saturate(ab_raw_t value);
    if (value > ab_raw_t'((1 <<< (AB_W - 1)) - 1)) return ab_t'((1 <<< (AB_W - 1)) - 1);
    if (value < -ab_raw_t'(1 <<< (AB_W - 1))) return ab_t'(-(1 <<< (AB_W - 1)));
    return ab_t'(value);
  endfunction

  logic [LANES-1:0][MANT_W-1:0] mant_s3_r;
  ab_t  [LANES-1:0]             a_s3_r;
  ab_t  [LANES-1:0]             b_s3_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int l = 0; l < LANES; l++) begin
        mant_s3_r[l] <= mant_s2_r[l];
        a_s3_r[l]    <= saturate(a_raw_s2_r[l]);
        b_s3_r[l]    <= saturate(b_raw_s2_r[l]);
      end
    end
  end

  // Reciprocal of the mantissa, A and B ride along as user bits
  logic [LANES-1:0][RECIP_W-1:0] recip;
  logic [LANES-1:0][ 2*AB_W-1:0] recip_user;
  logic [LANES-1:0]              recip_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_recip
    asw_recip #(
        .USER_W(2 * AB_W)
    ) u_recip (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_advance   (i_advance),
        .i_valid     (valid_r[2]),
        .i_mantissa  (mant_s3_r[l]),
        .i_user      ({a_s3_r[l], b_s3_r[l]}),
        .o_valid     (recip_valid[l]),
        .o_reciprocal(recip[l]),
        .o_user      (recip_user[l])
    );
  end

  // Partial products of A*R and B*R. The low 16 bits of A go in as two bytes,
  // so no product of this stage is wider than 8x17 bits.
  logic       [LANES-1:0][1:0][1:0][    BYTE_W+HALF_W-1:0] low_low_r1_r;
  logic       [LANES-1:0][1:0][1:0][BYTE_W+RECIP_HI_W-1:0] low_high_r1_r;
  high_low_t  [LANES-1:0][1:0]                             hl_r1_r;
  high_high_t [LANES-1:0][1:0]                             hh_r1_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < 2; c++) begin
          logic [AB_W-1:0] operand;
          operand = c == 0 ? recip_user[l][2*AB_W-1:AB_W] : recip_user[l][AB_W-1:0];
          for (int b = 0; b < 2; b++) begin
            low_low_r1_r[l][c][b] <= (BYTE_W + HALF_W)'(operand[BYTE_W*b+:BYTE_W])
                * (BYTE_W + HALF_W)'(recip[l][HALF_W-1:0]);
            low_high_r1_r[l][c][b] <= (BYTE_W + RECIP_HI_W)'(operand[BYTE_W*b+:BYTE_W])
                * (BYTE_W + RECIP_HI_W)'(recip[l][RECIP_W-1:HALF_W]);
          end
          hl_r1_r[l][c] <= high_low_t'(signed'(operand[AB_W-1:HALF_W]))
              * high_low_t'(signed'({1'b0, recip[l][HALF_W-1:0]}));
          hh_r1_r[l][c] <= high_high_t'(signed'(operand[AB_W-1:HALF_W]))
              * high_high_t'(signed'({1'b0, recip[l][RECIP_W-1:HALF_W]}));
        end
      end
    end
  end

  // Low 16 bits of A put together
  logic       [LANES-1:0][1:0][         2*HALF_W-1:0] ll_r2_r;
  logic       [LANES-1:0][1:0][HALF_W+RECIP_HI_W-1:0] lh_r2_r;
  high_low_t  [LANES-1:0][1:0]                        hl_r2_r;
  high_high_t [LANES-1:0][1:0]                        hh_r2_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      hl_r2_r <= hl_r1_r;
      hh_r2_r <= hh_r1_r;
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < 2; c++) begin
          ll_r2_r[l][c] <= (2 * HALF_W)'(low_low_r1_r[l][c][0])
              + ((2 * HALF_W)'(low_low_r1_r[l][c][1]) << BYTE_W);
          lh_r2_r[l][c] <= (HALF_W + RECIP_HI_W)'(low_high_r1_r[l][c][0])
              + ((HALF_W + RECIP_HI_W)'(low_high_r1_r[l][c][1]) << BYTE_W);
        end
      end
    end
  end

  // Upper and lower sums with the rounding constant
  // LH goes with LL rather than with HL, to keep each sum at two variable terms
  upper_t [LANES-1:0][1:0]              upper_r3_r;
  logic   [LANES-1:0][1:0][LOWER_W-1:0] lower_r3_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < 2; c++) begin
          upper_r3_r[l][c] <= (upper_t'(hh_r2_r[l][c]) <<< HALF_W) + upper_t'(hl_r2_r[l][c]);
          lower_r3_r[l][c] <= (LOWER_W'(lh_r2_r[l][c]) << HALF_W) + LOWER_W'(ll_r2_r[l][c])
              + LOWER_W'(1 << ROUND_BIT);
        end
      end
    end
  end

  // Px and Py
  pos_t [LANES-1:0] px_r4_r;
  pos_t [LANES-1:0] py_r4_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int l = 0; l < LANES; l++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        // Only the bits of the rounded position are kept
        logic signed [TOTAL_W-1:0] total_x;
        logic signed [TOTAL_W-1:0] total_y;
        /* verilator lint_on UNUSEDSIGNAL */
        total_x = (TOTAL_W'(upper_r3_r[l][0]) <<< HALF_W) + TOTAL_W'(lower_r3_r[l][0]);
        total_y = (TOTAL_W'(upper_r3_r[l][1]) <<< HALF_W) + TOTAL_W'(lower_r3_r[l][1]);
        px_r4_r[l] <= total_x[POS_SHIFT+:POS_W];
        py_r4_r[l] <= total_y[POS_SHIFT+:POS_W];
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_meta  = meta_r[STAGES-1];
  assign o_px    = px_r4_r;
  assign o_py    = py_r4_r;

`ifndef SYNTHESIS
  // Checks
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recip_valid == {LANES{valid_r[2+RECIP_LATENCY]}});

  a_mantissa_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] |-> mant_s3_r[0][MANT_W-1] && mant_s3_r[1][MANT_W-1]
      && mant_s3_r[2][MANT_W-1] && mant_s3_r[3][MANT_W-1]);
`endif

endmodule
