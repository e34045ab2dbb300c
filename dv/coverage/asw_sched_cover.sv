// Cover points of the context scheduler, taken at its ports
module asw_sched_cover
  import asw_pkg::*;
  import asw_seg_pkg::*;
(
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input time_t                                         i_time,
    input job_info_t     [NUM_UNITS-1:0][  NUM_CTX-1:0] i_job_info,
    input ctx_cfg_t      [  NUM_CTX-1:0]                i_ctx_cfg,
    input logic          [NUM_UNITS-1:0]                i_start_valid,
    input logic          [NUM_UNITS-1:0]                i_start_ready,
    input seg_start_t    [NUM_UNITS-1:0]                i_start,
    input logic          [NUM_UNITS-1:0]                i_preempt,
    input logic          [NUM_UNITS-1:0]                i_release_valid,
    input seg_release_t  [NUM_UNITS-1:0]                i_release,
    input logic          [  NUM_CTX-1:0]                i_boost,
    input logic                                         i_miss_valid
);

  // A context preempted or suspended on a unit, and its next start there. The
  // scatter unit restarts a displaced job from its first segment, so that
  // start counts as well.
  logic [NUM_UNITS-1:0]              preempted;
  logic [NUM_UNITS-1:0]              resumed;
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] waiting_r;
  ctx_t [NUM_UNITS-1:0]              last_ctx_r;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      preempted[u] = i_preempt[u] || (i_release_valid[u] && i_release[u].status == SEG_SUSPENDED);
      resumed[u] = i_start_valid[u] && i_start_ready[u] && waiting_r[u][i_start[u].ctx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r  <= '0;
      last_ctx_r <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (i_start_valid[u] && i_start_ready[u]) begin
          last_ctx_r[u] <= i_start[u].ctx;
          waiting_r[u][i_start[u].ctx] <= 1'b0;
        end
        if (i_preempt[u]) waiting_r[u][last_ctx_r[u]] <= 1'b1;
        if (i_release_valid[u] && i_release[u].status == SEG_SUSPENDED) begin
          waiting_r[u][i_release[u].ctx] <= 1'b1;
        end
      end
    end
  end

  // Equal deadlines of two deadline jobs on one unit, and a deadline on the
  // other side of the 64-bit wrap from the time base
  logic equal_deadlines;
  logic deadline_wrap;

  always_comb begin
    equal_deadlines = 1'b0;
    deadline_wrap = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int a = 0; a < NUM_CTX; a++) begin
        if (i_job_info[u][a].valid && i_ctx_cfg[a].deadline_class) begin
          if ((i_job_info[u][a].deadline < i_time)
              != ($signed(i_job_info[u][a].deadline - i_time) < 0)) begin
            deadline_wrap = 1'b1;
          end
          for (int b = a + 1; b < NUM_CTX; b++) begin
            if (i_job_info[u][b].valid && i_ctx_cfg[b].deadline_class
                && i_job_info[u][a].deadline == i_job_info[u][b].deadline) begin
              equal_deadlines = 1'b1;
            end
          end
        end
      end
    end
  end

  // Preemption or suspension, and resumption, per unit
  sched_pyr_preempt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) preempted[UNIT_PYR]);

  sched_pyr_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) resumed[UNIT_PYR]);

  sched_flow_preempt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) preempted[UNIT_FLOW]);

  sched_flow_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) resumed[UNIT_FLOW]);

  sched_scat_preempt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) preempted[UNIT_SCAT]);

  sched_scat_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) resumed[UNIT_SCAT]);

  sched_warp_preempt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) preempted[UNIT_WARP]);

  sched_warp_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) resumed[UNIT_WARP]);

  sched_dep_preempt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) preempted[UNIT_DEP]);

  sched_dep_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) resumed[UNIT_DEP]);

  // Deadlines
  sched_equal_deadlines :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) equal_deadlines);

  sched_deadline_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) deadline_wrap);

  sched_time_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_time ##1 i_time == '0);

  sched_boost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_boost);

  sched_deadline_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_miss_valid);

endmodule
