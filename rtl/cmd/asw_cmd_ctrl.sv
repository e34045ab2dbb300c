// Context states, first-fault recording and deadline-miss counting.
// A context leaves STOPPING only after a few settle cycles, so that a segment start or memory
// request that was already on its way when the stop rose is seen in unit_busy or ctx_idle.
module asw_cmd_ctrl
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_cmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CTX-1:0] i_ctx_enable,
    input logic               i_global_enable,
    input logic [NUM_CTX-1:0] i_abort,
    input logic [NUM_CTX-1:0] i_ctx_reset,

    // Faults from the AXI engine and from decode
    input logic   i_fault_valid,
    input fault_t i_fault,
    input logic   i_decode_fault_valid,
    input fault_t i_decode_fault,

    // Activity of the context elsewhere
    input logic [NUM_CTX-1:0] i_ctx_idle,
    input logic [NUM_CTX-1:0] i_unit_busy,
    input logic [NUM_CTX-1:0] i_work,
    input logic [NUM_CTX-1:0] i_outstanding,

    input logic i_miss_valid,
    input ctx_t i_miss_ctx,

    output ctx_state_e   [NUM_CTX-1:0]              o_state,
    output logic         [NUM_CTX-1:0]              o_stop,
    output logic         [NUM_CTX-1:0]              o_active,
    output fault_cause_e [NUM_CTX-1:0]              o_fault_cause,
    output addr_t        [NUM_CTX-1:0]              o_fault_addr,
    output logic         [NUM_CTX-1:0][       31:0] o_miss_count,
    output logic         [NUM_CTX-1:0][EVENT_W-1:0] o_event_set
);

  localparam int SETTLE_W = $clog2(STOP_SETTLE_CYCLES + 1);

  ctx_state_e   [NUM_CTX-1:0]               state_r;
  fault_cause_e [NUM_CTX-1:0]               fault_cause_r;
  addr_t        [NUM_CTX-1:0]               fault_addr_r;
  logic         [NUM_CTX-1:0][        31:0] miss_count_r;
  logic         [NUM_CTX-1:0][SETTLE_W-1:0] settle_r;
  logic         [NUM_CTX-1:0][ EVENT_W-1:0] event_r;

  logic         [NUM_CTX-1:0]               engine_hit;
  logic         [NUM_CTX-1:0]               decode_hit;
  logic         [NUM_CTX-1:0]               fault_hit;
  logic         [NUM_CTX-1:0]               stop_request;
  logic         [NUM_CTX-1:0]               drained;
  logic         [NUM_CTX-1:0]               record_fault;
  logic         [NUM_CTX-1:0]               miss_hit;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      engine_hit[c] = i_fault_valid && i_fault.ctx == CTX_W'(c);
      decode_hit[c] = i_decode_fault_valid && i_decode_fault.ctx == CTX_W'(c);
      fault_hit[c] = engine_hit[c] || decode_hit[c];
      stop_request[c] = i_abort[c] || fault_hit[c];
      drained[c] = settle_r[c] == SETTLE_W'(STOP_SETTLE_CYCLES) && i_ctx_idle[c]
          && !i_unit_busy[c] && !i_outstanding[c];
      record_fault[c] = fault_hit[c] && state_r[c] != CTX_STOPPED && fault_cause_r[c] == FAULT_NONE;
      miss_hit[c] = i_miss_valid && i_miss_ctx == CTX_W'(c);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_CTX{CTX_IDLE}};
      fault_cause_r <= {NUM_CTX{FAULT_NONE}};
      fault_addr_r <= '0;
      miss_count_r <= '0;
      settle_r <= '0;
      event_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        event_r[c] <= '0;

        if (i_ctx_reset[c]) begin
          state_r[c] <= CTX_IDLE;
          fault_cause_r[c] <= FAULT_NONE;
          fault_addr_r[c] <= '0;
          miss_count_r[c] <= '0;
          settle_r[c] <= '0;
        end else begin
          // State machine
          case (state_r[c])
            CTX_IDLE: begin
              if (stop_request[c]) state_r[c] <= CTX_STOPPING;
              else if (i_ctx_enable[c]) state_r[c] <= CTX_RUN;
            end
            CTX_RUN: begin
              if (stop_request[c]) begin
                state_r[c] <= CTX_STOPPING;
              end else if (!i_ctx_enable[c] && !i_work[c] && i_ctx_idle[c] && !i_unit_busy[c]) begin
                state_r[c] <= CTX_IDLE;
              end
            end
            CTX_STOPPING: begin
              if (settle_r[c] != SETTLE_W'(STOP_SETTLE_CYCLES)) settle_r[c] <= settle_r[c] + 1'b1;
              if (drained[c]) begin
                state_r[c] <= CTX_STOPPED;
              end
            end
            default: ;
          endcase

          // First fault only; the AXI engine's report wins over decode
          if (record_fault[c]) begin
            fault_cause_r[c] <= engine_hit[c] ? i_fault.cause : i_decode_fault.cause;
            fault_addr_r[c] <= engine_hit[c] ? i_fault.addr : i_decode_fault.addr;
            event_r[c][EVENT_FAULT] <= 1'b1;
          end

          if (miss_hit[c]) begin
            if (miss_count_r[c] != '1) miss_count_r[c] <= miss_count_r[c] + 1'b1;
            event_r[c][EVENT_MISS] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_stop[c]   = state_r[c] == CTX_STOPPING || state_r[c] == CTX_STOPPED;
      o_active[c] = state_r[c] == CTX_RUN && i_ctx_enable[c] && i_global_enable;
    end
  end

  assign o_state = state_r;
  assign o_fault_cause = fault_cause_r;
  assign o_fault_addr = fault_addr_r;
  assign o_miss_count = miss_count_r;
  // The STOPPED event leaves with the state change, not a cycle after it, so
  // that the register block sets it in the same cycle as STATUS shows STOPPED
  logic [NUM_CTX-1:0] stopping_done;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      stopping_done[c] = !i_ctx_reset[c] && state_r[c] == CTX_STOPPING && drained[c];
      o_event_set[c] = event_r[c];
      o_event_set[c][EVENT_STOPPED] = stopping_done[c];
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_checks
    // STOPPED only once nothing of the context is left anywhere
    a_stopped_when_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[c] == CTX_STOPPING && !i_ctx_reset[c] ##1 state_r[c] == CTX_STOPPED
        |-> $past(
        drained[c]
    ));

    a_stopped_left_by_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[c] == CTX_STOPPED && !i_ctx_reset[c] |=> state_r[c] == CTX_STOPPED);

    a_stopping_not_left_by_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[c] inside {CTX_RUN, CTX_STOPPING} |-> !i_ctx_reset[c]);

    a_fault_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fault_cause_r[c] != FAULT_NONE && !i_ctx_reset[c] |=> $stable(
        fault_cause_r[c]
    ) && $stable(
        fault_addr_r[c]
    ));

    a_stop_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_stop[c] && !i_ctx_reset[c] |=> o_stop[c]);

    // Miss counter saturation
    a_miss_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        miss_hit[c] && miss_count_r[c] != '1 && !i_ctx_reset[c] |=> miss_count_r[c] == $past(
        miss_count_r[c]
    ) + 32'd1);

    a_miss_count_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        miss_count_r[c] == '1 && !i_ctx_reset[c] |=> miss_count_r[c] == '1);

    a_miss_count_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        miss_hit[c] && !i_ctx_reset[c] |=> miss_count_r[c] != '0);

    a_miss_count_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ctx_reset[c] |=> miss_count_r[c] == '0);
  end
`endif

endmodule
