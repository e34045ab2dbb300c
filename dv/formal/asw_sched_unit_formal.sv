// Formal harness of one scheduler unit at full size
module asw_sched_unit_formal
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_sched_pkg::*;
#(
    parameter int UNIT       = UNIT_WARP,
    parameter bit STOPS_RISE = 0
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input time_t                                        i_time,
    input logic         [NUM_CTX-1:0]                   i_stop,
    input logic         [NUM_CTX-1:0][BYTE_COUNT_W-1:0] i_flow_bytes,
    input logic         [NUM_CTX-1:0]                   i_credit,
    input logic         [NUM_CTX-1:0][             3:0] i_deficit,
    input logic         [NUM_CTX-1:0]                   i_unit_waiting,
    input logic         [NUM_CTX-1:0]                   i_unit_issued,
    input logic         [NUM_CTX-1:0]                   i_blocked,
    input logic                                         i_start_ready,
    input logic                                         i_release_valid,
    input seg_release_t                                 i_release,
    input logic         [NUM_CTX-1:0]                   i_ctx_draining,
    input logic         [NUM_CTX-1:0]                   i_done_ack
);

  // Jobs, classes and quanta are registers without reset or load, so the solver picks them
  // once for the whole run. Credit flags, stalls and flow bytes are free inputs, so every
  // deficit and every engine report is covered. The deficit order is formed from small free
  // deficits, so that it is a consistent order in every cycle as the comparators make it.
  job_info_t [NUM_CTX-1:0] job_info;
  logic      [NUM_CTX-1:0] deadline_class;
  quantum_t  [NUM_CTX-1:0] flow_quantum;
  weight_t   [NUM_CTX-1:0] weight;

  always_ff @(posedge i_clk) begin
    job_info       <= job_info;
    deadline_class <= deadline_class;
    flow_quantum   <= flow_quantum;
    weight         <= weight;
  end

  logic [NUM_CTX-1:0][NUM_CTX-1:0] ahead;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] equal;

  always_comb begin
    for (int a = 0; a < NUM_CTX; a++) begin
      for (int b = 0; b < NUM_CTX; b++) begin
        ahead[a][b] = $signed(i_deficit[a]) > $signed(i_deficit[b]);
        equal[a][b] = i_deficit[a] == i_deficit[b];
      end
    end
  end

  logic       [NUM_CTX-1:0] cfg_load;
  logic                     start_valid;
  seg_start_t               start;
  logic                     preempt;
  logic                     give_up;
  logic       [NUM_CTX-1:0] give_up_ctx;
  logic                     round_request;
  logic       [NUM_CTX-1:0] boost;
  logic       [NUM_CTX-1:0] done_request;
  logic       [NUM_CTX-1:0] done_error;
  logic                     late_valid;
  ctx_t                     late_ctx;
  logic       [NUM_CTX-1:0] busy;

  asw_sched_unit #(
      .UNIT   (UNIT),
      .VARIANT(VARIANT_FLOW)
  ) u_unit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (i_time),
      .i_job_info      (job_info),
      .i_deadline_class(deadline_class),
      .i_weight        (weight),
      .i_credit        (i_credit),
      .i_ahead         (ahead),
      .i_equal         (equal),
      .i_flow_quantum  (flow_quantum),
      .i_flow_bytes    (i_flow_bytes),
      .i_stop          (i_stop),
      .i_stream_grant  (4'b0000),
      .o_cfg_load      (cfg_load),
      .o_start_valid   (start_valid),
      .i_start_ready   (i_start_ready),
      .o_start         (start),
      .o_preempt       (preempt),
      .o_give_up       (give_up),
      .o_give_up_ctx   (give_up_ctx),
      .o_round_request (round_request),
      .i_release_valid (i_release_valid),
      .i_release       (i_release),
      .i_complete_valid(1'b0),
      .i_complete      ('0),
      .i_ctx_draining  (i_ctx_draining),
      .i_unit_waiting  (i_unit_waiting),
      .i_unit_issued   (i_unit_issued),
      .i_blocked       (i_blocked),
      .i_held          ('0),
      .o_boost         (boost),
      .o_done_request  (done_request),
      .o_done_error    (done_error),
      .i_done_ack      (i_done_ack),
      .o_late_valid    (late_valid),
      .o_late_ctx      (late_ctx),
      .o_busy          (busy)
  );

  // Segment on the unit, seen from the ports
  logic running_r;
  ctx_t run_ctx_r;
  logic init_r = 1'b1;

  // A context once stopped stays stopped for the run, as after an abort. Without STOPS_RISE
  // the stops are fixed for the whole run.
  logic [NUM_CTX-1:0] stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stop_r <= '0;
    else stop_r <= i_stop;
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      running_r <= 1'b0;
      run_ctx_r <= '0;
    end else if (start_valid && i_start_ready) begin
      running_r <= 1'b1;
      run_ctx_r <= start.ctx;
    end else if (i_release_valid) begin
      running_r <= 1'b0;
    end
  end

  always @(*) begin
    assume (i_rst_n == !init_r);
    if (!init_r) begin
      if (STOPS_RISE)
        assume ((i_stop & stop_r) == stop_r);
        else assume (i_stop == stop_r);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      assume (weight[c] != '0);
      if (job_info[c].valid) assume (job_info[c].num_segments != '0);
      assume (!job_info[c].to_stream);
    end
    // Any unit may suspend a best-effort segment that it gives up
    if (i_release_valid) begin
      assume (running_r && i_release.ctx == run_ctx_r);
      if (UNIT != int'(UNIT_WARP))
        assume (i_release.status != SEG_SUSPENDED || !deadline_class[run_ctx_r]);
    end
  end

endmodule
