// Abort-to-STOPPED bound and the no-issue rule of a stopping context, at the APB and AXI ports
//
// A context's STATUS reads show how long its stop took: a read of STOPPING later than the
// context's limit after its ABORT fails, and the first read of STOPPED gives an upper bound on
// the time, which the summary prints without a check. The limit comes from the case (set_limit), and a context
// without one is only measured.
//
// An AR or AW request of a stopping context fails when it first becomes valid more than
// ISSUE_SLACK cycles after the access phase of the ABORT, not counting the cycles in which that
// channel was stalled (valid high and ready low). A request that was already valid stays valid
// until it is taken, however long that is.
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
  // The state register takes the ABORT at the end of the access phase, and the issue step drops
  // the context's requests from the next cycle on. The last request it queued, in the access
  // phase, is valid on AR or AW one cycle later. The address queue holds two requests, and the
  // second becomes valid in the cycle after the first is taken, which the stalls account for.
  localparam int ISSUE_SLACK = 1;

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

  // Channel stalls since reset, and their count at each context's ABORT
  longint unsigned ar_stalls = 0;
  longint unsigned aw_stalls = 0;
  longint unsigned ar_stalls_at_abort[NUM_CTX];
  longint unsigned aw_stalls_at_abort[NUM_CTX];
  logic ar_valid_r;
  logic ar_ready_r;
  logic aw_valid_r;
  logic aw_ready_r;

  // Requests of stopping contexts, for the log
  int late_requests = 0;
  longint unsigned longest_counted = 0;
  longint unsigned longest_valid = 0;
  longint unsigned longest_handshake = 0;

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
    ar_valid_r = 1'b0;
    ar_ready_r = 1'b0;
    aw_valid_r = 1'b0;
    aw_ready_r = 1'b0;
  endfunction

  // Figures for the log
  function automatic void summary();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (stops_seen[c] == 0) continue;
      $display("PERF %s ctx%0d stops=%0d abort_to_stopped_read=%0d limit=%0d", NAME, c,
               stops_seen[c], worst[c], limit[c]);
    end
    if (late_requests != 0)
      $display("PERF %s_issue requests=%0d longest_valid=%0d counted=%0d longest_handshake=%0d limit=%0d",
               NAME, late_requests, longest_valid, longest_counted, longest_handshake, ISSUE_SLACK);
  endfunction

  // A request that first becomes valid after its context's ABORT
  function automatic void valid_check(input logic [5:0] id, input bit is_write);
    int ctx = int'(id[5:3]);
    string kind = is_write ? "write" : "read";
    longint unsigned stalls;
    longint unsigned taken;
    longint unsigned counted;
    if (!stopping[ctx]) return;
    stalls = is_write ? aw_stalls - aw_stalls_at_abort[ctx] : ar_stalls - ar_stalls_at_abort[ctx];
    taken = cycle - abort_cycle[ctx];
    counted = taken - stalls;
    late_requests++;
    if (taken > longest_valid) longest_valid = taken;
    if (counted > longest_counted) longest_counted = counted;
    if (counted > ISSUE_SLACK)
      report($sformatf(
             "%s id %h valid %0d cycles after the ABORT of context %0d, %0d of them stalled, limit %0d",
             kind, id, taken, ctx, stalls, ISSUE_SLACK));
  endfunction

  function automatic void handshake_seen(input logic [5:0] id);
    int ctx = int'(id[5:3]);
    if (stopping[ctx] && cycle - abort_cycle[ctx] > longest_handshake)
      longest_handshake = cycle - abort_cycle[ctx];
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
        ar_stalls_at_abort[ctx] = ar_stalls;
        aw_stalls_at_abort[ctx] = aw_stalls;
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

    // A valid is new when the channel was idle or took a request in the cycle before
    if (i_arvalid && (!ar_valid_r || ar_ready_r)) valid_check(i_arid, 1'b0);
    if (i_awvalid && (!aw_valid_r || aw_ready_r)) valid_check(i_awid, 1'b1);
    if (i_arvalid && i_arready) handshake_seen(i_arid);
    if (i_awvalid && i_awready) handshake_seen(i_awid);

    if (i_arvalid && !i_arready) ar_stalls++;
    if (i_awvalid && !i_awready) aw_stalls++;
    ar_valid_r = i_arvalid;
    ar_ready_r = i_arready;
    aw_valid_r = i_awvalid;
    aw_ready_r = i_awready;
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
