// Unsigned multiplier built from 16x16 partial products over three stages
module asw_flow_mul #(
    parameter  int A_W = 24,
    parameter  int B_W = 24,
    localparam int P_W = A_W + B_W
) (
    input  logic           i_clk,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic [P_W-1:0] o_product
);

  localparam int HALF_W = 16;
  localparam int WORD_W = 2 * HALF_W;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [WORD_W-1:0] word_t;

  word_t a_wide;
  word_t b_wide;

  assign a_wide = WORD_W'(i_a);
  assign b_wide = WORD_W'(i_b);

  // Partial products
  word_t low_low_r;
  word_t low_high_r;
  word_t high_low_r;
  word_t high_high_r;

  always_ff @(posedge i_clk) begin
    low_low_r   <= WORD_W'(half_t'(a_wide)) * WORD_W'(half_t'(b_wide));
    low_high_r  <= WORD_W'(half_t'(a_wide)) * WORD_W'(b_wide[WORD_W-1:HALF_W]);
    high_low_r  <= WORD_W'(a_wide[WORD_W-1:HALF_W]) * WORD_W'(half_t'(b_wide));
    high_high_r <= WORD_W'(a_wide[WORD_W-1:HALF_W]) * WORD_W'(b_wide[WORD_W-1:HALF_W]);
  end

  // Cross terms
  logic  [WORD_W:0] cross_r;
  word_t            low_low_s2_r;
  word_t            high_high_s2_r;

  always_ff @(posedge i_clk) begin
    cross_r        <= (WORD_W + 1)'(low_high_r) + (WORD_W + 1)'(high_low_r);
    low_low_s2_r   <= low_low_r;
    high_high_s2_r <= high_high_r;
  end

  // Final sum above the low half
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*WORD_W-1:0] product_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    product_r[HALF_W-1:0] <= low_low_s2_r[HALF_W-1:0];
    product_r[2*WORD_W-1:HALF_W] <= {high_high_s2_r, low_low_s2_r[WORD_W-1:HALF_W]}
        + (2 * WORD_W - HALF_W)'(cross_r);
  end

  assign o_product = P_W'(product_r);

endmodule
