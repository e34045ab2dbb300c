// Outstanding counts, token buckets and deficit credits of the AXI engine.
//
// Counts rise one cycle after the grant and fall when the issue step drops a request or its
// last response is matched. The limit flags include every grant, so a context is held to its
// quota, the best-effort caps and the global limits exactly. Token charges reach the buckets
// one cycle after the grant, and the deficit credits are recomputed one context at a time.
module asw_axi_limits
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  ctx_cfg_t    [NUM_CTX-1:0]               i_ctx_cfg,
    input  logic        [        5:0]               i_be_read_cap,
    input  logic        [        4:0]               i_be_write_cap,
    input  logic        [       23:0]               i_drr_quantum,
    input  logic        [NUM_CTX-1:0]               i_output_boost,
    input  logic        [NUM_CTX-1:0]               i_flow_boost,
    input  logic        [NUM_CTX-1:0]               i_ctx_stopped,
    // Grants
    input  logic                                    i_rd_grant_valid,
    input  grant_kind_e                             i_rd_grant_kind,
    input  logic                                    i_rd_grant_boosted,
    input  ctx_t                                    i_rd_grant_ctx,
    input  logic        [  LEN_W-1:0]               i_rd_grant_len,
    input  logic                                    i_wr_grant_valid,
    input  grant_kind_e                             i_wr_grant_kind,
    input  logic                                    i_wr_grant_boosted,
    input  ctx_t                                    i_wr_grant_ctx,
    input  logic        [  LEN_W-1:0]               i_wr_grant_len,
    // Requests dropped after their grant
    input  logic                                    i_rd_refund_valid,
    input  ctx_t                                    i_rd_refund_ctx,
    input  logic                                    i_rd_refund_best_effort,
    input  logic                                    i_wr_refund_valid,
    input  ctx_t                                    i_wr_refund_ctx,
    input  logic                                    i_wr_refund_best_effort,
    // Transactions whose last response was matched
    input  logic                                    i_rd_release_valid,
    input  ctx_t                                    i_rd_release_ctx,
    input  logic                                    i_rd_release_best_effort,
    input  logic                                    i_wr_release_valid,
    input  ctx_t                                    i_wr_release_ctx,
    input  logic                                    i_wr_release_best_effort,
    // To the arbiters
    output logic        [NUM_CTX-1:0]               o_ctx_deadline,
    output logic        [NUM_CTX-1:0]               o_rd_ok,
    output logic        [NUM_CTX-1:0]               o_wr_ok,
    output logic                                    o_rd_boost_ok,
    output logic                                    o_wr_boost_ok,
    output logic        [NUM_CTX-1:0][CREDIT_W-1:0] o_credit,
    // Exported
    output logic        [NUM_CTX-1:0]               o_rd_eligible,
    output logic        [NUM_CTX-1:0]               o_wr_eligible,
    output logic        [NUM_CTX-1:0]               o_output_eligible,
    output logic        [NUM_CTX-1:0]               o_flow_eligible,
    output logic        [NUM_CTX-1:0]               o_ctx_blocked
);

  typedef logic [RD_COUNT_W-1:0] rd_count_t;
  typedef logic [WR_COUNT_W-1:0] wr_count_t;
  typedef logic signed [TOKEN_W-1:0] token_t;

  localparam rd_count_t GLOBAL_READS = rd_count_t'(MAX_READS);
  localparam wr_count_t GLOBAL_WRITES = wr_count_t'(MAX_WRITES);

  rd_count_t [NUM_CTX-1:0] rd_count_r;
  wr_count_t [NUM_CTX-1:0] wr_count_r;
  rd_count_t               rd_total_r;
  wr_count_t               wr_total_r;
  rd_count_t               rd_best_effort_r;
  wr_count_t               wr_best_effort_r;

  // Grants are registered and counted in the next cycle. The tests below add a grant that is
  // still pending, so no limit is passed, and the adders stay out of the grant path.
  logic                    rd_pending_r;
  logic                    rd_pending_boosted_r;
  logic                    rd_pending_best_effort_r;
  ctx_t                    rd_pending_ctx_r;
  logic      [  LEN_W-1:0] rd_pending_len_r;
  logic                    wr_pending_r;
  logic                    wr_pending_boosted_r;
  logic                    wr_pending_best_effort_r;
  ctx_t                    wr_pending_ctx_r;
  logic      [  LEN_W-1:0] wr_pending_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r             <= 1'b0;
      rd_pending_boosted_r     <= 1'b0;
      rd_pending_best_effort_r <= 1'b0;
      rd_pending_ctx_r         <= '0;
      rd_pending_len_r         <= '0;
      wr_pending_r             <= 1'b0;
      wr_pending_boosted_r     <= 1'b0;
      wr_pending_best_effort_r <= 1'b0;
      wr_pending_ctx_r         <= '0;
      wr_pending_len_r         <= '0;
    end else begin
      rd_pending_r             <= i_rd_grant_valid && i_rd_grant_kind != GRANT_DRAIN;
      rd_pending_boosted_r     <= i_rd_grant_valid && i_rd_grant_boosted;
      rd_pending_best_effort_r <= i_rd_grant_valid && i_rd_grant_kind == GRANT_BEST_EFFORT;
      rd_pending_ctx_r         <= i_rd_grant_ctx;
      rd_pending_len_r         <= i_rd_grant_len;
      wr_pending_r             <= i_wr_grant_valid && i_wr_grant_kind != GRANT_DRAIN;
      wr_pending_boosted_r     <= i_wr_grant_valid && i_wr_grant_boosted;
      wr_pending_best_effort_r <= i_wr_grant_valid && i_wr_grant_kind == GRANT_BEST_EFFORT;
      wr_pending_ctx_r         <= i_wr_grant_ctx;
      wr_pending_len_r         <= i_wr_grant_len;
    end
  end

  // Outstanding counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count_r       <= '0;
      wr_count_r       <= '0;
      rd_total_r       <= '0;
      wr_total_r       <= '0;
      rd_best_effort_r <= '0;
      wr_best_effort_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        rd_count_r[c] <= rd_count_r[c]
            + rd_count_t'(rd_pending_r && rd_pending_ctx_r == ctx_t'(c))
            - rd_count_t'(i_rd_refund_valid && i_rd_refund_ctx == ctx_t'(c))
            - rd_count_t'(i_rd_release_valid && i_rd_release_ctx == ctx_t'(c));
        wr_count_r[c] <= wr_count_r[c]
            + wr_count_t'(wr_pending_r && wr_pending_ctx_r == ctx_t'(c))
            - wr_count_t'(i_wr_refund_valid && i_wr_refund_ctx == ctx_t'(c))
            - wr_count_t'(i_wr_release_valid && i_wr_release_ctx == ctx_t'(c));
      end
      rd_total_r <= rd_total_r + rd_count_t'(rd_pending_r) - rd_count_t'(i_rd_refund_valid)
          - rd_count_t'(i_rd_release_valid);
      wr_total_r <= wr_total_r + wr_count_t'(wr_pending_r) - wr_count_t'(i_wr_refund_valid)
          - wr_count_t'(i_wr_release_valid);
      rd_best_effort_r <= rd_best_effort_r + rd_count_t'(rd_pending_best_effort_r)
          - rd_count_t'(i_rd_refund_valid && i_rd_refund_best_effort)
          - rd_count_t'(i_rd_release_valid && i_rd_release_best_effort);
      wr_best_effort_r <= wr_best_effort_r + wr_count_t'(wr_pending_best_effort_r)
          - wr_count_t'(i_wr_refund_valid && i_wr_refund_best_effort)
          - wr_count_t'(i_wr_release_valid && i_wr_release_best_effort);
    end
  end

  // Token charges of the pending grants, boosted grants excepted. A charge is a whole number
  // of 32-byte beats, so subtracting it from the rate only touches the bits above bit 12.
  token_t [NUM_CTX-1:0] rate_less_charge;
  token_t [NUM_CTX-1:0] cap_less_charge;
  token_t [NUM_CTX-1:0] charge;
  token_t [NUM_CTX-1:0] cap;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      cap[c] = token_t'({i_ctx_cfg[c].bucket_depth, 8'h00});
    end
  end

  always_comb begin
    logic [LEN_W+1:0] beats;
    for (int c = 0; c < NUM_CTX; c++) begin
      beats = '0;
      if (i_ctx_cfg[c].bucket_enable) begin
        if (rd_pending_r && !rd_pending_boosted_r && rd_pending_ctx_r == ctx_t'(c))
          beats = beats + {2'b00, rd_pending_len_r} + 1'b1;
        if (wr_pending_r && !wr_pending_boosted_r && wr_pending_ctx_r == ctx_t'(c))
          beats = beats + {2'b00, wr_pending_len_r} + 1'b1;
      end
      charge[c] = token_t'({beats, 13'h0000});
      rate_less_charge[c] = token_t'(i_ctx_cfg[c].bucket_rate) - charge[c];
      cap_less_charge[c] = cap[c] - charge[c];
    end
  end

  // Token buckets
  token_t [NUM_CTX-1:0] tokens_r;
  token_t [NUM_CTX-1:0] cap_less_rate_r;

  // A bucket is held full while it is off and on the cycle it is switched on, so it starts full
  // even when its depth changes together with the enable
  logic   [NUM_CTX-1:0] bucket_on_r;

  // The class goes through a register, because it comes straight from the
  // register block's active copy and the grant choice behind it is long
  logic   [NUM_CTX-1:0] deadline_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_less_rate_r <= '0;
      tokens_r        <= '0;
      bucket_on_r     <= '0;
      deadline_r      <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        bucket_on_r[c] <= i_ctx_cfg[c].bucket_enable;
        deadline_r[c] <= i_ctx_cfg[c].deadline_class;
        cap_less_rate_r[c] <= cap[c] - token_t'(i_ctx_cfg[c].bucket_rate);
        if (!i_ctx_cfg[c].bucket_enable || !bucket_on_r[c]) begin
          tokens_r[c] <= cap[c];
        end else if (split_greater(tokens_r[c], cap_less_rate_r[c])) begin
          tokens_r[c] <= cap_less_charge[c];
        end else begin
          tokens_r[c] <= split_add(tokens_r[c], rate_less_charge[c]);
        end
      end
    end
  end

  // Deficit credits, one context a cycle. The 24x8 product is summed from its eight rows over
  // three stages of one add each, so no stage holds a multiplier. The last add is split over
  // two stages at bit 16, because its 32-bit carry chain alone fills the cycle.
  localparam int CREDIT_HALF_W = CREDIT_W / 2;

  ctx_t                           credit_ctx_r;
  ctx_t [              3:0]       stage_ctx_r;
  logic [             23:0]       quantum_r;
  logic [              7:0]       weight_r;
  logic [              3:0][25:0] pair_sum_r;
  logic [              1:0][28:0] quad_sum_r;
  logic [  CREDIT_HALF_W:0]       low_sum_r;
  logic [CREDIT_HALF_W-1:0]       high_left_r;
  logic [CREDIT_HALF_W-1:0]       high_right_r;
  logic [     CREDIT_W-1:0]       credit_r     [NUM_CTX];

  always_ff @(posedge i_clk) begin
    logic [CREDIT_W-1:0] left;
    logic [CREDIT_W-1:0] right;
    if (!i_rst_n) begin
      credit_ctx_r <= '0;
      stage_ctx_r  <= '0;
      quantum_r    <= '0;
      weight_r     <= '0;
      pair_sum_r   <= '0;
      quad_sum_r   <= '0;
      low_sum_r    <= '0;
      high_left_r  <= '0;
      high_right_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) credit_r[c] <= '0;
    end else begin
      credit_ctx_r <= credit_ctx_r + 1'b1;
      stage_ctx_r <= {stage_ctx_r[2:0], credit_ctx_r};
      quantum_r <= (i_drr_quantum < 24'd256) ? 24'd256 : i_drr_quantum;
      weight_r <= (i_ctx_cfg[credit_ctx_r].weight == '0) ? 8'd1 : i_ctx_cfg[credit_ctx_r].weight;
      for (int k = 0; k < 4; k++) begin
        pair_sum_r[k] <= 26'(weight_r[2*k] ? quantum_r : 24'h0) +
            (26'(weight_r[2*k+1] ? quantum_r : 24'h0) << 1);
      end
      for (int k = 0; k < 2; k++) begin
        quad_sum_r[k] <= 29'(pair_sum_r[2*k]) + (29'(pair_sum_r[2*k+1]) << 2);
      end

      left  = CREDIT_W'(quad_sum_r[0]);
      right = CREDIT_W'(quad_sum_r[1]) << 4;
      low_sum_r <= {1'b0, left[CREDIT_HALF_W-1:0]} + {1'b0, right[CREDIT_HALF_W-1:0]};
      high_left_r <= left[CREDIT_W-1:CREDIT_HALF_W];
      high_right_r <= right[CREDIT_W-1:CREDIT_HALF_W];

      credit_r[stage_ctx_r[3]] <= {
        high_left_r + high_right_r + CREDIT_HALF_W'(low_sum_r[CREDIT_HALF_W]),
        low_sum_r[CREDIT_HALF_W-1:0]
      };
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) o_credit[c] = credit_r[c];
  end

  // Limit flags are registered for the next cycle, each taken without and with one more
  // grant. The grant of this cycle then only selects between them, so the comparisons stay out
  // of the arbiter's path. A release reaches the flags one cycle later, which is conservative.
  typedef logic [RD_COUNT_W:0] wide_count_t;

  typedef struct packed {
    logic none;
    logic one;
  } flags_t;

  flags_t               rd_global_r;
  flags_t               wr_global_r;
  flags_t               rd_cap_r;
  flags_t               wr_cap_r;
  flags_t [NUM_CTX-1:0] rd_quota_r;
  flags_t [NUM_CTX-1:0] wr_quota_r;

  function automatic flags_t below(wide_count_t count, wide_count_t limit);
    flags_t result;
    result.none = count < limit;
    result.one  = count + 1'b1 < limit;
    return result;
  endfunction

  wide_count_t [NUM_CTX-1:0] read_quota;
  wide_count_t [NUM_CTX-1:0] write_quota;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      read_quota[c]  = wide_count_t'(i_ctx_cfg[c].read_quota);
      write_quota[c] = wide_count_t'(i_ctx_cfg[c].write_quota);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_global_r <= '0;
      wr_global_r <= '0;
      rd_cap_r    <= '0;
      wr_cap_r    <= '0;
      rd_quota_r  <= '0;
      wr_quota_r  <= '0;
    end else begin
      rd_global_r <= below(
          wide_count_t'(rd_total_r) + wide_count_t'(rd_pending_r), wide_count_t'(MAX_READS)
      );
      wr_global_r <= below(
          wide_count_t'(wr_total_r) + wide_count_t'(wr_pending_r), wide_count_t'(MAX_WRITES)
      );
      rd_cap_r <= below(
          wide_count_t'(rd_best_effort_r) + wide_count_t'(rd_pending_best_effort_r),
          wide_count_t'(i_be_read_cap)
      );
      wr_cap_r <= below(
          wide_count_t'(wr_best_effort_r) + wide_count_t'(wr_pending_best_effort_r),
          wide_count_t'(i_be_write_cap)
      );
      for (int c = 0; c < NUM_CTX; c++) begin
        rd_quota_r[c] <= below(
            wide_count_t'(rd_count_r[c]) +
                               wide_count_t'(rd_pending_r && rd_pending_ctx_r == ctx_t'(c)),
            read_quota[c]
        );
        wr_quota_r[c] <= below(
            wide_count_t'(wr_count_r[c]) +
                               wide_count_t'(wr_pending_r && wr_pending_ctx_r == ctx_t'(c)),
            write_quota[c]
        );
      end
    end
  end

  // Limit tests
  logic rd_global_ok;
  logic wr_global_ok;
  logic rd_cap_ok;
  logic wr_cap_ok;

  assign rd_global_ok = rd_pending_r ? rd_global_r.one : rd_global_r.none;
  assign wr_global_ok = wr_pending_r ? wr_global_r.one : wr_global_r.none;
  assign rd_cap_ok = rd_pending_best_effort_r ? rd_cap_r.one : rd_cap_r.none;
  assign wr_cap_ok = wr_pending_best_effort_r ? wr_cap_r.one : wr_cap_r.none;

  always_comb begin
    logic rd_quota_ok;
    logic wr_quota_ok;
    for (int c = 0; c < NUM_CTX; c++) begin
      rd_quota_ok = (rd_pending_r && rd_pending_ctx_r == ctx_t'(c)) ? rd_quota_r[c].one :
          rd_quota_r[c].none;
      wr_quota_ok = (wr_pending_r && wr_pending_ctx_r == ctx_t'(c)) ? wr_quota_r[c].one :
          wr_quota_r[c].none;
      o_ctx_deadline[c] = deadline_r[c];
      o_rd_ok[c] = rd_global_ok && rd_quota_ok && (o_ctx_deadline[c] || rd_cap_ok) &&
          (!bucket_on_r[c] || !tokens_r[c][TOKEN_W-1]);
      o_wr_ok[c] = wr_global_ok && wr_quota_ok && (o_ctx_deadline[c] || wr_cap_ok) &&
          (!bucket_on_r[c] || !tokens_r[c][TOKEN_W-1]);
    end
  end

  // A boosted request has the global limits as its quotas, which the global test already
  // covers, and skips the cap and the bucket, so one test serves every context
  assign o_rd_boost_ok = rd_global_ok;
  assign o_wr_boost_ok = wr_global_ok;

  // Eligibility export
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_eligible <= '0;
      o_wr_eligible <= '0;
      o_output_eligible <= '0;
      o_flow_eligible <= '0;
    end else begin
      o_rd_eligible <= i_ctx_stopped | o_rd_ok;
      o_wr_eligible <= i_ctx_stopped | o_wr_ok;
      o_output_eligible <= i_ctx_stopped | (i_output_boost & {NUM_CTX{o_wr_boost_ok}}) |
          (~i_output_boost & o_wr_ok);
      o_flow_eligible <= i_ctx_stopped | (i_flow_boost & {NUM_CTX{o_wr_boost_ok}}) |
          (~i_flow_boost & o_wr_ok);
    end
  end

  // Contexts that cannot move data until software frees them, whatever their boosts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctx_blocked <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        o_ctx_blocked[c] <= (i_ctx_cfg[c].bucket_enable && i_ctx_cfg[c].bucket_rate == '0 &&
            tokens_r[c][TOKEN_W-1]) || i_ctx_cfg[c].read_quota == '0 ||
            i_ctx_cfg[c].write_quota == '0;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  logic rd_grant_counted;
  logic wr_grant_counted;

  assign rd_grant_counted = i_rd_grant_valid && i_rd_grant_kind != GRANT_DRAIN;
  assign wr_grant_counted = i_wr_grant_valid && i_wr_grant_kind != GRANT_DRAIN;

  a_global_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_total_r <= GLOBAL_READS);

  a_global_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_total_r <= GLOBAL_WRITES);

  a_read_grant_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_grant_counted |->
      (i_rd_grant_boosted ? o_rd_boost_ok : o_rd_ok[i_rd_grant_ctx]));

  a_write_grant_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_grant_counted |->
      (i_wr_grant_boosted ? o_wr_boost_ok : o_wr_ok[i_wr_grant_ctx]));

  a_best_effort_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_best_effort_r <= GLOBAL_READS);

  a_best_effort_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_best_effort_r <= GLOBAL_WRITES);

  a_token_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tokens_r[0] >= -token_t'(4 * 65536) && tokens_r[NUM_CTX-1] >= -token_t'(4 * 65536));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_checks
    a_no_count_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_count_r[c] <= GLOBAL_READS && wr_count_r[c] <= GLOBAL_WRITES);
  end
`endif

endmodule
