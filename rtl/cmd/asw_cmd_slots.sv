// Job slots, one for each context and unit.
// A slot holds its decoded job from commit until the job is reported done, or, for a signalling
// job, until its signal retires in ring order. The job is first offered to the scheduler once
// its context is active and its fence wait is met, and stays offered until it is reported done or
// its context stops, even if the context is paused in between.
module asw_cmd_slots
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_cmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_commit,
    input decoded_t i_decoded,

    input logic [NUM_CTX-1:0]       i_active,
    input logic [NUM_CTX-1:0]       i_stop,
    input logic [NUM_CTX-1:0]       i_ctx_reset,
    input logic [NUM_CTX-1:0][31:0] i_fence,

    input logic      i_job_done_valid,
    input job_done_t i_job_done,

    // Signal retire from the fence logic
    input logic  [NUM_CTX-1:0] i_retire,
    input unit_e [NUM_CTX-1:0] i_retire_unit,

    output logic [NUM_UNITS-1:0][NUM_CTX-1:0] o_slot_free,
    output logic [NUM_UNITS-1:0][NUM_CTX-1:0] o_slot_finished,
    output logic [NUM_UNITS-1:0][NUM_CTX-1:0] o_slot_failed,
    output logic [  NUM_CTX-1:0]              o_work,

    output job_info_t    [NUM_UNITS-1:0][NUM_CTX-1:0] o_job_info,
    output warp_job_t    [  NUM_CTX-1:0]              o_warp_job,
    output scatter_job_t [  NUM_CTX-1:0]              o_scatter_job,
    output pyramid_job_t [  NUM_CTX-1:0]              o_pyramid_job,
    output flow_job_t    [  NUM_CTX-1:0]              o_flow_job,
    output depth_job_t   [  NUM_CTX-1:0]              o_depth_job
);

  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       occupied_r;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       wait_met_r;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       finished_r;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       offered_r;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       offer;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       failed_r;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       signal_r;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0][31:0] wait_value_r;
  job_info_t    [NUM_UNITS-1:0][NUM_CTX-1:0]       info_r;
  warp_job_t    [  NUM_CTX-1:0]                    warp_r;
  scatter_job_t [  NUM_CTX-1:0]                    scatter_r;
  pyramid_job_t [  NUM_CTX-1:0]                    pyramid_r;
  flow_job_t    [  NUM_CTX-1:0]                    flow_r;
  depth_job_t   [  NUM_CTX-1:0]                    depth_r;

  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       fence_reached;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       commit_hit;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       done_hit;
  logic         [NUM_UNITS-1:0][NUM_CTX-1:0]       retire_hit;
  job_info_t                                       commit_info;

  // FENCE - WAIT_VALUE taken as a signed 32-bit number is negative
  function automatic logic fence_behind(logic [31:0] fence, logic [31:0] value);
    return $signed(fence - value) < 32'sd0;
  endfunction

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        fence_reached[u][c] = !fence_behind(i_fence[c], wait_value_r[u][c]);
        commit_hit[u][c] = i_commit && i_decoded.unit == unit_e'(u) && i_decoded.ctx == CTX_W'(c);
        done_hit[u][c] = i_job_done_valid && i_job_done.unit == unit_e'(u)
            && i_job_done.ctx == CTX_W'(c) && occupied_r[u][c] && !finished_r[u][c];
        retire_hit[u][c] = i_retire[c] && i_retire_unit[c] == unit_e'(u);
      end
    end
  end

  always_comb begin
    commit_info = '0;
    commit_info.valid = 1'b1;
    commit_info.deadline = i_decoded.deadline;
    commit_info.strip_interval = i_decoded.strip_interval;
    commit_info.num_segments = i_decoded.num_segments;
    if (i_decoded.unit == UNIT_WARP) begin
      commit_info.to_stream = i_decoded.words[DW_MODE][2];
      commit_info.channel   = i_decoded.words[DW_MODE][5:4];
    end
  end

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r <= '0;
      wait_met_r <= '0;
      finished_r <= '0;
      offered_r <= '0;
      failed_r <= '0;
      signal_r <= '0;
      wait_value_r <= '0;
      info_r <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          if (commit_hit[u][c]) begin
            occupied_r[u][c] <= 1'b1;
            wait_met_r[u][c] <= !i_decoded.wait_enable;
            finished_r[u][c] <= 1'b0;
            offered_r[u][c] <= 1'b0;
            failed_r[u][c] <= 1'b0;
            signal_r[u][c] <= i_decoded.signal_enable;
            wait_value_r[u][c] <= i_decoded.wait_value;
            info_r[u][c] <= commit_info;
          end else begin
            // Once met, a wait stays met for that job
            if (occupied_r[u][c] && fence_reached[u][c]) wait_met_r[u][c] <= 1'b1;
            if (offer[u][c]) offered_r[u][c] <= 1'b1;

            if (done_hit[u][c]) begin
              if (signal_r[u][c]) begin
                finished_r[u][c] <= 1'b1;
                failed_r[u][c]   <= i_job_done.error;
              end else begin
                occupied_r[u][c] <= 1'b0;
              end
            end

            if (retire_hit[u][c]) begin
              occupied_r[u][c] <= 1'b0;
              finished_r[u][c] <= 1'b0;
            end
          end

          if (i_stop[c] || i_ctx_reset[c]) begin
            occupied_r[u][c] <= 1'b0;
            finished_r[u][c] <= 1'b0;
          end
        end
      end
    end
  end

  // Decoded jobs, stable until the slot takes its next job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warp_r <= '0;
      scatter_r <= '0;
      pyramid_r <= '0;
      flow_r <= '0;
      depth_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (commit_hit[UNIT_WARP][c]) warp_r[c] <= warp_fields(i_decoded.words);
        if (commit_hit[UNIT_SCAT][c]) scatter_r[c] <= scatter_fields(i_decoded.words);
        if (commit_hit[UNIT_PYR][c]) pyramid_r[c] <= pyramid_fields(i_decoded.words);
        if (commit_hit[UNIT_FLOW][c]) flow_r[c] <= flow_fields(i_decoded.words);
        if (commit_hit[UNIT_DEP][c]) depth_r[c] <= depth_fields(i_decoded.words);
      end
    end
  end

  // Offers to the scheduler. The scheduler takes an offered job as fixed until it reports it, so
  // a pause stops new offers only.
  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        offer[u][c] = occupied_r[u][c] && wait_met_r[u][c] && !finished_r[u][c] && !i_stop[c]
            && (i_active[c] || offered_r[u][c]) && i_rst_n;
        o_job_info[u][c] = info_r[u][c];
        o_job_info[u][c].valid = offer[u][c];
        o_slot_free[u][c] = !occupied_r[u][c];
        o_slot_finished[u][c] = occupied_r[u][c] && finished_r[u][c];
        o_slot_failed[u][c] = failed_r[u][c];
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      o_work[c] = 1'b0;
      for (int u = 0; u < NUM_UNITS; u++) o_work[c] = o_work[c] || occupied_r[u][c];
    end
  end

  logic unused_decoded;
  assign unused_decoded = i_decoded.irq_enable;

  assign o_warp_job = warp_r;
  assign o_scatter_job = scatter_r;
  assign o_pyramid_job = pyramid_r;
  assign o_flow_job = flow_r;
  assign o_depth_job = depth_r;

`ifndef SYNTHESIS
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit_checks
    for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_checks
      a_commit_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          commit_hit[u][c] |-> !occupied_r[u][c]);

      // Only the scheduler's report of a job that exists; reports after a stop are ignored
      a_done_known :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_job_done_valid && i_job_done.unit == unit_e'(u) && i_job_done.ctx == CTX_W'(c)
          && !i_stop[c] |-> occupied_r[u][c] && !finished_r[u][c]);

      a_retire_finished :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          retire_hit[u][c] |-> occupied_r[u][c] && finished_r[u][c] && signal_r[u][c]);

      // An offer holds until its report or a stop
      a_offer_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_job_info[u][c].valid && !done_hit[u][c] && !i_stop[c]
          |=> $stable(
          info_r[u][c]
      ) && (o_job_info[u][c].valid || i_stop[c]));
    end
  end
`endif

endmodule
