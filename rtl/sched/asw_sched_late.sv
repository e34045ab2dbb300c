// Deadline check of one completed segment, seven stages
module asw_sched_late
  import asw_pkg::*;
  import asw_seg_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  ctx_t              i_ctx,
    input  seg_index_t        i_index,
    input  time_t             i_deadline,
    input  logic       [31:0] i_interval,
    input  time_t             i_time,
    output logic              o_late_valid,
    output ctx_t              o_late_ctx
);

  localparam int HALF_W = 32;
  localparam int STAGES = 7;
  localparam int OFFSET_W = HALF_W + SEG_INDEX_W + 1;

  logic [STAGES-1:0] valid_r;
  ctx_t ctx_r[STAGES];

  // Capture
  seg_index_t index_r;
  logic [31:0] interval_r;
  time_t deadline_r[4];
  time_t time_r[5];

  // Partial products of index x interval
  logic [31:0] product_low_r;
  logic [31:0] product_high_r;

  // Strip offset
  logic [OFFSET_W-1:0] offset_r;
  logic [OFFSET_W-HALF_W-1:0] offset_high_r;

  // Strip deadline, low half with its carry first
  logic [HALF_W:0] sum_low_r;
  time_t strip_deadline_r;

  // Lateness, time minus deadline
  logic low_borrow_r;
  logic low_equal_r;
  logic [HALF_W-1:0] high_diff_r;
  logic [HALF_W-1:0] high_diff_borrow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r[0] <= i_ctx;
    for (int s = 1; s < STAGES; s++) begin
      ctx_r[s] <= ctx_r[s-1];
    end

    index_r <= i_index;
    interval_r <= i_interval;
    deadline_r[0] <= i_deadline;
    time_r[0] <= i_time;
    for (int s = 1; s < 4; s++) begin
      deadline_r[s] <= deadline_r[s-1];
    end
    for (int s = 1; s < 5; s++) begin
      time_r[s] <= time_r[s-1];
    end

    product_low_r <= index_r * interval_r[15:0];
    product_high_r <= index_r * interval_r[31:16];

    offset_r[15:0] <= product_low_r[15:0];
    offset_r[OFFSET_W-1:16] <= {1'b0, product_high_r} + {17'd0, product_low_r[31:16]};

    sum_low_r <= {1'b0, deadline_r[2][HALF_W-1:0]} + {1'b0, offset_r[HALF_W-1:0]};
    offset_high_r <= offset_r[OFFSET_W-1:HALF_W];

    strip_deadline_r[HALF_W-1:0] <= sum_low_r[HALF_W-1:0];
    strip_deadline_r[2*HALF_W-1:HALF_W] <= deadline_r[3][2*HALF_W-1:HALF_W] +
        HALF_W'(offset_high_r) + HALF_W'(sum_low_r[HALF_W]);

    low_borrow_r <= time_r[4][HALF_W-1:0] < strip_deadline_r[HALF_W-1:0];
    low_equal_r <= time_r[4][HALF_W-1:0] == strip_deadline_r[HALF_W-1:0];
    high_diff_r <= time_r[4][2*HALF_W-1:HALF_W] - strip_deadline_r[2*HALF_W-1:HALF_W];
    high_diff_borrow_r <= time_r[4][2*HALF_W-1:HALF_W] + ~strip_deadline_r[2*HALF_W-1:HALF_W];
  end

  // Late when the signed difference is above zero
  logic [HALF_W-1:0] high_diff;
  logic late;

  assign high_diff = low_borrow_r ? high_diff_borrow_r : high_diff_r;
  assign late = !high_diff[HALF_W-1] && !((high_diff == '0) && low_equal_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_late_valid <= 1'b0;
    end else begin
      o_late_valid <= valid_r[STAGES-2] && late;
    end
  end

  assign o_late_ctx = ctx_r[STAGES-1];

endmodule
