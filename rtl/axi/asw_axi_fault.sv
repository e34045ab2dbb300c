// Fault collection of the AXI engine.
//
// Faults are kept per context until they are reported, one a cycle and lowest context first.
// A faulted context counts as stopped inside the engine until the command processor's stop
// has been seen, so nothing more of it is issued in between.
module asw_axi_fault
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic   [NUM_CTX-1:0] i_stop,
    // Sources in priority order: read window, write window, read response, write response
    input  logic   [        3:0] i_source_valid,
    input  ctx_t   [        3:0] i_source_ctx,
    input  addr_t  [        3:0] i_source_addr,
    output logic   [NUM_CTX-1:0] o_fault_stop,
    output logic   [NUM_CTX-1:0] o_pending_nxt,
    output logic                 o_fault_valid,
    output fault_t               o_fault
);

  localparam fault_cause_e SOURCE_CAUSE[4] = '{
      FAULT_WINDOW_RD,
      FAULT_WINDOW_WR,
      FAULT_RESP_RD,
      FAULT_RESP_WR
  };

  logic   [NUM_CTX-1:0] pending_r;
  fault_t [NUM_CTX-1:0] record_r;
  logic   [NUM_CTX-1:0] fault_stop_r;

  // New faults by context
  logic   [NUM_CTX-1:0] detected;
  fault_t [NUM_CTX-1:0] detected_record;

  always_comb begin
    detected = '0;
    detected_record = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int s = 3; s >= 0; s--) begin
        if (i_source_valid[s] && i_source_ctx[s] == ctx_t'(c)) begin
          detected[c] = 1'b1;
          detected_record[c].ctx = ctx_t'(c);
          detected_record[c].cause = SOURCE_CAUSE[s];
          detected_record[c].addr = i_source_addr[s];
        end
      end
    end
  end

  // Report the lowest pending context
  logic [NUM_CTX-1:0] report;

  always_comb begin
    report = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (pending_r[c]) report = NUM_CTX'(1) << c;
    end
  end

  always_comb begin
    o_fault = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (report[c]) o_fault = record_r[c];
    end
  end

  assign o_fault_valid = |pending_r && i_rst_n;
  assign o_pending_nxt = (pending_r & ~report) | (detected & ~pending_r);
  assign o_fault_stop  = fault_stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      fault_stop_r <= '0;
    end else begin
      pending_r    <= o_pending_nxt;
      fault_stop_r <= (fault_stop_r & ~i_stop) | detected;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (detected[c] && !pending_r[c]) record_r[c] <= detected_record[c];
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_one_fault_per_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (detected & (fault_stop_r | i_stop)) == '0);

  a_report_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(report));
`endif

endmodule
