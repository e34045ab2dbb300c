// Context scheduler: one segment chooser per unit, with shared reporting.
//
// Each unit instance picks its next segment, earliest deadline first for
// deadline work and by deficit round robin for best effort, and keeps the
// bookkeeping of its jobs. This level keeps the byte deficit that the units
// share, forms the quanta, merges the configuration loads and busy flags, and
// reports ended jobs and late segments one a cycle. Boosts and give-ups stay
// per unit, so that the AXI engine acts only on that unit's streams.
module asw_sched
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_sched_pkg::*;
#(
    parameter int VARIANT = VARIANT_FLOW
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  time_t                                           i_time,
    input  job_info_t     [NUM_UNITS-1:0][     NUM_CTX-1:0] i_job_info,
    input  ctx_cfg_t      [  NUM_CTX-1:0]                   i_ctx_cfg,
    input  logic          [         23:0]                   i_drr_quantum,
    input  logic          [         23:0]                   i_flow_quantum,
    input  logic          [  NUM_CTX-1:0]                   i_stop,
    input  logic          [  NUM_CTX-1:0][BYTE_COUNT_W-1:0] i_ctx_bytes,
    output logic          [  NUM_CTX-1:0]                   o_cfg_load,
    output logic          [NUM_UNITS-1:0]                   o_start_valid,
    input  logic          [NUM_UNITS-1:0]                   i_start_ready,
    output seg_start_t    [NUM_UNITS-1:0]                   o_start,
    output logic          [NUM_UNITS-1:0]                   o_preempt,
    output logic          [NUM_UNITS-1:0]                   o_give_up,
    output logic          [NUM_UNITS-1:0][     NUM_CTX-1:0] o_give_up_ctx,
    input  logic          [NUM_UNITS-1:0]                   i_release_valid,
    input  seg_release_t  [NUM_UNITS-1:0]                   i_release,
    input  logic          [NUM_UNITS-1:0]                   i_complete_valid,
    input  seg_complete_t [NUM_UNITS-1:0]                   i_complete,
    input  logic          [NUM_UNITS-1:0][     NUM_CTX-1:0] i_ctx_draining,
    input  logic          [NUM_UNITS-1:0][     NUM_CTX-1:0] i_unit_waiting,
    input  logic          [NUM_UNITS-1:0][     NUM_CTX-1:0] i_unit_issued,
    input  logic          [  NUM_CTX-1:0]                   i_ctx_blocked,
    input  logic          [  NUM_CTX-1:0][BYTE_COUNT_W-1:0] i_flow_bytes,
    input  logic          [  NUM_CTX-1:0]                   i_flow_held,
    output logic          [NUM_UNITS-1:0][     NUM_CTX-1:0] o_boost,
    output logic                                            o_job_done_valid,
    output job_done_t                                       o_job_done,
    output logic                                            o_miss_valid,
    output ctx_t                                            o_miss_ctx,
    output logic          [  NUM_CTX-1:0]                   o_unit_busy,
    input  logic          [          3:0]                   i_stream_grant
);

  // Class, weight and quanta per context. The flow quantum only sets the
  // least length of a flow turn, because a switch there costs hundreds of
  // cycles.
  localparam int QUANTA = 2;
  localparam int QUANTUM_DRR = 0;
  localparam int QUANTUM_FLOW = 1;

  logic     [NUM_CTX-1:0]                    deadline_class;
  weight_t  [NUM_CTX-1:0]                    weight;
  logic     [ QUANTA-1:0][       23:0]       quantum_base;
  logic     [ QUANTA-1:0][       23:0]       base_r;
  weight_t  [NUM_CTX-1:0]                    weight_r;
  logic     [ QUANTA-1:0][NUM_CTX-1:0][31:0] product_outer_r;
  logic     [ QUANTA-1:0][NUM_CTX-1:0][15:0] product_middle_r;
  quantum_t [ QUANTA-1:0][NUM_CTX-1:0]       quantum_r;

  assign quantum_base[QUANTUM_DRR] = (i_drr_quantum < 24'(QUANTUM_FLOOR)) ? 24'(QUANTUM_FLOOR) :
      i_drr_quantum;
  assign quantum_base[QUANTUM_FLOW] = i_flow_quantum;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      deadline_class[c] = i_ctx_cfg[c].deadline_class;
      weight[c] = (i_ctx_cfg[c].weight == '0) ? weight_t'(1) : i_ctx_cfg[c].weight;
    end
  end

  // Quantum times weight: the floored operands are registered, because the
  // floor's compare and the multiply do not both fit behind the input port.
  // The base goes in as three bytes, so the product stage holds only 8x8
  // multiplies. The outer two do not overlap and are simply placed side by
  // side, which leaves the sum stage one add.
  always_ff @(posedge i_clk) begin
    base_r   <= quantum_base;
    weight_r <= weight;
    for (int q = 0; q < QUANTA; q++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        product_outer_r[q][c][15:0] <= 16'(base_r[q][7:0]) * 16'(weight_r[c]);
        product_outer_r[q][c][31:16] <= 16'(base_r[q][23:16]) * 16'(weight_r[c]);
        product_middle_r[q][c] <= 16'(base_r[q][15:8]) * 16'(weight_r[c]);
        quantum_r[q][c] <= product_outer_r[q][c] + {8'd0, product_middle_r[q][c], 8'd0};
      end
    end
  end

  // Shared deficit
  logic [NUM_UNITS-1:0] round_request;
  logic [NUM_CTX-1:0] credit;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] ahead;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] equal;

  asw_sched_deficit u_deficit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_bytes     (i_ctx_bytes),
      .i_deadline_class(deadline_class),
      .i_stop          (i_stop),
      .i_quantum       (quantum_r[QUANTUM_DRR]),
      .i_weight        (weight),
      .i_round_request (round_request != '0),
      .o_credit        (credit),
      .o_ahead         (ahead),
      .o_equal         (equal)
  );

  // Units
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] cfg_load;
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] busy;
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] done_request;
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] done_error;
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] done_ack;
  logic [NUM_UNITS-1:0] late_valid;
  ctx_t [NUM_UNITS-1:0] late_ctx;

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    asw_sched_unit #(
        .UNIT   (u),
        .VARIANT(VARIANT)
    ) u_unit (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_time          (i_time),
        .i_job_info      (i_job_info[u]),
        .i_deadline_class(deadline_class),
        .i_weight        (weight),
        .i_credit        (credit),
        .i_ahead         (ahead),
        .i_equal         (equal),
        .i_flow_quantum  (quantum_r[QUANTUM_FLOW]),
        .i_flow_bytes    (i_flow_bytes),
        .i_stop          (i_stop),
        .i_stream_grant  (i_stream_grant),
        .o_cfg_load      (cfg_load[u]),
        .o_start_valid   (o_start_valid[u]),
        .i_start_ready   (i_start_ready[u]),
        .o_start         (o_start[u]),
        .o_preempt       (o_preempt[u]),
        .o_give_up       (o_give_up[u]),
        .o_give_up_ctx   (o_give_up_ctx[u]),
        .o_round_request (round_request[u]),
        .i_release_valid (i_release_valid[u]),
        .i_release       (i_release[u]),
        .i_complete_valid(i_complete_valid[u]),
        .i_complete      (i_complete[u]),
        .i_ctx_draining  (i_ctx_draining[u]),
        .i_unit_waiting  (i_unit_waiting[u]),
        .i_unit_issued   (i_unit_issued[u]),
        .i_blocked       (i_ctx_blocked | i_flow_held),
        .i_held          ((u == int'(UNIT_FLOW)) ? i_flow_held : '0),
        .o_boost         (o_boost[u]),
        .o_done_request  (done_request[u]),
        .o_done_error    (done_error[u]),
        .i_done_ack      (done_ack[u]),
        .o_late_valid    (late_valid[u]),
        .o_late_ctx      (late_ctx[u]),
        .o_busy          (busy[u])
    );
  end

  always_comb begin
    o_cfg_load  = '0;
    o_unit_busy = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      o_cfg_load  = o_cfg_load | cfg_load[u];
      o_unit_busy = o_unit_busy | busy[u];
    end
  end

  // Ended jobs, lowest unit and context first
  logic done_pick;
  logic [UNIT_W-1:0] done_unit;
  ctx_t done_ctx;
  logic done_pick_error;

  always_comb begin
    done_pick = 1'b0;
    done_unit = '0;
    done_ctx = '0;
    done_pick_error = 1'b0;
    done_ack = '0;
    for (int u = NUM_UNITS - 1; u >= 0; u--) begin
      for (int c = NUM_CTX - 1; c >= 0; c--) begin
        if (done_request[u][c]) begin
          done_pick = 1'b1;
          done_unit = UNIT_W'(u);
          done_ctx = CTX_W'(c);
          done_pick_error = done_error[u][c];
        end
      end
    end
    if (done_pick) begin
      done_ack[done_unit][done_ctx] = 1'b1;
    end
  end

  logic job_done_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_done_valid_r <= 1'b0;
    end else begin
      job_done_valid_r <= done_pick;
    end
  end

  assign o_job_done_valid = job_done_valid_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (done_pick) begin
      o_job_done.ctx   <= done_ctx;
      o_job_done.unit  <= unit_e'(done_unit);
      o_job_done.error <= done_pick_error;
    end
  end

  // Late segments wait in a counter per context
  logic [NUM_CTX-1:0][MISS_COUNT_W-1:0] miss_count_r;
  ctx_t miss_pointer_r;
  logic miss_pick;
  ctx_t miss_pick_ctx;
  logic miss_valid_r;

  assign o_miss_valid = miss_valid_r && i_rst_n;

  always_comb begin
    miss_pick = 1'b0;
    miss_pick_ctx = miss_pointer_r;
    for (int step = NUM_CTX - 1; step >= 0; step--) begin
      if (miss_count_r[CTX_W'(miss_pointer_r+CTX_W'(step))] != '0) begin
        miss_pick = 1'b1;
        miss_pick_ctx = CTX_W'(miss_pointer_r + CTX_W'(step));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_count_r <= '0;
      miss_pointer_r <= '0;
      miss_valid_r <= 1'b0;
      o_miss_ctx <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [2:0] arrivals;
        arrivals = '0;
        for (int u = 0; u < NUM_UNITS; u++) begin
          arrivals = arrivals + 3'(late_valid[u] && (late_ctx[u] == CTX_W'(c)));
        end
        miss_count_r[c] <= miss_count_r[c] + MISS_COUNT_W'(arrivals) -
            MISS_COUNT_W'(miss_pick && (miss_pick_ctx == CTX_W'(c)));
      end
      miss_valid_r <= miss_pick;
      o_miss_ctx   <= miss_pick_ctx;
      if (miss_pick) begin
        miss_pointer_r <= miss_pick_ctx + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_miss_assert
    a_miss_count_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        miss_count_r[c] < MISS_COUNT_W'((1 << MISS_COUNT_W) - NUM_UNITS));
  end

  a_done_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(done_ack));
`endif

endmodule
