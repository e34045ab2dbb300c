// Command processor: registers, descriptor rings, job slots, fences and context control.
// Descriptors are fetched one per context on read stream 0, decoded one at a time into the job
// slots and offered to the scheduler. Signals retire in ring order and write the fence value back
// on write stream 0. Aborts and faults stop a context until software resets it.
module asw_cmd
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_cmd_pkg::*;
#(
    parameter int VARIANT = VARIANT_FLOW,
    parameter logic [NUM_UNITS-1:0] UNITS_PRESENT = '1,
    parameter logic STREAM_PRESENT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Read port, stream 0
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output mem_req_t o_rd_req,
    input  logic     i_rd_cpl_valid,
    input  rd_cpl_t  i_rd_cpl,

    // Write port, stream 0
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output mem_req_t o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_cpl_valid,
    input  wr_cpl_t  i_wr_cpl,

    // AXI engine
    input logic   [NUM_CTX-1:0] i_rd_eligible,
    input logic   [NUM_CTX-1:0] i_wr_eligible,
    input logic                 i_fault_valid,
    input fault_t               i_fault,
    input logic   [NUM_CTX-1:0] i_ctx_idle,
    input logic                 i_protocol_error,

    // Configuration for the other units
    output ctx_cfg_t [NUM_CTX-1:0] o_ctx_cfg,
    output logic     [NUM_CTX-1:0] o_stop,
    output logic     [        5:0] o_be_read_cap,
    output logic     [        4:0] o_be_write_cap,
    output logic     [       23:0] o_drr_quantum,
    output logic     [       31:0] o_stream_watchdog,
    output logic     [       23:0] o_flow_quantum,

    // Scheduler
    input  logic         [  NUM_CTX-1:0]              i_cfg_load,
    output job_info_t    [NUM_UNITS-1:0][NUM_CTX-1:0] o_job_info,
    output warp_job_t    [  NUM_CTX-1:0]              o_warp_job,
    output scatter_job_t [  NUM_CTX-1:0]              o_scatter_job,
    output pyramid_job_t [  NUM_CTX-1:0]              o_pyramid_job,
    output flow_job_t    [  NUM_CTX-1:0]              o_flow_job,
    output depth_job_t   [  NUM_CTX-1:0]              o_depth_job,
    input  logic                                      i_job_done_valid,
    input  job_done_t                                 i_job_done,
    input  logic         [  NUM_CTX-1:0]              i_unit_busy,
    input  logic                                      i_miss_valid,
    input  ctx_t                                      i_miss_ctx,

    // Parallax counts of a completed scatter job
    input logic        i_count_valid,
    input ctx_t        i_count_ctx,
    input logic [31:0] i_count_saturated,
    input logic [31:0] i_count_near,

    input logic i_stream_watchdog_event
);

  localparam int RAM_ADDR_W = $clog2(NUM_CTX * DESC_BEATS);

  // Register block outputs
  logic                                       global_enable;
  addr_t        [   NUM_CTX-1:0]              ring_base;
  logic         [   NUM_CTX-1:0][        3:0] ring_size;
  ring_index_t  [   NUM_CTX-1:0]              ring_tail;
  logic         [   NUM_CTX-1:0]              doorbell;
  ring_index_t  [   NUM_CTX-1:0]              doorbell_tail;
  logic         [   NUM_CTX-1:0]              ctx_enable;
  addr_t        [   NUM_CTX-1:0]              fence_addr;
  logic         [   NUM_CTX-1:0]              abort;
  logic         [   NUM_CTX-1:0]              ctx_reset;

  // Context control
  ctx_state_e   [   NUM_CTX-1:0]              ctx_state;
  logic         [   NUM_CTX-1:0]              stop;
  logic         [   NUM_CTX-1:0]              active;
  fault_cause_e [   NUM_CTX-1:0]              fault_cause;
  addr_t        [   NUM_CTX-1:0]              fault_addr;
  logic         [   NUM_CTX-1:0][       31:0] miss_count;
  logic         [   NUM_CTX-1:0][       31:0] parallax_saturated_r;
  logic         [   NUM_CTX-1:0][       31:0] parallax_near_r;
  logic         [   NUM_CTX-1:0][EVENT_W-1:0] ctrl_event;
  logic         [   NUM_CTX-1:0][EVENT_W-1:0] event_set;
  logic         [   NUM_CTX-1:0]              busy;
  logic         [   NUM_CTX-1:0]              outstanding;
  logic                                       block_idle;

  // Fetch and decode
  logic         [   NUM_CTX-1:0]              full;
  logic         [   NUM_CTX-1:0][        3:0] staged_type;
  addr_t        [   NUM_CTX-1:0]              desc_addr;
  logic                                       ram_read_enable;
  logic         [RAM_ADDR_W-1:0]              ram_read_address;
  beat_t                                      ram_read_data;
  logic                                       decode_done;
  ctx_t                                       decode_ctx;
  logic                                       decode_commit;
  decoded_t                                   decoded;
  logic                                       decode_fault_valid;
  fault_t                                     decode_fault;
  ring_index_t  [   NUM_CTX-1:0]              ring_head;
  logic         [   NUM_CTX-1:0]              fetch_work;
  logic         [   NUM_CTX-1:0]              fetch_outstanding;

  // Slots and fences
  logic         [ NUM_UNITS-1:0][NUM_CTX-1:0] slot_free;
  logic         [ NUM_UNITS-1:0][NUM_CTX-1:0] slot_finished;
  logic         [ NUM_UNITS-1:0][NUM_CTX-1:0] slot_failed;
  logic         [   NUM_CTX-1:0]              slot_work;
  logic         [   NUM_CTX-1:0]              retire;
  unit_e        [   NUM_CTX-1:0]              retire_unit;
  logic         [   NUM_CTX-1:0][       31:0] fence;
  logic         [   NUM_CTX-1:0]              fence_event;
  logic         [   NUM_CTX-1:0]              fence_work;
  logic         [   NUM_CTX-1:0]              fence_outstanding;

  // Eligibility flags of the AXI engine
  logic         [   NUM_CTX-1:0]              rd_eligible_r;
  logic         [   NUM_CTX-1:0]              wr_eligible_r;

  // The flags are registered once more before the request arbiters, so that no path runs from
  // an input of the block to its request ports. Requests follow eligibility one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_eligible_r <= '0;
      wr_eligible_r <= '0;
    end else begin
      rd_eligible_r <= i_rd_eligible;
      wr_eligible_r <= i_wr_eligible;
    end
  end

  asw_regs #(
      .VARIANT(VARIANT)
  ) u_regs (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_psel                 (i_psel),
      .i_penable              (i_penable),
      .i_pwrite               (i_pwrite),
      .i_paddr                (i_paddr),
      .i_pwdata               (i_pwdata),
      .i_pstrb                (i_pstrb),
      .i_pprot                (i_pprot),
      .o_prdata               (o_prdata),
      .o_pready               (o_pready),
      .o_pslverr              (o_pslverr),
      .o_irq                  (o_irq),
      .o_global_enable        (global_enable),
      .o_be_read_cap          (o_be_read_cap),
      .o_be_write_cap         (o_be_write_cap),
      .o_drr_quantum          (o_drr_quantum),
      .o_stream_watchdog      (o_stream_watchdog),
      .o_flow_quantum         (o_flow_quantum),
      .i_stream_watchdog_event(i_stream_watchdog_event),
      .i_protocol_error       (i_protocol_error),
      .i_block_idle           (block_idle),
      .o_ring_base            (ring_base),
      .o_ring_size            (ring_size),
      .o_ring_tail            (ring_tail),
      .o_doorbell             (doorbell),
      .o_doorbell_tail        (doorbell_tail),
      .o_ctx_enable           (ctx_enable),
      .o_fence_addr           (fence_addr),
      .o_abort                (abort),
      .o_ctx_reset            (ctx_reset),
      .i_ring_head            (ring_head),
      .i_ctx_state            (ctx_state),
      .i_ctx_busy             (busy),
      .i_fence                (fence),
      .i_fault_cause          (fault_cause),
      .i_fault_addr           (fault_addr),
      .i_miss_count           (miss_count),
      .i_parallax_saturated   (parallax_saturated_r),
      .i_parallax_near        (parallax_near_r),
      .i_event_set            (event_set),
      .i_cfg_load             (i_cfg_load),
      .o_ctx_cfg              (o_ctx_cfg)
  );

  asw_cmd_ctrl u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ctx_enable        (ctx_enable),
      .i_global_enable     (global_enable),
      .i_abort             (abort),
      .i_ctx_reset         (ctx_reset),
      .i_fault_valid       (i_fault_valid),
      .i_fault             (i_fault),
      .i_decode_fault_valid(decode_fault_valid),
      .i_decode_fault      (decode_fault),
      .i_ctx_idle          (i_ctx_idle),
      .i_unit_busy         (i_unit_busy),
      .i_work              (busy),
      .i_outstanding       (outstanding),
      .i_miss_valid        (i_miss_valid),
      .i_miss_ctx          (i_miss_ctx),
      .o_state             (ctx_state),
      .o_stop              (stop),
      .o_active            (active),
      .o_fault_cause       (fault_cause),
      .o_fault_addr        (fault_addr),
      .o_miss_count        (miss_count),
      .o_event_set         (ctrl_event)
  );

  asw_cmd_fetch u_fetch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_active          (active),
      .i_stop            (stop),
      .i_ctx_reset       (ctx_reset),
      .i_ring_base       (ring_base),
      .i_ring_size       (ring_size),
      .i_ring_tail       (ring_tail),
      .i_doorbell        (doorbell),
      .i_doorbell_tail   (doorbell_tail),
      .i_rd_eligible     (rd_eligible_r),
      .o_rd_req_valid    (o_rd_req_valid),
      .i_rd_req_ready    (i_rd_req_ready),
      .o_rd_req          (o_rd_req),
      .i_rd_cpl_valid    (i_rd_cpl_valid),
      .i_rd_cpl          (i_rd_cpl),
      .o_full            (full),
      .o_type            (staged_type),
      .o_desc_addr       (desc_addr),
      .i_ram_read_enable (ram_read_enable),
      .i_ram_read_address(ram_read_address),
      .o_ram_read_data   (ram_read_data),
      .i_decode_done     (decode_done),
      .i_decode_ctx      (decode_ctx),
      .i_decode_commit   (decode_commit),
      .o_ring_head       (ring_head),
      .o_work            (fetch_work),
      .o_outstanding     (fetch_outstanding)
  );

  asw_cmd_decode #(
      .VARIANT       (VARIANT),
      .UNITS_PRESENT (UNITS_PRESENT),
      .STREAM_PRESENT(STREAM_PRESENT)
  ) u_decode (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_full            (full),
      .i_type            (staged_type),
      .i_desc_addr       (desc_addr),
      .i_stop            (stop),
      .i_slot_free       (slot_free),
      .o_ram_read_enable (ram_read_enable),
      .o_ram_read_address(ram_read_address),
      .i_ram_read_data   (ram_read_data),
      .o_done            (decode_done),
      .o_done_ctx        (decode_ctx),
      .o_commit          (decode_commit),
      .o_decoded         (decoded),
      .o_fault_valid     (decode_fault_valid),
      .o_fault           (decode_fault)
  );

  asw_cmd_slots u_slots (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_commit        (decode_commit),
      .i_decoded       (decoded),
      .i_active        (active),
      .i_stop          (stop),
      .i_ctx_reset     (ctx_reset),
      .i_fence         (fence),
      .i_job_done_valid(i_job_done_valid),
      .i_job_done      (i_job_done),
      .i_retire        (retire),
      .i_retire_unit   (retire_unit),
      .o_slot_free     (slot_free),
      .o_slot_finished (slot_finished),
      .o_slot_failed   (slot_failed),
      .o_work          (slot_work),
      .o_job_info      (o_job_info),
      .o_warp_job      (o_warp_job),
      .o_scatter_job   (o_scatter_job),
      .o_pyramid_job   (o_pyramid_job),
      .o_flow_job      (o_flow_job),
      .o_depth_job     (o_depth_job)
  );

  asw_cmd_fence u_fence (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_commit       (decode_commit),
      .i_decoded      (decoded),
      .i_stop         (stop),
      .i_ctx_reset    (ctx_reset),
      .i_slot_finished(slot_finished),
      .i_slot_failed  (slot_failed),
      .o_retire       (retire),
      .o_retire_unit  (retire_unit),
      .i_fence_addr   (fence_addr),
      .i_wr_eligible  (wr_eligible_r),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_beat_valid(o_wr_beat_valid),
      .i_wr_beat_ready(i_wr_beat_ready),
      .o_wr_beat      (o_wr_beat),
      .i_wr_cpl_valid (i_wr_cpl_valid),
      .i_wr_cpl       (i_wr_cpl),
      .o_fence        (fence),
      .o_fence_event  (fence_event),
      .o_work         (fence_work),
      .o_outstanding  (fence_outstanding)
  );

  // Parallax counts, added in the cycle after the report. A report of a context that is
  // stopping in either cycle is dropped. Each context takes its own copy of the report, zero
  // when the report is not its own, so the adders see no context compare and no fan-out.
  logic [NUM_CTX-1:0][31:0] count_saturated_r;
  logic [NUM_CTX-1:0][31:0] count_near_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_saturated_r <= '0;
      count_near_r <= '0;
      parallax_saturated_r <= '0;
      parallax_near_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_count_valid && i_count_ctx == CTX_W'(c) && !stop[c]) begin
          count_saturated_r[c] <= i_count_saturated;
          count_near_r[c] <= i_count_near;
        end else begin
          count_saturated_r[c] <= '0;
          count_near_r[c] <= '0;
        end

        if (ctx_reset[c]) begin
          parallax_saturated_r[c] <= '0;
          parallax_near_r[c] <= '0;
        end else if (!stop[c]) begin
          parallax_saturated_r[c] <= select_count_sum(
              parallax_saturated_r[c], count_saturated_r[c], 1'b0
          );
          parallax_near_r[c] <= select_count_sum(parallax_near_r[c], count_near_r[c], 1'b0);
        end
      end
    end
  end

  // Status and events
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = fetch_work[c] || slot_work[c] || fence_work[c] || i_unit_busy[c];
      outstanding[c] = fetch_outstanding[c] || fence_outstanding[c];
      event_set[c] = ctrl_event[c];
      event_set[c][EVENT_FENCE] = fence_event[c];
    end
  end

  assign block_idle = busy == '0 && i_ctx_idle == '1;
  assign o_stop = stop;

`ifndef SYNTHESIS
  // Jobs are offered only while their context runs, and a new offer needs it active
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_checks
    for (genvar u = 0; u < NUM_UNITS; u++) begin : g_units
      a_offer_running :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_job_info[u][c].valid |-> ctx_state[c] == CTX_RUN && !stop[c]);

      a_new_offer_active :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
          o_job_info[u][c].valid
      ) |-> active[c]);
    end

    a_no_fetch_when_stopped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_req_valid && o_rd_req.ctx == CTX_W'(c) |-> !stop[c]);
  end

  a_valid_low_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_rd_req_valid && !o_wr_req_valid && !o_wr_beat_valid);
`endif

endmodule
