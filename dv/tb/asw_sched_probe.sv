// Scheduler segment state for the testbench checkers, bound to asw_sched's ports
module asw_sched_probe
  import asw_pkg::*;
  import asw_seg_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input job_info_t  [NUM_UNITS-1:0][NUM_CTX-1:0] i_job_info,
    input logic       [NUM_UNITS-1:0]              i_start_valid,
    input logic       [NUM_UNITS-1:0]              i_start_ready,
    input seg_start_t [NUM_UNITS-1:0]              i_start,
    input logic       [NUM_UNITS-1:0]              i_release_valid,
    input seg_release_t [NUM_UNITS-1:0]            i_release
);

  logic [4:0][7:0] offered;
  logic [4:0][7:0] running_r;
  logic [7:0] stream_job;

  initial asw_tb_probe_pkg::sched_visible = 1'b1;

  always_comb begin
    offered = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (i_start_valid[u]) offered[u][i_start[u].ctx] = 1'b1;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      stream_job[c] = i_job_info[UNIT_WARP][c].valid && i_job_info[UNIT_WARP][c].to_stream;
    end
  end

  // A segment runs from its start handshake to its release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (i_release_valid[u]) running_r[u][i_release[u].ctx] <= 1'b0;
        if (i_start_valid[u] && i_start_ready[u]) running_r[u][i_start[u].ctx] <= 1'b1;
      end
    end
  end

  always_comb begin
    asw_tb_probe_pkg::offered    = offered;
    asw_tb_probe_pkg::running    = running_r;
    asw_tb_probe_pkg::stream_job = stream_job;
  end

endmodule

bind asw_sched asw_sched_probe u_sched_probe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_job_info     (i_job_info),
    .i_start_valid  (o_start_valid),
    .i_start_ready  (i_start_ready),
    .i_start        (o_start),
    .i_release_valid(i_release_valid),
    .i_release      (i_release)
);
