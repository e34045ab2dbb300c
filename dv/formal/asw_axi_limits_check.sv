// Reference counts of the AXI engine's quotas, caps and global limits
module asw_axi_limits_check
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input ctx_cfg_t    [NUM_CTX-1:0] i_ctx_cfg,
    input logic        [        5:0] i_be_read_cap,
    input logic        [        4:0] i_be_write_cap,
    input logic                      i_rd_grant_valid,
    input grant_kind_e               i_rd_grant_kind,
    input logic                      i_rd_grant_boosted,
    input ctx_t                      i_rd_grant_ctx,
    input logic                      i_wr_grant_valid,
    input grant_kind_e               i_wr_grant_kind,
    input logic                      i_wr_grant_boosted,
    input ctx_t                      i_wr_grant_ctx,
    input logic                      i_rd_refund_valid,
    input ctx_t                      i_rd_refund_ctx,
    input logic                      i_rd_refund_best_effort,
    input logic                      i_wr_refund_valid,
    input ctx_t                      i_wr_refund_ctx,
    input logic                      i_wr_refund_best_effort,
    input logic                      i_rd_release_valid,
    input ctx_t                      i_rd_release_ctx,
    input logic                      i_rd_release_best_effort,
    input logic                      i_wr_release_valid,
    input ctx_t                      i_wr_release_ctx,
    input logic                      i_wr_release_best_effort,
    input logic        [NUM_CTX-1:0] i_rd_ok,
    input logic        [NUM_CTX-1:0] i_wr_ok,
    input logic                      i_rd_boost_ok,
    input logic                      i_wr_boost_ok
);

  typedef logic [RD_COUNT_W:0] count_t;

  // Transactions from grant to release or refund
  count_t [NUM_CTX-1:0] rd_count_r;
  count_t [NUM_CTX-1:0] wr_count_r;
  count_t               rd_total_r;
  count_t               wr_total_r;
  count_t               rd_best_effort_r;
  count_t               wr_best_effort_r;
  logic                 rd_counted;
  logic                 wr_counted;
  logic                 rd_grant_best_effort;
  logic                 wr_grant_best_effort;
  count_t               rd_done;
  count_t               wr_done;

  assign rd_counted = i_rd_grant_valid && i_rd_grant_kind != GRANT_DRAIN;
  assign wr_counted = i_wr_grant_valid && i_wr_grant_kind != GRANT_DRAIN;
  assign rd_grant_best_effort = i_rd_grant_valid && i_rd_grant_kind == GRANT_BEST_EFFORT;
  assign wr_grant_best_effort = i_wr_grant_valid && i_wr_grant_kind == GRANT_BEST_EFFORT;
  assign rd_done = count_t'(i_rd_refund_valid) + count_t'(i_rd_release_valid);
  assign wr_done = count_t'(i_wr_refund_valid) + count_t'(i_wr_release_valid);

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
        rd_count_r[c] <= rd_count_r[c] + count_t'(rd_counted && i_rd_grant_ctx == ctx_t'(c))
            - count_t'(i_rd_refund_valid && i_rd_refund_ctx == ctx_t'(c))
            - count_t'(i_rd_release_valid && i_rd_release_ctx == ctx_t'(c));
        wr_count_r[c] <= wr_count_r[c] + count_t'(wr_counted && i_wr_grant_ctx == ctx_t'(c))
            - count_t'(i_wr_refund_valid && i_wr_refund_ctx == ctx_t'(c))
            - count_t'(i_wr_release_valid && i_wr_release_ctx == ctx_t'(c));
      end
      rd_total_r <= rd_total_r + count_t'(rd_counted) - rd_done;
      wr_total_r <= wr_total_r + count_t'(wr_counted) - wr_done;
      rd_best_effort_r <= rd_best_effort_r + count_t'(rd_grant_best_effort)
          - count_t'(i_rd_refund_valid && i_rd_refund_best_effort)
          - count_t'(i_rd_release_valid && i_rd_release_best_effort);
      wr_best_effort_r <= wr_best_effort_r + count_t'(wr_grant_best_effort)
          - count_t'(i_wr_refund_valid && i_wr_refund_best_effort)
          - count_t'(i_wr_release_valid && i_wr_release_best_effort);
    end
  end

  // Limits in force, with values above the global limits acting as those. A boosted grant has
  // the global limits as its quotas.
  function automatic count_t clamp(count_t value, count_t limit);
    return (value > limit) ? limit : value;
  endfunction

  count_t [NUM_CTX-1:0] read_quota;
  count_t [NUM_CTX-1:0] write_quota;
  count_t               read_cap;
  count_t               write_cap;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      read_quota[c]  = clamp(count_t'(i_ctx_cfg[c].read_quota), count_t'(MAX_READS));
      write_quota[c] = clamp(count_t'(i_ctx_cfg[c].write_quota), count_t'(MAX_WRITES));
    end
    read_cap  = clamp(count_t'(i_be_read_cap), count_t'(MAX_READS));
    write_cap = clamp(count_t'(i_be_write_cap), count_t'(MAX_WRITES));
  end

  // A changed limit is taken into account from the next cycle, so the grant checks below skip
  // a grant in the cycle of the change.
  count_t [NUM_CTX-1:0] read_quota_r;
  count_t [NUM_CTX-1:0] write_quota_r;
  count_t               read_cap_r;
  count_t               write_cap_r;
  count_t               rd_done_r;
  count_t               wr_done_r;
  logic                 primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_quota_r  <= '0;
      write_quota_r <= '0;
      read_cap_r    <= '0;
      write_cap_r   <= '0;
      rd_done_r     <= '0;
      wr_done_r     <= '0;
      primed_r      <= 1'b0;
    end else begin
      read_quota_r  <= read_quota;
      write_quota_r <= write_quota;
      read_cap_r    <= read_cap;
      write_cap_r   <= write_cap;
      rd_done_r     <= rd_done;
      wr_done_r     <= wr_done;
      primed_r      <= 1'b1;
    end
  end

  logic global_ok;
  logic read_quota_ok;
  logic write_quota_ok;
  logic read_cap_ok;
  logic write_cap_ok;
  logic boost_ok;

  assign global_ok = rd_total_r <= count_t'(MAX_READS) && wr_total_r <= count_t'(MAX_WRITES);
  assign read_quota_ok = !(rd_counted && primed_r) ||
      (i_rd_grant_boosted ? rd_count_r[i_rd_grant_ctx] < count_t'(MAX_READS) :
       read_quota[i_rd_grant_ctx] != read_quota_r[i_rd_grant_ctx] ||
       rd_count_r[i_rd_grant_ctx] < read_quota[i_rd_grant_ctx]);
  assign write_quota_ok = !(wr_counted && primed_r) ||
      (i_wr_grant_boosted ? wr_count_r[i_wr_grant_ctx] < count_t'(MAX_WRITES) :
       write_quota[i_wr_grant_ctx] != write_quota_r[i_wr_grant_ctx] ||
       wr_count_r[i_wr_grant_ctx] < write_quota[i_wr_grant_ctx]);
  assign read_cap_ok = !(rd_grant_best_effort && primed_r && read_cap == read_cap_r) ||
      rd_best_effort_r < read_cap;
  assign write_cap_ok = !(wr_grant_best_effort && primed_r && write_cap == write_cap_r) ||
      wr_best_effort_r < write_cap;

  // A boosted request is held back only by the global limits. Releases reach the limits one
  // cycle late, so the free slots are counted with the releases of the cycle before.
  logic read_free;
  logic write_free;

  assign read_free  = rd_total_r + rd_done_r < count_t'(MAX_READS);
  assign write_free = wr_total_r + wr_done_r < count_t'(MAX_WRITES);

  assign boost_ok   = !primed_r || (i_rd_boost_ok == read_free && i_wr_boost_ok == write_free);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_global : assert (global_ok);
      a_read_quota : assert (read_quota_ok);
      a_write_quota : assert (write_quota_ok);
      a_read_cap : assert (read_cap_ok);
      a_write_cap : assert (write_cap_ok);
      a_boost : assert (boost_ok);
    end
  end
