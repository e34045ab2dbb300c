// Pipelined reciprocal of a normalized 24-bit mantissa. The seed comes from
// a 256-entry table and two Newton-Raphson steps refine it. Every product is
// split into partial products of at most 8x16 or 16x9 bits, and a stage holds
// either multiplies or adds. A 16x16 product does not keep the synthesis
// margin in one stage, so each is taken as two 8x16 products that the next
// stage puts together.
module asw_recip
  import asw_recip_pkg::*;
#(
    parameter int USER_W = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_advance,
    input  logic                  i_valid,
    input  logic [MANTISSA_W-1:0] i_mantissa,
    input  logic [    USER_W-1:0] i_user,
    output logic                  o_valid,
    output logic [   RECIP_W-1:0] o_reciprocal,
    output logic [    USER_W-1:0] o_user
);

  localparam int HALF_W = 16;
  localparam int MANTISSA_HI_W = MANTISSA_W - HALF_W;
  localparam int RECIP_HI_W = RECIP_W - HALF_W;
  localparam int PRODUCT_W = 2 * HALF_W;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int E1_W = 24;
  localparam int E2_W = 25;
  localparam int STEP2_SHIFT = 23;
  localparam int FINAL_SHIFT = 24;
  localparam int BYTE_W = 8;
  localparam int BYTE_PRODUCT_W = BYTE_W + HALF_W;

  typedef logic [MANTISSA_W-1:0] mantissa_t;
  typedef logic [SEED_W-1:0] seed_t;
  typedef logic [RECIP_W-1:0] recip_t;
  typedef logic [1:0][BYTE_PRODUCT_W-1:0] byte_products_t;

  // Two byte products of one 16-bit operand, put back together
  function automatic logic [PRODUCT_W-1:0] join_bytes(byte_products_t part);
    return PRODUCT_W'(part[0]) + (PRODUCT_W'(part[1]) << BYTE_W);
  endfunction

  // Valid and user shift along with the data
  logic [LATENCY-1:0] valid_r;
  logic [ USER_W-1:0] user_r  [LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      user_r[0] <= i_user;
      for (int stage = 1; stage < LATENCY; stage++) begin
        user_r[stage] <= user_r[stage-1];
      end
    end
  end

  // Seed lookup (stage 1)
  mantissa_t mantissa_s1_r;
  seed_t     seed_s1_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mantissa_s1_r <= i_mantissa;
      seed_s1_r <= SEED_TABLE[i_mantissa[MANTISSA_W-2-:SEED_INDEX_W]];
    end
  end

  // M*S partial products by the bytes of M (stage 2)
  mantissa_t                                 mantissa_s2_r;
  seed_t                                     seed_s2_r;
  logic           [MANTISSA_HI_W+SEED_W-1:0] ms_hi_s2_r;
  byte_products_t                            ms_lo_s2_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mantissa_s2_r <= mantissa_s1_r;
      seed_s2_r <= seed_s1_r;
      ms_hi_s2_r <= (MANTISSA_HI_W + SEED_W)'(mantissa_s1_r[MANTISSA_W-1:HALF_W])
          * (MANTISSA_HI_W + SEED_W)'(seed_s1_r);
      for (int b = 0; b < 2; b++) begin
        ms_lo_s2_r[b] <= BYTE_PRODUCT_W'(mantissa_s1_r[BYTE_W*b+:BYTE_W])
            * BYTE_PRODUCT_W'(seed_s1_r);
      end
    end
  end

  // Low half of M times S (stage 3)
  mantissa_t                            mantissa_s3_r;
  seed_t                                seed_s3_r;
  logic      [MANTISSA_HI_W+SEED_W-1:0] ms_hi_s3_r;
  logic      [           PRODUCT_W-1:0] ms_lo_s3_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mantissa_s3_r <= mantissa_s2_r;
      seed_s3_r <= seed_s2_r;
      ms_hi_s3_r <= ms_hi_s2_r;
      ms_lo_s3_r <= join_bytes(ms_lo_s2_r);
    end
  end

  // E1 = (2^40 - M*S) >> 16, where the low half only borrows (stage 4)
  mantissa_t            mantissa_s4_r;
  seed_t                seed_s4_r;
  logic      [E1_W-1:0] e1_s4_r;
  // The top bits are read only by the range checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  E1_W:0] e1_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    e1_full = (E1_W + 1)'(1 << E1_W) - (E1_W + 1)'(ms_hi_s3_r)
        - (E1_W + 1)'(ms_lo_s3_r[PRODUCT_W-1:HALF_W])
        - (E1_W + 1)'(ms_lo_s3_r[HALF_W-1:0] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mantissa_s4_r <= mantissa_s3_r;
      seed_s4_r <= seed_s3_r;
      e1_s4_r <= e1_full[E1_W-1:0];
    end
  end

  // S*E1 partial products by the bytes of E1 (stage 5)
  mantissa_t                               mantissa_s5_r;
  logic           [SEED_W+E1_W-HALF_W-1:0] se_hi_s5_r;
  byte_products_t                          se_lo_s5_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mantissa_s5_r <= mantissa_s4_r;
      se_hi_s5_r <= (SEED_W + E1_W - HALF_W)'(seed_s4_r)
          * (SEED_W + E1_W - HALF_W)'(e1_s4_r[E1_W-1:HALF_W]);
      for (int b = 0; b < 2; b++) begin
        se_lo_s5_r[b] <= BYTE_PRODUCT_W'(seed_s4_r) * BYTE_PRODUCT_W'(e1_s4_r[BYTE_W*b+:BYTE_W]);
      end
    end
  end

  // Low half of E1 times S (stage 6)
  mantissa_t                          mantissa_s6_r;
  logic      [SEED_W+E1_W-HALF_W-1:0] se_hi_s6_r;
  // The low 15 bits fall away in the shift of R1
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [         PRODUCT_W-1:0] se_lo_s6_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mantissa_s6_r <= mantissa_s5_r;
      se_hi_s6_r <= se_hi_s5_r;
      se_lo_s6_r <= join_bytes(se_lo_s5_r);
    end
  end

  // R1 = (S*E1) >> 15 (stage 7)
  mantissa_t mantissa_s7_r;
  recip_t    r1_s7_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mantissa_s7_r <= mantissa_s6_r;
      r1_s7_r <= {se_hi_s6_r, 1'b0} + RECIP_W'(se_lo_s6_r[PRODUCT_W-1:15]);
    end
  end

  // M*R1 partial products, the low half of M by bytes (stage 8)
  recip_t                                        r1_s8_r;
  byte_products_t                                mr_ll_s8_r;
  logic           [       HALF_W+RECIP_HI_W-1:0] mr_lh_s8_r;
  logic           [    MANTISSA_HI_W+HALF_W-1:0] mr_hl_s8_r;
  logic           [MANTISSA_HI_W+RECIP_HI_W-1:0] mr_hh_s8_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r1_s8_r <= r1_s7_r;
      for (int b = 0; b < 2; b++) begin
        mr_ll_s8_r[b] <= BYTE_PRODUCT_W'(mantissa_s7_r[BYTE_W*b+:BYTE_W])
            * BYTE_PRODUCT_W'(r1_s7_r[HALF_W-1:0]);
      end
      mr_lh_s8_r <= (HALF_W + RECIP_HI_W)'(mantissa_s7_r[HALF_W-1:0])
          * (HALF_W + RECIP_HI_W)'(r1_s7_r[RECIP_W-1:HALF_W]);
      mr_hl_s8_r <= (MANTISSA_HI_W + HALF_W)'(mantissa_s7_r[MANTISSA_W-1:HALF_W])
          * (MANTISSA_HI_W + HALF_W)'(r1_s7_r[HALF_W-1:0]);
      mr_hh_s8_r <= (MANTISSA_HI_W + RECIP_HI_W)'(mantissa_s7_r[MANTISSA_W-1:HALF_W])
          * (MANTISSA_HI_W + RECIP_HI_W)'(r1_s7_r[RECIP_W-1:HALF_W]);
    end
  end

  // Low halves of M and R1 multiplied (stage 9)
  recip_t                                r1_s9_r;
  logic   [               PRODUCT_W-1:0] mr_ll_s9_r;
  logic   [       HALF_W+RECIP_HI_W-1:0] mr_lh_s9_r;
  logic   [    MANTISSA_HI_W+HALF_W-1:0] mr_hl_s9_r;
  logic   [MANTISSA_HI_W+RECIP_HI_W-1:0] mr_hh_s9_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r1_s9_r <= r1_s8_r;
      mr_ll_s9_r <= join_bytes(mr_ll_s8_r);
      mr_lh_s9_r <= mr_lh_s8_r;
      mr_hl_s9_r <= mr_hl_s8_r;
      mr_hh_s9_r <= mr_hh_s8_r;
    end
  end

  // M*R1 in units of 2^23 and a low remainder (stage 10)
  localparam int MR_HIGH_W = 27;

  recip_t                 r1_s10_r;
  logic   [MR_HIGH_W-1:0] mr_high_s10_r;
  logic   [    SUM_W-1:0] mr_low_s10_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r1_s10_r <= r1_s9_r;
      mr_high_s10_r <= (MR_HIGH_W'(mr_hh_s9_r) << (2 * HALF_W - STEP2_SHIFT))
          + MR_HIGH_W'(mr_lh_s9_r[HALF_W+RECIP_HI_W-1:STEP2_SHIFT-HALF_W])
          + MR_HIGH_W'(mr_hl_s9_r[MANTISSA_HI_W+HALF_W-1:STEP2_SHIFT-HALF_W]);
      mr_low_s10_r <= SUM_W'(mr_ll_s9_r)
          + (SUM_W'(mr_lh_s9_r[STEP2_SHIFT-HALF_W-1:0]) << HALF_W)
          + (SUM_W'(mr_hl_s9_r[STEP2_SHIFT-HALF_W-1:0]) << HALF_W);
    end
  end

  // E2 = (2^48 - M*R1) >> 23, taken as 2^25 - ceil(M*R1 / 2^23) (stage 11)
  recip_t                 r1_s11_r;
  logic   [     E2_W-1:0] e2_s11_r;
  // The top bits are read only by the range checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [MR_HIGH_W-1:0] e2_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    e2_full = MR_HIGH_W'(1 << E2_W) - mr_high_s10_r
        - MR_HIGH_W'(mr_low_s10_r[SUM_W-1:STEP2_SHIFT])
        - MR_HIGH_W'(mr_low_s10_r[STEP2_SHIFT-1:0] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r1_s11_r <= r1_s10_r;
      e2_s11_r <= e2_full[E2_W-1:0];
    end
  end

  // R1*E2 partial products, the low half of R1 by bytes (stage 12)
  localparam int E2_HI_W = E2_W - HALF_W;

  byte_products_t                          re_ll_s12_r;
  logic           [    HALF_W+E2_HI_W-1:0] re_lh_s12_r;
  logic           [ RECIP_HI_W+HALF_W-1:0] re_hl_s12_r;
  logic           [RECIP_HI_W+E2_HI_W-1:0] re_hh_s12_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int b = 0; b < 2; b++) begin
        re_ll_s12_r[b] <= BYTE_PRODUCT_W'(r1_s11_r[BYTE_W*b+:BYTE_W])
            * BYTE_PRODUCT_W'(e2_s11_r[HALF_W-1:0]);
      end
      re_lh_s12_r <= (HALF_W + E2_HI_W)'(r1_s11_r[HALF_W-1:0])
          * (HALF_W + E2_HI_W)'(e2_s11_r[E2_W-1:HALF_W]);
      re_hl_s12_r <= (RECIP_HI_W + HALF_W)'(r1_s11_r[RECIP_W-1:HALF_W])
          * (RECIP_HI_W + HALF_W)'(e2_s11_r[HALF_W-1:0]);
      re_hh_s12_r <= (RECIP_HI_W + E2_HI_W)'(r1_s11_r[RECIP_W-1:HALF_W])
          * (RECIP_HI_W + E2_HI_W)'(e2_s11_r[E2_W-1:HALF_W]);
    end
  end

  // Low halves of R1 and E2 multiplied (stage 13)
  logic [         PRODUCT_W-1:0] re_ll_s13_r;
  logic [    HALF_W+E2_HI_W-1:0] re_lh_s13_r;
  logic [ RECIP_HI_W+HALF_W-1:0] re_hl_s13_r;
  logic [RECIP_HI_W+E2_HI_W-1:0] re_hh_s13_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      re_ll_s13_r <= join_bytes(re_ll_s12_r);
      re_lh_s13_r <= re_lh_s12_r;
      re_hl_s13_r <= re_hl_s12_r;
      re_hh_s13_r <= re_hh_s12_r;
    end
  end

  // R1*E2 + 2^23 in units of 2^24 and a low remainder (stage 14)
  localparam int RE_HIGH_W = 27;

  logic [RE_HIGH_W-1:0] re_high_s14_r;
  logic [SUM_W-1:FINAL_SHIFT] re_carry_s14_r;
  // Only the carry out of the low 24 bits reaches R
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] re_low;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    re_low = SUM_W'(re_ll_s13_r) + (SUM_W'(re_lh_s13_r[FINAL_SHIFT-HALF_W-1:0]) << HALF_W)
        + (SUM_W'(re_hl_s13_r[FINAL_SHIFT-HALF_W-1:0]) << HALF_W) + SUM_W'(1 << (FINAL_SHIFT - 1));
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      re_high_s14_r <= (RE_HIGH_W'(re_hh_s13_r) << (2 * HALF_W - FINAL_SHIFT))
          + RE_HIGH_W'(re_lh_s13_r[HALF_W+E2_HI_W-1:FINAL_SHIFT-HALF_W])
          + RE_HIGH_W'(re_hl_s13_r[RECIP_HI_W+HALF_W-1:FINAL_SHIFT-HALF_W]);
      re_carry_s14_r <= re_low[SUM_W-1:FINAL_SHIFT];
    end
  end

  // R = (R1*E2 + 2^23) >> 24 (stage 15)
  recip_t recip_s15_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      recip_s15_r <= RECIP_W'(re_high_s14_r + RE_HIGH_W'(re_carry_s14_r));
    end
  end

  assign o_valid      = valid_r[LATENCY-1] && i_rst_n;
  assign o_reciprocal = recip_s15_r;
  assign o_user       = user_r[LATENCY-1];

`ifndef SYNTHESIS
  // Checks
  initial begin
    assert (LATENCY == 15)
    else $fatal(1, "asw_recip_pkg::LATENCY does not match the stages of asw_recip");
  end

  a_mantissa_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_mantissa[MANTISSA_W-1]);

  a_e1_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] |-> e1_full[E1_W] == 1'b0);

  a_e2_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[9] |-> e2_full[MR_HIGH_W-1:E2_W] == '0 && e2_full[E2_W-1]);

  a_reciprocal_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_reciprocal <= RECIP_W'(1 << 24) && o_reciprocal >= RECIP_W'(1 << 23));
`endif

endmodule
