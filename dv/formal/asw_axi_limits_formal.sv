// Formal harness of the AXI engine's limits at full size
module asw_axi_limits_formal
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic        [NUM_CTX-1:0]      i_deadline_class,
    input logic        [NUM_CTX-1:0][5:0] i_read_quota,
    input logic        [NUM_CTX-1:0][4:0] i_write_quota,
    input logic        [        5:0]      i_be_read_cap,
    input logic        [        4:0]      i_be_write_cap,
    input logic        [NUM_CTX-1:0]      i_output_boost,
    input logic        [NUM_CTX-1:0]      i_ctx_stopped,
    input logic                           i_rd_grant_valid,
    input grant_kind_e                    i_rd_grant_kind,
    input logic                           i_rd_grant_boosted,
    input ctx_t                           i_rd_grant_ctx,
    input logic        [  LEN_W-1:0]      i_rd_grant_len,
    input logic                           i_wr_grant_valid,
    input grant_kind_e                    i_wr_grant_kind,
    input logic                           i_wr_grant_boosted,
    input ctx_t                           i_wr_grant_ctx,
    input logic        [  LEN_W-1:0]      i_wr_grant_len,
    input logic                           i_rd_refund_valid,
    input ctx_t                           i_rd_refund_ctx,
    input logic                           i_rd_refund_best_effort,
    input logic                           i_wr_refund_valid,
    input ctx_t                           i_wr_refund_ctx,
    input logic                           i_wr_refund_best_effort,
    input logic                           i_rd_release_valid,
    input ctx_t                           i_rd_release_ctx,
    input logic                           i_rd_release_best_effort,
    input logic                           i_wr_release_valid,
    input ctx_t                           i_wr_release_ctx,
    input logic                           i_wr_release_best_effort
);

  // Configuration, with the token buckets off and the other fields that the limits do not
  // read held at zero. A bucket only withholds grants, so it cannot raise a count.
  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c] = '0;
      ctx_cfg[c].deadline_class = i_deadline_class[c];
      ctx_cfg[c].read_quota = i_read_quota[c];
      ctx_cfg[c].write_quota = i_write_quota[c];
    end
  end

  logic [NUM_CTX-1:0]               ctx_deadline;
  logic [NUM_CTX-1:0]               rd_ok;
  logic [NUM_CTX-1:0]               wr_ok;
  logic                             rd_boost_ok;
  logic                             wr_boost_ok;
  logic [NUM_CTX-1:0][CREDIT_W-1:0] credit;
  logic [NUM_CTX-1:0]               rd_eligible;
  logic [NUM_CTX-1:0]               wr_eligible;
  logic [NUM_CTX-1:0]               output_eligible;
  logic [NUM_CTX-1:0]               flow_eligible;
  logic [NUM_CTX-1:0]               ctx_blocked;

  asw_axi_limits u_limits (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_ctx_cfg               (ctx_cfg),
      .i_be_read_cap           (i_be_read_cap),
      .i_be_write_cap          (i_be_write_cap),
      .i_drr_quantum           (24'd0),
      .i_output_boost          (i_output_boost),
      .i_flow_boost            (i_output_boost),
      .i_ctx_stopped           (i_ctx_stopped),
      .i_rd_grant_valid        (i_rd_grant_valid),
      .i_rd_grant_kind         (i_rd_grant_kind),
      .i_rd_grant_boosted      (i_rd_grant_boosted),
      .i_rd_grant_ctx          (i_rd_grant_ctx),
      .i_rd_grant_len          (i_rd_grant_len),
      .i_wr_grant_valid        (i_wr_grant_valid),
      .i_wr_grant_kind         (i_wr_grant_kind),
      .i_wr_grant_boosted      (i_wr_grant_boosted),
      .i_wr_grant_ctx          (i_wr_grant_ctx),
      .i_wr_grant_len          (i_wr_grant_len),
      .i_rd_refund_valid       (i_rd_refund_valid),
      .i_rd_refund_ctx         (i_rd_refund_ctx),
      .i_rd_refund_best_effort (i_rd_refund_best_effort),
      .i_wr_refund_valid       (i_wr_refund_valid),
      .i_wr_refund_ctx         (i_wr_refund_ctx),
      .i_wr_refund_best_effort (i_wr_refund_best_effort),
      .i_rd_release_valid      (i_rd_release_valid),
      .i_rd_release_ctx        (i_rd_release_ctx),
      .i_rd_release_best_effort(i_rd_release_best_effort),
      .i_wr_release_valid      (i_wr_release_valid),
      .i_wr_release_ctx        (i_wr_release_ctx),
      .i_wr_release_best_effort(i_wr_release_best_effort),
      .o_ctx_deadline          (ctx_deadline),
      .o_rd_ok                 (rd_ok),
      .o_wr_ok                 (wr_ok),
      .o_rd_boost_ok           (rd_boost_ok),
      .o_wr_boost_ok           (wr_boost_ok),
      .o_credit                (credit),
      .o_rd_eligible           (rd_eligible),
      .o_wr_eligible           (wr_eligible),
      .o_output_eligible       (output_eligible),
      .o_flow_eligible         (flow_eligible),
      .o_ctx_blocked           (ctx_blocked)
  );

  asw_axi_limits_check u_check (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_ctx_cfg               (ctx_cfg),
      .i_be_read_cap           (i_be_read_cap),
      .i_be_write_cap          (i_be_write_cap),
      .i_rd_grant_valid        (i_rd_grant_valid),
      .i_rd_grant_kind         (i_rd_grant_kind),
      .i_rd_grant_boosted      (i_rd_grant_boosted),
      .i_rd_grant_ctx          (i_rd_grant_ctx),
      .i_wr_grant_valid        (i_wr_grant_valid),
      .i_wr_grant_kind         (i_wr_grant_kind),
      .i_wr_grant_boosted      (i_wr_grant_boosted),
      .i_wr_grant_ctx          (i_wr_grant_ctx),
      .i_rd_refund_valid       (i_rd_refund_valid),
      .i_rd_refund_ctx         (i_rd_refund_ctx),
      .i_rd_refund_best_effort (i_rd_refund_best_effort),
      .i_wr_refund_valid       (i_wr_refund_valid),
      .i_wr_refund_ctx         (i_wr_refund_ctx),
      .i_wr_refund_best_effort (i_wr_refund_best_effort),
      .i_rd_release_valid      (i_rd_release_valid),
      .i_rd_release_ctx        (i_rd_release_ctx),
      .i_rd_release_best_effort(i_rd_release_best_effort),
      .i_wr_release_valid      (i_wr_release_valid),
      .i_wr_release_ctx        (i_wr_release_ctx),
      .i_wr_release_best_effort(i_wr_release_best_effort),
      .i_rd_ok                 (rd_ok),
      .i_wr_ok                 (wr_ok),
      .i_rd_boost_ok           (rd_boost_ok),
      .i_wr_boost_ok           (wr_boost_ok)
  );

  // Open transactions by context and class, for the release assumptions
  typedef logic [RD_COUNT_W:0] count_t;

  count_t [NUM_CTX-1:0] rd_deadline_r;
  count_t [NUM_CTX-1:0] rd_best_effort_r;
  count_t [NUM_CTX-1:0] wr_deadline_r;
  count_t [NUM_CTX-1:0] wr_best_effort_r;
  logic                 init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      rd_deadline_r    <= '0;
      rd_best_effort_r <= '0;
      wr_deadline_r    <= '0;
      wr_best_effort_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        rd_deadline_r[c] <= rd_deadline_r[c]
            + count_t'(i_rd_grant_valid && i_rd_grant_kind == GRANT_DEADLINE &&
                       i_rd_grant_ctx == ctx_t'(c))
            - count_t'(i_rd_refund_valid && !i_rd_refund_best_effort && i_rd_refund_ctx == ctx_t'(c))
            - count_t'(i_rd_release_valid && !i_rd_release_best_effort &&
                       i_rd_release_ctx == ctx_t'(c));
        rd_best_effort_r[c] <= rd_best_effort_r[c]
            + count_t'(i_rd_grant_valid && i_rd_grant_kind == GRANT_BEST_EFFORT &&
                       i_rd_grant_ctx == ctx_t'(c))
            - count_t'(i_rd_refund_valid && i_rd_refund_best_effort && i_rd_refund_ctx == ctx_t'(c))
            - count_t'(i_rd_release_valid && i_rd_release_best_effort &&
                       i_rd_release_ctx == ctx_t'(c));
        wr_deadline_r[c] <= wr_deadline_r[c]
            + count_t'(i_wr_grant_valid && i_wr_grant_kind == GRANT_DEADLINE &&
                       i_wr_grant_ctx == ctx_t'(c))
            - count_t'(i_wr_refund_valid && !i_wr_refund_best_effort && i_wr_refund_ctx == ctx_t'(c))
            - count_t'(i_wr_release_valid && !i_wr_release_best_effort &&
                       i_wr_release_ctx == ctx_t'(c));
        wr_best_effort_r[c] <= wr_best_effort_r[c]
            + count_t'(i_wr_grant_valid && i_wr_grant_kind == GRANT_BEST_EFFORT &&
                       i_wr_grant_ctx == ctx_t'(c))
            - count_t'(i_wr_refund_valid && i_wr_refund_best_effort && i_wr_refund_ctx == ctx_t'(c))
            - count_t'(i_wr_release_valid && i_wr_release_best_effort &&
                       i_wr_release_ctx == ctx_t'(c));
      end
    end
  end

  // Available for one release or refund, or two when both name the same context and class
  function automatic logic enough(count_t open, logic first, logic second);
    return open >= count_t'(first) + count_t'(second);
  endfunction

  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) begin
      // The arbiter grants only what the limits pass, a boosted request as deadline class and
      // any other with the class of its context
      if (i_rd_grant_valid && i_rd_grant_kind != GRANT_DRAIN) begin
        if (i_rd_grant_boosted) begin
          assume (rd_boost_ok);
          assume (i_rd_grant_kind == GRANT_DEADLINE);
        end else begin
          assume (rd_ok[i_rd_grant_ctx]);
          assume (i_rd_grant_kind == (ctx_deadline[i_rd_grant_ctx] ? GRANT_DEADLINE :
                                                                     GRANT_BEST_EFFORT));
        end
      end
      if (i_wr_grant_valid && i_wr_grant_kind != GRANT_DRAIN) begin
        if (i_wr_grant_boosted) begin
          assume (wr_boost_ok);
          assume (i_wr_grant_kind == GRANT_DEADLINE);
        end else begin
          assume (wr_ok[i_wr_grant_ctx]);
          assume (i_wr_grant_kind == (ctx_deadline[i_wr_grant_ctx] ? GRANT_DEADLINE :
                                                                     GRANT_BEST_EFFORT));
        end
      end
      assume (i_rd_grant_kind != 2'd3 && i_wr_grant_kind != 2'd3);

      // Traffic of two contexts only, to keep the proof small. The contexts are alike in the
      // limits, and the global limits can be reached by two.
      assume (i_rd_grant_ctx < ctx_t'(2) && i_wr_grant_ctx < ctx_t'(2));
      assume (i_rd_refund_ctx < ctx_t'(2) && i_wr_refund_ctx < ctx_t'(2));
      assume (i_rd_release_ctx < ctx_t'(2) && i_wr_release_ctx < ctx_t'(2));

      // Releases and refunds only of open transactions
      for (int c = 0; c < NUM_CTX; c++) begin
        assume (enough(
            rd_deadline_r[c],
            i_rd_refund_valid && !i_rd_refund_best_effort && i_rd_refund_ctx == ctx_t'(c),
            i_rd_release_valid && !i_rd_release_best_effort && i_rd_release_ctx == ctx_t'(c)
        ));
        assume (enough(
            rd_best_effort_r[c],
            i_rd_refund_valid && i_rd_refund_best_effort && i_rd_refund_ctx == ctx_t'(c),
            i_rd_release_valid && i_rd_release_best_effort && i_rd_release_ctx == ctx_t'(c)
        ));
        assume (enough(
            wr_deadline_r[c],
            i_wr_refund_valid && !i_wr_refund_best_effort && i_wr_refund_ctx == ctx_t'(c),
            i_wr_release_valid && !i_wr_release_best_effort && i_wr_release_ctx == ctx_t'(c)
        ));
        assume (enough(
            wr_best_effort_r[c],
            i_wr_refund_valid && i_wr_refund_best_effort && i_wr_refund_ctx == ctx_t'(c),
            i_wr_release_valid && i_wr_release_best_effort && i_wr_release_ctx == ctx_t'(c)
        ));
      end
    end
  end

endmodule
