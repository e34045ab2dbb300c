// Stop bound checker: each context from its ABORT write or fault to STOPPED
//
// STOPPED is taken as the first cycle at least four cycles after the stop in which the command
// processor's inputs show the engine idle for the context and no unit holding it, and no
// transaction of it is open at the AXI port. That is the condition of the state at those ports, a
// register stage or two before CTX_STATUS reads STOPPED. The bound is the stop bound of the
// scheduling chapter for the units that the context was offered or used since its last reset.
module asw_abort_check #(
    parameter string NAME = "abort_check"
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
    input logic        i_pready,
    input logic        i_pslverr,
    // AXI handshakes
    input logic        i_arvalid,
    input logic        i_arready,
    input logic [ 5:0] i_arid,
    input logic [ 7:0] i_arlen,
    input logic        i_rvalid,
    input logic        i_rready,
    input logic [ 5:0] i_rid,
    input logic        i_awvalid,
    input logic        i_awready,
    input logic [ 5:0] i_awid,
    input logic        i_bvalid,
    input logic        i_bready,
    input logic [ 5:0] i_bid,
    // Worst latency of the memory model in cycles
    input int          i_latency
);

  localparam int NUM_CTX = 8;
  localparam int NUM_UNITS = 5;
  localparam int READ_LIMIT = 32;
  localparam int WRITE_LIMIT = 16;
  localparam int BEATS = 8;
  localparam int CHOICE = 24;
  localparam int STOP_RULE = 4;
  localparam int BOOST_REACH = 64;
  localparam int MAX_MESSAGES = 50;
  localparam int NO_UNIT = -1;
  localparam logic [7:0] OFFSET_CONTROL = 8'h14;
  localparam logic [7:0] OFFSET_CLASS = 8'h40;
  localparam logic [7:0] OFFSET_QUOTA = 8'h48;

  // Rows of the blocking term, [unit] in the scheduler's order (pyramid, flow, scatter, warp, depth)
  localparam int ROW_BURSTS[NUM_UNITS] = '{1120, 211, 93, 132, 273};
  localparam int ROW_CYCLES[NUM_UNITS] = '{13000, 7000, 5100, 600, 2200};
  localparam int STREAM_BURSTS = 780;
  localparam int STREAM_CYCLES = 8640;
  localparam string UNIT_NAMES[NUM_UNITS] = '{"pyramid", "flow", "scatter", "warp", "depth"};

  int error_count = 0;
  int messages = 0;
  longint unsigned cycle = 0;

  // Shadow registers, the largest quotas that the active copy can have held since the context's
  // reset, and the least that it can have held in the deadline class
  int shadow_read[NUM_CTX];
  int shadow_write[NUM_CTX];
  bit shadow_deadline[NUM_CTX];
  int most_read[NUM_CTX];
  int most_write[NUM_CTX];
  int least_read[NUM_CTX];
  int least_write[NUM_CTX];
  bit deadline[NUM_CTX];

  // Transactions open at the AXI port
  int open_count[NUM_CTX];
  int read_lens[64][$];
  int read_beats[64];

  // Watch of each stop
  bit watching[NUM_CTX];
  bit abort_written[NUM_CTX];
  bit stop_seen[NUM_CTX];
  longint unsigned start_cycle[NUM_CTX];
  longint unsigned stop_cycle[NUM_CTX];
  longint unsigned last_boost[NUM_CTX];
  longint bound[NUM_CTX];
  string reason[NUM_CTX];
  bit [NUM_UNITS-1:0] used[NUM_CTX];
  bit streamed[NUM_CTX];
  logic [7:0] stop_r;

  // Figures for the log
  int stops = 0;
  int unbounded = 0;
  longint longest = 0;
  longint longest_bound = 0;
  int longest_ctx = 0;
  longint least_margin = 0;
  bit margin_seen = 1'b0;

  function automatic void report(input string message);
    error_count++;
    messages++;
    if (messages <= MAX_MESSAGES) $error("%s: cycle %0d: %s", NAME, cycle, message);
  endfunction

  function automatic int min_int(input int a, input int b);
    return a < b ? a : b;
  endfunction

  function automatic int max_int(input int a, input int b);
    return a > b ? a : b;
  endfunction

  // The active copy is loaded from the shadow copy at the context's reset
  function automatic void context_reset(input int ctx);
    most_read[ctx]   = shadow_read[ctx];
    most_write[ctx]  = shadow_write[ctx];
    least_read[ctx]  = shadow_read[ctx];
    least_write[ctx] = shadow_write[ctx];
    deadline[ctx]    = shadow_deadline[ctx];
    used[ctx]        = '0;
    streamed[ctx]    = 1'b0;
  endfunction

  function automatic void clear_state();
    for (int c = 0; c < NUM_CTX; c++) begin
      shadow_read[c] = 16;
      shadow_write[c] = 8;
      shadow_deadline[c] = 1'b0;
      context_reset(c);
      deadline[c] = 1'b0;
      open_count[c] = 0;
      watching[c] = 1'b0;
      abort_written[c] = 1'b0;
      stop_seen[c] = 1'b0;
      last_boost[c] = 0;
    end
    for (int i = 0; i < 64; i++) begin
      read_lens[i].delete();
      read_beats[i] = 0;
    end
    stop_r = '0;
  endfunction

  // A RESET or COMMIT loads the shadow copy, at once or by the commit's wait
  function automatic void load(input int ctx);
    most_read[ctx]  = max_int(most_read[ctx], shadow_read[ctx]);
    most_write[ctx] = max_int(most_write[ctx], shadow_write[ctx]);
    if (!shadow_deadline[ctx]) return;
    least_read[ctx]  = deadline[ctx] ? min_int(least_read[ctx], shadow_read[ctx]) : shadow_read[ctx];
    least_write[ctx] = deadline[ctx] ? min_int(least_write[ctx], shadow_write[ctx]) : shadow_write[ctx];
    deadline[ctx] = 1'b1;
  endfunction

  // Register writes that the bound depends on
  function automatic void apb_write(input int ctx, input logic [7:0] offset,
                                    input logic [31:0] data, input logic [3:0] strobe);
    case (offset)
      OFFSET_CLASS: if (strobe[0]) shadow_deadline[ctx] = data[0];
      OFFSET_QUOTA: begin
        if (strobe[0]) shadow_read[ctx] = min_int(int'(data[5:0]), READ_LIMIT);
        if (strobe[2]) shadow_write[ctx] = min_int(int'(data[20:16]), WRITE_LIMIT);
      end
      OFFSET_CONTROL: begin
        if (strobe[0] && data[1] && !watching[ctx] && !asw_tb_probe_pkg::cmd_stop[ctx]) begin
          abort_written[ctx] = 1'b1;
          start_cycle[ctx]   = cycle;
        end
        if (strobe[0] && (data[2] || data[3])) load(ctx);
      end
      default: ;
    endcase
  endfunction

  // Work ahead of the context's last beats is served at the least quota that a deadline context
  // has held, or at the global limits, so the blocking term is taken at that quota
  function automatic int served_quota(input int ctx);
    int quota = WRITE_LIMIT;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (c != ctx && deadline[c]) quota = min_int(quota, min_int(least_read[c], least_write[c]));
    end
    return quota;
  endfunction

  // Row of the blocking term at the served quota
  function automatic longint row_term(input int bursts, input int cycles, input int quota);
    return longint'(CHOICE + cycles) + longint'((bursts + quota - 1) / quota) * longint'(i_latency);
  endfunction

  function automatic longint stop_bound(input int ctx, input int quota, output string units);
    longint longest_row = CHOICE;
    longint row;
    int reads = most_read[ctx];
    int writes = most_write[ctx];
    units = "";
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (!used[ctx][u]) continue;
      row = row_term(ROW_BURSTS[u], ROW_CYCLES[u], quota);

      // Another context's work ahead in the warp unit's in-order queues
      if (u == 3) begin
`ifdef ASW_TB_MV
        row += row_term(STREAM_BURSTS, STREAM_CYCLES, quota);
`else
        row += row_term(ROW_BURSTS[u], ROW_CYCLES[u], quota);
`endif
      end
      if (row > longest_row) longest_row = row;
      units = {units, units == "" ? "" : " ", UNIT_NAMES[u]};
    end
    if (units == "") units = "none";

    // Transactions in flight at the stop, at the global limits if the context was boosted
    if (last_boost[ctx] != 0 && stop_cycle[ctx] <= last_boost[ctx] + longint'(i_latency) + BOOST_REACH) begin
      reads  = READ_LIMIT;
      writes = WRITE_LIMIT;
    end
    return STOP_RULE + longest_row + longint'(i_latency) + longint'(BEATS * (reads + writes));
  endfunction

  function automatic void begin_watch(input int ctx);
    int quota;
    string units;
    stop_cycle[ctx] = cycle;
    if (!abort_written[ctx]) start_cycle[ctx] = cycle;
    watching[ctx]  = 1'b1;
    stop_seen[ctx] = 1'b1;
    reason[ctx]    = abort_written[ctx] ? "ABORT" : "fault";
    quota = served_quota(ctx);
    if (streamed[ctx]) begin
      bound[ctx] = -1;
      unbounded++;
      $display("%s: cycle %0d: context %0d stopped by %s, no bound because a stopped stream strip waits for a grant",
               NAME, cycle, ctx, reason[ctx]);
      return;
    end
    if (quota == 0) begin
      bound[ctx] = -1;
      unbounded++;
      $display("%s: cycle %0d: context %0d stopped by %s, no bound because a deadline context held a quota of 0",
               NAME, cycle, ctx, reason[ctx]);
      return;
    end
    bound[ctx] = stop_bound(ctx, quota, units);
    $display("%s: cycle %0d: context %0d stopped by %s, units %s, bound %0d cycles (latency %0d, quota %0d)",
             NAME, cycle, ctx, reason[ctx], units, bound[ctx], i_latency, quota);
  endfunction

  function automatic void end_watch(input int ctx);
    longint taken = longint'(cycle - start_cycle[ctx]);
    watching[ctx] = 1'b0;
    abort_written[ctx] = 1'b0;
    stops++;
    $display("%s: cycle %0d: context %0d STOPPED %0d cycles after its %s", NAME, cycle, ctx, taken,
             reason[ctx]);
    if (bound[ctx] < 0) return;
    if (taken > longest) begin
      longest = taken;
      longest_bound = bound[ctx];
      longest_ctx = ctx;
    end
    if (!margin_seen || bound[ctx] - taken < least_margin) least_margin = bound[ctx] - taken;
    margin_seen = 1'b1;
  endfunction

  function automatic void count_burst(input bit is_write, input logic [5:0] id);
    int ctx = int'(id[5:3]);
    int unit = is_write ? asw_tb_probe_pkg::write_unit(int'(id[2:0])) : asw_tb_probe_pkg::read_unit(int'(id[2:0]));
    open_count[ctx]++;
    if (unit != NO_UNIT && !asw_tb_probe_pkg::cmd_stop[ctx]) used[ctx][unit] = 1'b1;
  endfunction

  function automatic void step();
    logic [7:0] stop_now = asw_tb_probe_pkg::cmd_stop;

    if (i_psel && i_penable && i_pready && !i_pslverr && i_pwrite && i_paddr >= 16'h0100 &&
        i_paddr < 16'h0900)
      apb_write(int'(i_paddr[11:8]) - 1, i_paddr[7:0], i_pwdata, i_pstrb);

    // Transactions at the AXI port
    if (i_rvalid && i_rready && read_lens[i_rid].size() > 0) begin
      if (read_beats[i_rid] == read_lens[i_rid][0]) begin
        void'(read_lens[i_rid].pop_front());
        read_beats[i_rid] = 0;
        open_count[i_rid[5:3]]--;
      end else begin
        read_beats[i_rid]++;
      end
    end
    if (i_bvalid && i_bready && open_count[i_bid[5:3]] > 0) open_count[i_bid[5:3]]--;
    if (i_arvalid && i_arready) begin
      count_burst(1'b0, i_arid);
      read_lens[i_arid].push_back(int'(i_arlen));
    end
    if (i_awvalid && i_awready) count_burst(1'b1, i_awid);

    for (int c = 0; c < NUM_CTX; c++) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (asw_tb_probe_pkg::offered[u][c] && !stop_now[c]) used[c][u] = 1'b1;
        if (asw_tb_probe_pkg::stream_job[c] && !stop_now[c]) streamed[c] = 1'b1;
        if (u < 4 && asw_tb_probe_pkg::boost_visible && asw_tb_probe_pkg::boost[u][c]) last_boost[c] = cycle;
      end

      if (stop_now[c] && !stop_r[c] && !watching[c]) begin_watch(c);
      if (!stop_now[c] && stop_r[c]) begin
        if (watching[c]) report($sformatf("context %0d: stop fell before STOPPED was seen", c));
        watching[c] = 1'b0;
        context_reset(c);
      end

      if (watching[c] && stop_now[c] && cycle >= stop_cycle[c] + STOP_RULE &&
          asw_tb_probe_pkg::ctx_idle[c] && !asw_tb_probe_pkg::cmd_unit_busy[c] && open_count[c] == 0) begin
        end_watch(c);
      end else if (watching[c] && bound[c] >= 0 && longint'(cycle - start_cycle[c]) > bound[c]) begin
        report($sformatf(
               "context %0d: not STOPPED %0d cycles after its %s, stop bound %0d (engine idle %b, units busy %b, %0d transactions open)",
               c, cycle - start_cycle[c], reason[c], bound[c], asw_tb_probe_pkg::ctx_idle[c],
               asw_tb_probe_pkg::cmd_unit_busy[c], open_count[c]));
        bound[c] = -1;
      end
    end
    stop_r = stop_now;
  endfunction

  final begin
    if (!asw_tb_probe_pkg::sched_visible || !asw_tb_probe_pkg::cmd_visible) begin
      $error("%s: the scheduler or command processor probe is not bound, so no stop was checked", NAME);
    end else if (stops + unbounded != 0) begin
      $display("PERF stop_cycles stops=%0d longest=%0d bound=%0d ctx=%0d least_margin=%0d unbounded=%0d",
               stops, longest, longest_bound, longest_ctx, least_margin, unbounded);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (watching[c]) $display("%s: context %0d still stopping at the end", NAME, c);
    end
  end

  initial begin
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

bind asw_tb asw_abort_check #(
    .NAME("abort_check")
) u_abort_check (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_psel   (psel),
    .i_penable(penable),
    .i_pwrite (pwrite),
    .i_paddr  (paddr),
    .i_pwdata (pwdata),
    .i_pstrb  (pstrb),
    .i_pready (pready),
    .i_pslverr(pslverr),
    .i_arvalid(arvalid),
    .i_arready(arready),
    .i_arid   (arid),
    .i_arlen  (arlen),
    .i_rvalid (rvalid),
    .i_rready (rready),
    .i_rid    (rid),
    .i_awvalid(awvalid),
    .i_awready(awready),
    .i_awid   (awid),
    .i_bvalid (bvalid),
    .i_bready (bready),
    .i_bid    (bid),
    .i_latency(mem.fixed_latency > 0 ? mem.fixed_latency : mem.latency_max)
);
