// Abort-to-STOPPED bound and the no-issue rule of a stopping context, at the APB and AXI ports
//
// A context's STATUS reads show how long its stop took: a read of STOPPING later than the
// context's limit after its ABORT fails, and the first read of STOPPED gives an upper bound on
// the time, which the summary prints without a check. The limit comes from the case (set_limit), and a context
// without one is only measured.
module asw_stop_check #(
    parameter string NAME = "stop_check"
) (
    input logic        i_clk,
    input logic        i_rst_n,
    // APB, sampled at the access phase
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [15:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [ 3:0] i_pstrb,
    input logic [31:0] i_prdata,
    input logic        i_pready,
    input logic        i_pslverr,
    // AXI address handshakes
    input logic        i_arvalid,
    input logic        i_arready,
    input logic [ 5:0] i_arid,
    input logic        i_awvalid,
    input logic        i_awready,
    input logic [ 5:0] i_awid
);

  localparam int NUM_CTX = 8;
  localparam int MAX_MESSAGES = 50;
  // The ABORT write reaches the engine's stop through the register and the command processor's
  // state, so a request granted in these cycles after the APB access may still be issued
  localparam int ISSUE_SLACK = 8;

  localparam logic [7:0] OFFSET_CONTROL = 8'h14;
  localparam logic [7:0] OFFSET_STATUS = 8'h18;
  localparam logic [1:0] STATE_STOPPING = 2'd2;
  localparam logic [1:0] STATE_STOPPED = 2'd3;

  int error_count = 0;
  int messages = 0;
  longint unsigned cycle = 0;

  longint unsigned limit[NUM_CTX];
  bit stopping[NUM_CTX];
  longint unsigned abort_cycle[NUM_CTX];
  longint unsigned worst[NUM_CTX];
  int stops_seen[NUM_CTX];

  function automatic void report(input string message);
    error_count++;
    messages++;
    if (messages <= MAX_MESSAGES) $error("%s: cycle %0d: %s", NAME, cycle, message);
  endfunction

  function automatic void set_limit(input int ctx, input longint unsigned cycles);
    limit[ctx] = cycles;
  endfunction

  function automatic void clear_state();
    for (int c = 0; c < NUM_CTX; c++) stopping[c] = 1'b0;
  endfunction

  // Figures for the log
  function automatic void summary();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (stops_seen[c] == 0) continue;
      $display("PERF %s ctx%0d stops=%0d abort_to_stopped_read=%0d limit=%0d", NAME, c,
               stops_seen[c], worst[c], limit[c]);
    end
  endfunction

  function automatic void issue_check(input logic [5:0] id, input string kind);
    int ctx = int'(id[5:3]);
    if (stopping[ctx] && cycle - abort_cycle[ctx] > ISSUE_SLACK)
      report($sformatf("%s id %h issued %0d cycles after the ABORT of context %0d", kind, id,
                       cycle - abort_cycle[ctx], ctx));
  endfunction

  function automatic void step();
    int ctx;
    longint unsigned taken;
    if (i_psel && i_penable && i_pready && !i_pslverr && i_paddr >= 16'h0100 &&
        i_paddr < 16'h0900) begin
      ctx = int'(i_paddr[11:8]) - 1;

      // ABORT starts the clock unless the context is already stopping
      if (i_pwrite && i_paddr[7:0] == OFFSET_CONTROL && i_pstrb[0] && i_pwdata[1] &&
          !stopping[ctx]) begin
        stopping[ctx] = 1'b1;
        abort_cycle[ctx] = cycle;
      end

      if (i_pwrite && i_paddr[7:0] == OFFSET_CONTROL && i_pstrb[0] && i_pwdata[2])
        stopping[ctx] = 1'b0;

      if (!i_pwrite && i_paddr[7:0] == OFFSET_STATUS && stopping[ctx]) begin
        taken = cycle - abort_cycle[ctx];
        if (i_prdata[1:0] == STATE_STOPPING && limit[ctx] != 0 && taken > limit[ctx])
          report($sformatf("context %0d still STOPPING %0d cycles after its ABORT, limit %0d", ctx,
                           taken, limit[ctx]));
        // A late first read of STOPPED says only when the program looked, so it is no error
        if (i_prdata[1:0] == STATE_STOPPED) begin
          if (taken > worst[ctx]) worst[ctx] = taken;
          stops_seen[ctx]++;
          stopping[ctx] = 1'b0;
        end
      end
    end

    if (i_arvalid && i_arready) issue_check(i_arid, "read");
    if (i_awvalid && i_awready) issue_check(i_awid, "write");
  endfunction

  initial begin
    for (int c = 0; c < NUM_CTX; c++) begin
      limit[c] = 0;
      worst[c] = 0;
      stops_seen[c] = 0;
    end
    clear_state();
    forever begin
      @(posedge i_clk);
      cycle++;
      if (!i_rst_n) begin
        clear_state();
        continue;
      end
      step();
    end
  end

endmodule
