// Conversion of a block's nearest sample to the block depth code, one block a
// clock and without a stall. The sample becomes a fraction d of full scale,
// and B + s*d is normalized to a 24-bit mantissa for the common reciprocal.
// The 16-bit mantissas of A and of the reciprocal are multiplied in stages of
// their own, and the product is rounded to the code.
module asw_dep_convert
  import asw_pkg::*;
  import asw_recip_pkg::*;
  import asw_dep_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // The geometry of the job is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dep_job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_abort,

    input logic       i_valid,
    input key_t       i_sample,
    input block_tag_t i_tag,

    output logic        o_valid,
    output depth_code_t o_code,
    output block_tag_t  o_tag,
    output logic        o_busy
);

  localparam int DENOM_W = 34;
  localparam int SHIFT_W = 6;
  localparam int PRODUCT_W = 32;
  localparam int PARTIAL_W = 24;
  localparam int EXPONENT_W = 8;
  localparam int USER_W = $bits(block_tag_t) + 1 + SHIFT_W;
  localparam int HEAD_STAGES = 4;
  localparam int TAIL_STAGES = 5;
  localparam depth_code_t CODE_MAX = 16'hFFFE;

  typedef logic signed [DENOM_W-1:0] denom_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic signed [EXPONENT_W-1:0] exponent_t;

  // Fraction of full scale: D16 by bit replication, D32F rounded to 2^-24
  // The sign of a cleaned sample is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fraction_t to_fraction(key_t sample, depth_format_e format);
    logic [ 7:0] exponent;
    logic [24:0] significand;
    logic [ 7:0] shift;
    if (format == DEPTH_D16) return fraction_t'({sample[15:0], 8'h00}) + fraction_t'(sample[15:8]);
    exponent = sample[30:23];
    if (sample[30:0] >= FLOAT_ONE[30:0]) return fraction_t'(1 << 24);
    if (exponent == '0) return '0;
    significand = {1'b1, sample[22:0], 1'b0};
    shift = 8'd126 - exponent;
    if (shift > 8'd25) return '0;
    return fraction_t'(((significand >> shift) + 25'd1) >> 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The far value of the direction: zero for reversed depth, full scale for forward depth
  function automatic logic is_far(fraction_t fraction, depth_format_e format, logic reversed);
    if (reversed) return fraction == '0;
    if (format == DEPTH_D16) return fraction == fraction_t'(24'hFF_FFFF);
    return fraction == fraction_t'(1 << 24);
  endfunction

  // Position of the leading one
  function automatic shift_t leading_one(logic [DENOM_W-2:0] value);
    shift_t position;
    position = '0;
    for (int bit_index = 0; bit_index < DENOM_W - 1; bit_index++) begin
      if (value[bit_index]) position = shift_t'(bit_index);
    end
    return position;
  endfunction

  // Fraction (stage 1)
  logic       [HEAD_STAGES-1:0] valid_r;
  block_tag_t                   tag_s1_r;
  block_tag_t                   tag_s2_r;
  block_tag_t                   tag_s3_r;
  block_tag_t                   tag_s4_r;
  fraction_t                    fraction_s1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= i_abort ? '0 : {valid_r[HEAD_STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    fraction_s1_r <= to_fraction(i_sample, i_job.format);
    tag_s1_r <= i_tag;
  end

  // B + s*d and the far test (stage 2)
  denom_t denom_s2_r;
  logic   far_s2_r;

  always_ff @(posedge i_clk) begin
    denom_s2_r <= i_job.proj_negative ?
        denom_t'({2'b00, i_job.proj_b}) - denom_t'({9'd0, fraction_s1_r}) :
        denom_t'({2'b00, i_job.proj_b}) + denom_t'({9'd0, fraction_s1_r});
    far_s2_r <= is_far(fraction_s1_r, i_job.format, i_job.reversed);
    tag_s2_r <= tag_s1_r;
  end

  // Leading one of B + s*d (stage 3). Zero or less is the far value.
  denom_t denom_s3_r;
  shift_t position_s3_r;
  logic   far_s3_r;

  always_ff @(posedge i_clk) begin
    denom_s3_r <= denom_s2_r;
    position_s3_r <= leading_one(denom_s2_r[DENOM_W-2:0]);
    far_s3_r <= far_s2_r || denom_s2_r <= 0;
    tag_s3_r <= tag_s2_r;
  end

  // 24-bit mantissa, the bits below it cut off (stage 4)
  logic   [MANTISSA_W-1:0] mantissa_s4_r;
  shift_t                  position_s4_r;
  logic                    far_s4_r;

  always_ff @(posedge i_clk) begin
    if (position_s3_r >= shift_t'(MANTISSA_W - 1)) begin
      mantissa_s4_r <= MANTISSA_W'(denom_s3_r >> (position_s3_r - shift_t'(MANTISSA_W - 1)));
    end else begin
      mantissa_s4_r <= MANTISSA_W'(denom_s3_r << (shift_t'(MANTISSA_W - 1) - position_s3_r));
    end
    position_s4_r <= position_s3_r;
    far_s4_r <= far_s3_r;
    tag_s4_r <= tag_s3_r;
  end

  // Reciprocal
  logic               recip_valid;
  logic [RECIP_W-1:0] reciprocal;
  logic [ USER_W-1:0] recip_user;
  logic [LATENCY-1:0] recip_busy_r;

  asw_recip #(
      .USER_W(USER_W)
  ) u_recip (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (1'b1),
      .i_valid     (valid_r[HEAD_STAGES-1] && !i_abort),
      .i_mantissa  (far_s4_r ? MANTISSA_W'(1 << (MANTISSA_W - 1)) : mantissa_s4_r),
      .i_user      ({tag_s4_r, far_s4_r, position_s4_r}),
      .o_valid     (recip_valid),
      .o_reciprocal(reciprocal),
      .o_user      (recip_user)
  );

  // Blocks inside the reciprocal, so that an abort waits for them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) recip_busy_r <= '0;
    else recip_busy_r <= {recip_busy_r[LATENCY-2:0], valid_r[HEAD_STAGES-1] && !i_abort};
  end

  // 16-bit mantissa of the reciprocal
  logic       [TAIL_STAGES-1:0] tail_valid_r;
  logic       [           15:0] recip_mantissa_t1_r;
  exponent_t                    exponent_t1_r;
  logic                         far_t1_r;
  block_tag_t                   tag_t1_r;
  block_tag_t                   tag_t2_r;
  block_tag_t                   tag_t3_r;
  block_tag_t                   tag_t4_r;
  block_tag_t                   tag_t5_r;
  shift_t                       recip_position;
  logic                         recip_far;
  block_tag_t                   recip_tag;

  assign {recip_tag, recip_far, recip_position} = recip_user;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= '0;
    end else begin
      tail_valid_r <= i_abort ? '0 : {tail_valid_r[TAIL_STAGES-2:0], recip_valid};
    end
  end

  // Z = A * 2^16 / (B + s*d). With A = Am * 2^(a - 15), the reciprocal R ~ 2^47 / M and
  // B + s*d = M * 2^(k - 23), Z = Am * Rm * 2^(a + r - k - 23), r the shift of Rm.
  always_ff @(posedge i_clk) begin
    recip_mantissa_t1_r <= reciprocal[RECIP_W-1] ? reciprocal[RECIP_W-1-:16] :
        reciprocal[RECIP_W-2-:16];
    exponent_t1_r <= exponent_t'(i_job.a_exponent) - exponent_t'(recip_position) +
        (reciprocal[RECIP_W-1] ? exponent_t'(9) : exponent_t'(8)) - exponent_t'(23);
    far_t1_r <= recip_far;
    tag_t1_r <= recip_tag;
  end

  // Am * Rm as two 16x8 products, because a whole 16x16 product is too close to the period,
  // and their sum in the next stage
  logic      [PARTIAL_W-1:0] partial_low_t2_r;
  logic      [PARTIAL_W-1:0] partial_high_t2_r;
  exponent_t                 exponent_t2_r;
  logic                      far_t2_r;

  always_ff @(posedge i_clk) begin
    partial_low_t2_r <= PARTIAL_W'(i_job.a_mantissa) * PARTIAL_W'(recip_mantissa_t1_r[7:0]);
    partial_high_t2_r <= PARTIAL_W'(i_job.a_mantissa) * PARTIAL_W'(recip_mantissa_t1_r[15:8]);
    exponent_t2_r <= exponent_t1_r;
    far_t2_r <= far_t1_r;
    tag_t2_r <= tag_t1_r;
  end

  logic      [PRODUCT_W-1:0] product_t3_r;
  exponent_t                 exponent_t3_r;
  logic                      far_t3_r;

  always_ff @(posedge i_clk) begin
    product_t3_r <= (PRODUCT_W'(partial_high_t2_r) << 8) + PRODUCT_W'(partial_low_t2_r);
    exponent_t3_r <= exponent_t2_r;
    far_t3_r <= far_t2_r;
    tag_t3_r <= tag_t2_r;
  end

  // Normalized product: the code exponent is E + 5, with Z = 1.m * 2^E
  logic      [12:0] rounding_t4_r;
  exponent_t        code_exponent_t4_r;
  logic             far_t4_r;

  always_ff @(posedge i_clk) begin
    if (product_t3_r[PRODUCT_W-1]) begin
      rounding_t4_r <= product_t3_r[PRODUCT_W-1-:13];
      code_exponent_t4_r <= exponent_t3_r + exponent_t'(31 + 5);
    end else begin
      rounding_t4_r <= product_t3_r[PRODUCT_W-2-:13];
      code_exponent_t4_r <= exponent_t3_r + exponent_t'(30 + 5);
    end
    far_t4_r <= far_t3_r;
    tag_t4_r <= tag_t3_r;
  end

  // Code, rounded half up, small values with exponent 0, large ones held at 0xFFFE
  depth_code_t code_t5_r;

  always_ff @(posedge i_clk) begin
    // Bit 11 is the leading one, which the code leaves out
    /* verilator lint_off UNUSEDSIGNAL */
    logic      [12:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    exponent_t        exponent;
    logic      [12:0] subnormal;
    rounded  = 13'((14'(rounding_t4_r) + 14'd1) >> 1);
    exponent = code_exponent_t4_r + exponent_t'(rounded[12]);
    if (far_t4_r) begin
      code_t5_r <= DEPTH_CODE_FAR;
    end else if (i_job.a_zero) begin
      code_t5_r <= '0;
    end else if (code_exponent_t4_r >= exponent_t'(1)) begin
      // A carry of the rounding leaves mantissa bits of zero and moves the exponent up
      if (exponent > exponent_t'(31) || (exponent == exponent_t'(31) && rounded[10:0] == '1)) begin
        code_t5_r <= CODE_MAX;
      end else begin
        code_t5_r <= {exponent[DEPTH_EXP_W-1:0], rounded[DEPTH_MANT_W-1:0]};
      end
    end else if (code_exponent_t4_r > -exponent_t'(12)) begin
      subnormal = rounding_t4_r >> (exponent_t'(1) - code_exponent_t4_r);
      code_t5_r <= depth_code_t'(13'((subnormal + 13'd1) >> 1));
    end else begin
      code_t5_r <= '0;
    end
    tag_t5_r <= tag_t4_r;
  end

  assign o_valid = tail_valid_r[TAIL_STAGES-1];
  assign o_code  = code_t5_r;
  assign o_tag   = tag_t5_r;
  assign o_busy  = |valid_r || |recip_busy_r || |tail_valid_r;

`ifndef SYNTHESIS
  // Checks
  a_mantissa_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[HEAD_STAGES-1] && !far_s4_r |-> mantissa_s4_r[MANTISSA_W-1]);

  a_one_block_a_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid |-> recip_busy_r[LATENCY-1]);
`endif

endmodule
