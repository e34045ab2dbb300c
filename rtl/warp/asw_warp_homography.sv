// Dot products X, Y and D of the homography for the four lanes of each beat.
// We compute them exactly by adding constant steps along the walk (8*h_0 from
// beat to beat, 2*h_1 from row to row, 128*h_0 from one column block to the
// next). The start values of a run come from a bit-serial multiply-accumulate
// of 26 cycles, so no wide multiplier is needed. Every 48-bit sum is kept as
// three 16-bit parts with the carries between them held over, and a last stage
// takes the carries into the parts above them for each lane.
module asw_warp_homography
  import asw_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  h_coeff_t   [      H_COEFFS-1:0] i_coeff,
    input  logic                            i_setup_start,
    input  logic       [   BLOCK_COL_W-1:0] i_setup_block,
    input  coord_t                          i_setup_top,
    input  logic       [ROW_IN_STRIP_W-1:0] i_setup_row,
    output logic                            o_setup_done,
    input  logic                            i_advance,
    input  logic                            i_issue,
    input  logic                            i_step_row,
    input  logic                            i_step_block,
    input  logic                            i_valid,
    input  beat_meta_t                      i_meta,
    output logic                            o_valid,
    output beat_meta_t                      o_meta,
    output dot_t       [         LANES-1:0] o_x,
    output dot_t       [         LANES-1:0] o_y,
    output dot_t       [         LANES-1:0] o_d
);

  localparam int COMPONENTS = 3;
  localparam int CONSTANT_SHIFT = 13;
  localparam int BLOCK_SHIFT = 7;
  localparam int BEAT_SHIFT = 3;
  localparam int MULTIPLIER_W = COORD_W;
  localparam int COUNT_W = 4;
  localparam int PART_W = DOT_W / 3;

  // A 48-bit value in three 16-bit parts, each with the carry of the part
  // below held beside it instead of added in, so no carry chain of a step is
  // longer than 17 bits. The value is
  // (high + high_carry) * 2^32 + (middle + middle_carry) * 2^16 + low.
  typedef struct packed {
    logic [PART_W-1:0] high;
    logic              high_carry;
    logic [PART_W-1:0] middle;
    logic              middle_carry;
    logic [PART_W-1:0] low;
  } split_t;

  function automatic split_t split_of(dot_t value);
    split_t split;
    split.high         = value[3*PART_W-1:2*PART_W];
    split.high_carry   = 1'b0;
    split.middle       = value[2*PART_W-1:PART_W];
    split.middle_carry = 1'b0;
    split.low          = value[PART_W-1:0];
    return split;
  endfunction

  function automatic split_t split_add(split_t value, dot_t step);
    logic   [PART_W:0] low_sum;
    logic   [PART_W:0] middle_sum;
    split_t            sum;
    low_sum = {1'b0, value.low} + {1'b0, step[PART_W-1:0]};
    middle_sum = {1'b0, value.middle} + {1'b0, step[2*PART_W-1:PART_W]}
        + (PART_W + 1)'(value.middle_carry);
    sum.low = low_sum[PART_W-1:0];
    sum.middle_carry = low_sum[PART_W];
    sum.middle = middle_sum[PART_W-1:0];
    sum.high_carry = middle_sum[PART_W];
    sum.high = value.high + step[3*PART_W-1:2*PART_W] + PART_W'(value.high_carry);
    return sum;
  endfunction

  function automatic dot_t resolve(split_t value);
    logic [PART_W:0] middle_sum;
    middle_sum = {1'b0, value.middle} + (PART_W + 1)'(value.middle_carry);
    return {
      value.high + PART_W'(value.high_carry) + PART_W'(middle_sum[PART_W]),
      middle_sum[PART_W-1:0],
      value.low
    };
  endfunction

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_BASE,
    PH_CONSTANT,
    PH_BLOCK,
    PH_TOP,
    PH_ROW,
    PH_DONE
  } phase_e;

  phase_e                                     phase_r;
  logic       [  MULTIPLIER_W-1:0]            multiplier_r;
  logic       [       COUNT_W-1:0]            count_r;
  logic       [   BLOCK_COL_W-1:0]            setup_block_r;
  coord_t                                     setup_top_r;
  logic       [ROW_IN_STRIP_W-1:0]            setup_row_r;
  split_t     [    COMPONENTS-1:0]            acc_r;
  dot_t       [    COMPONENTS-1:0]            operand_r;
  split_t     [    COMPONENTS-1:0]            six_sum_r;
  dot_t       [    COMPONENTS-1:0]            six_r;
  split_t     [    COMPONENTS-1:0]            block_r;
  split_t     [    COMPONENTS-1:0]            row_r;
  split_t     [    COMPONENTS-1:0]            beat_r;
  split_t     [    COMPONENTS-1:0][LANES-1:0] lane_sum_r;
  dot_t       [    COMPONENTS-1:0][LANES-1:0] lane_r;
  logic                                       valid_r;
  beat_meta_t                                 meta_r;

  dot_t       [    COMPONENTS-1:0]            coeff_a;
  dot_t       [    COMPONENTS-1:0]            coeff_b;
  dot_t       [    COMPONENTS-1:0]            coeff_e;
  split_t     [    COMPONENTS-1:0]            acc_step;
  split_t     [    COMPONENTS-1:0]            block_step;
  split_t     [    COMPONENTS-1:0]            row_step;
  split_t     [    COMPONENTS-1:0]            beat_step;
  logic                                       count_end;

  // Coefficients of U, V and the constant per component
  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      coeff_a[c] = dot_t'(i_coeff[3*c]);
      coeff_b[c] = dot_t'(i_coeff[3*c+1]);
      coeff_e[c] = dot_t'(i_coeff[3*c+2]);
      acc_step[c] = multiplier_r[0] ? split_add(acc_r[c], operand_r[c]) : acc_r[c];
      block_step[c] = split_add(block_r[c], coeff_a[c] <<< BLOCK_SHIFT);
      row_step[c] = split_add(row_r[c], coeff_b[c] <<< 1);
      beat_step[c] = split_add(beat_r[c], coeff_a[c] <<< BEAT_SHIFT);
    end
  end

  assign count_end = count_r == '0;

  // Setup sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
    end else if (i_setup_start) begin
      phase_r <= PH_BASE;
    end else begin
      unique case (phase_r)
        PH_IDLE:     phase_r <= PH_IDLE;
        PH_BASE:     phase_r <= PH_CONSTANT;
        PH_CONSTANT: phase_r <= PH_BLOCK;
        PH_BLOCK:    if (count_end) phase_r <= PH_TOP;
        PH_TOP:      if (count_end) phase_r <= PH_ROW;
        PH_ROW:      if (count_end) phase_r <= PH_DONE;
        PH_DONE:     phase_r <= PH_DONE;
        default:     phase_r <= PH_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_setup_start) begin
      setup_block_r <= i_setup_block;
      setup_top_r   <= i_setup_top;
      setup_row_r   <= i_setup_row;
    end

    unique case (phase_r)
      PH_BASE: begin
        for (int c = 0; c < COMPONENTS; c++) begin
          acc_r[c]     <= split_add(split_of(coeff_a[c]), coeff_b[c]);
          six_sum_r[c] <= split_add(split_of(coeff_a[c] <<< 2), coeff_a[c] <<< 1);
        end
      end
      PH_CONSTANT: begin
        for (int c = 0; c < COMPONENTS; c++) begin
          acc_r[c]     <= split_add(acc_r[c], coeff_e[c] <<< CONSTANT_SHIFT);
          six_r[c]     <= resolve(six_sum_r[c]);
          operand_r[c] <= coeff_a[c] <<< BLOCK_SHIFT;
        end
        multiplier_r <= MULTIPLIER_W'(setup_block_r);
        count_r      <= COUNT_W'(BLOCK_COL_W - 1);
      end
      PH_BLOCK, PH_TOP, PH_ROW: begin
        for (int c = 0; c < COMPONENTS; c++) begin
          acc_r[c]     <= acc_step[c];
          operand_r[c] <= operand_r[c] <<< 1;
        end
        multiplier_r <= multiplier_r >> 1;
        count_r      <= count_r - 1'b1;
        if (count_end) begin
          for (int c = 0; c < COMPONENTS; c++) begin
            operand_r[c] <= coeff_b[c] <<< 1;
          end
          if (phase_r == PH_BLOCK) begin
            multiplier_r <= setup_top_r;
            count_r      <= COUNT_W'(COORD_W - 1);
          end else begin
            multiplier_r <= MULTIPLIER_W'(setup_row_r);
            count_r      <= COUNT_W'(ROW_IN_STRIP_W - 1);
          end
        end
      end
      default: begin
      end
    endcase
  end

  // Walk steps and lane values
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_TOP && count_end) begin
      block_r <= acc_step;
    end

    if (phase_r == PH_ROW && count_end) begin
      row_r  <= acc_step;
      beat_r <= acc_step;
    end else if (i_issue) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        if (i_step_block) begin
          block_r[c] <= block_step[c];
          row_r[c]   <= block_step[c];
          beat_r[c]  <= block_step[c];
        end else if (i_step_row) begin
          row_r[c]  <= row_step[c];
          beat_r[c] <= row_step[c];
        end else begin
          beat_r[c] <= beat_step[c];
        end
      end
    end

    if (i_issue) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        lane_sum_r[c][0] <= split_add(beat_r[c], '0);
        lane_sum_r[c][1] <= split_add(beat_r[c], coeff_a[c] <<< 1);
        lane_sum_r[c][2] <= split_add(beat_r[c], coeff_a[c] <<< 2);
        lane_sum_r[c][3] <= split_add(beat_r[c], six_r[c]);
      end
    end
  end

  // Carries into the parts above
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_advance) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      meta_r <= i_meta;
      for (int c = 0; c < COMPONENTS; c++) begin
        for (int l = 0; l < LANES; l++) begin
          lane_r[c][l] <= resolve(lane_sum_r[c][l]);
        end
      end
    end
  end

  assign o_setup_done = phase_r == PH_DONE;
  assign o_valid      = valid_r;
  assign o_meta       = meta_r;
  assign o_x          = lane_r[0];
  assign o_y          = lane_r[1];
  assign o_d          = lane_r[2];

`ifndef SYNTHESIS
  // Checks
  a_issue_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> phase_r == PH_DONE);

  a_issue_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_advance);

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !(i_step_row && i_step_block));
`endif

endmodule