`else
  a_global :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_total_r <= count_t'(MAX_READS) && wr_total_r <= count_t'(MAX_WRITES));

  a_read_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_counted && primed_r && !i_rd_grant_boosted &&
      read_quota[i_rd_grant_ctx] == read_quota_r[i_rd_grant_ctx] |->
      rd_count_r[i_rd_grant_ctx] < read_quota[i_rd_grant_ctx]);

  a_write_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_counted && primed_r && !i_wr_grant_boosted &&
      write_quota[i_wr_grant_ctx] == write_quota_r[i_wr_grant_ctx] |->
      wr_count_r[i_wr_grant_ctx] < write_quota[i_wr_grant_ctx]);

  a_boosted_read_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_counted && i_rd_grant_boosted |-> rd_count_r[i_rd_grant_ctx] < count_t'(MAX_READS));

  a_boosted_write_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_counted && i_wr_grant_boosted |-> wr_count_r[i_wr_grant_ctx] < count_t'(MAX_WRITES));

  a_read_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_grant_best_effort && primed_r && read_cap == read_cap_r |-> rd_best_effort_r < read_cap);

  a_write_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_grant_best_effort && primed_r && write_cap == write_cap_r |->
      wr_best_effort_r < write_cap);

  a_boost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      primed_r |-> i_rd_boost_ok == read_free && i_wr_boost_ok == write_free);
`endif

endmodule
