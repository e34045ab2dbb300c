// Descriptor reads of a paused context, at the command processor's read port and at AR
//
// A context is paused from the access phase of a write that clears its ENABLE or the global
// CONTROL.ENABLE until both are set again. The command processor must have no descriptor request
// accepted by the engine's port after that access phase, which a probe bound to asw_cmd shows.
// A read requested before it can still reach AR, as late as its context's limits hold it, but
// the fetch keeps at most one descriptor of a context in flight, so a second descriptor read of a
// paused context that becomes valid on AR fails as well.
module asw_pause_check #(
    parameter string NAME = "pause_check"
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
    // AXI read address
    input logic        i_arvalid,
    input logic        i_arready,
    input logic [ 5:0] i_arid
);

  localparam int NUM_CTX = 8;
  localparam int MAX_MESSAGES = 50;
  localparam logic [15:0] REG_CONTROL = 16'h0008;
  localparam logic [7:0] OFFSET_CONTROL = 8'h14;
  localparam int CONTROL_ENABLE = 0;
  localparam int CONTROL_RESET = 2;
  localparam logic [2:0] DESCRIPTOR_STREAM = 3'd0;
  localparam int READS_IN_FLIGHT = 1;

  int error_count = 0;
  int messages = 0;
  longint unsigned cycle = 0;

  // Enables as software wrote them, and the pause of each context
  bit global_enable;
  bit ctx_enable[NUM_CTX];
  bit paused[NUM_CTX];
  longint unsigned pause_cycle[NUM_CTX];
  int reads_seen[NUM_CTX];

  logic ar_valid_r;
  logic ar_ready_r;

  // Figures for the log
  int pauses = 0;
  int held_reads = 0;
  longint unsigned longest = 0;

  function automatic void report(input string message);
    error_count++;
    messages++;
    if (messages <= MAX_MESSAGES) $error("%s: cycle %0d: %s", NAME, cycle, message);
  endfunction

  function automatic void clear_state();
    global_enable = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_enable[c]  = 1'b0;
      paused[c]      = 1'b1;
      pause_cycle[c] = cycle;
      reads_seen[c]  = 0;
    end
    ar_valid_r = 1'b0;
    ar_ready_r = 1'b0;
  endfunction

  // A write that clears an enable pauses each context that was active from its access phase on
  function automatic void update_pauses();
    bit active;
    for (int c = 0; c < NUM_CTX; c++) begin
      active = global_enable && ctx_enable[c];
      if (!active && !paused[c]) begin
        paused[c] = 1'b1;
        pause_cycle[c] = cycle;
        reads_seen[c] = 0;
        pauses++;
      end
      if (active) paused[c] = 1'b0;
    end
  endfunction

  function automatic void apb_write();
    int ctx;
    if (i_paddr == REG_CONTROL && i_pstrb[0]) global_enable = i_pwdata[CONTROL_ENABLE];
    if (i_paddr >= 16'h0100 && i_paddr < 16'h0900 && i_paddr[7:0] == OFFSET_CONTROL && i_pstrb[0]) begin
      ctx = int'(i_paddr[11:8]) - 1;
      // RESET clears ENABLE whatever the write gives it
      ctx_enable[ctx] = i_pwdata[CONTROL_ENABLE] && !i_pwdata[CONTROL_RESET];
    end
    update_pauses();
  endfunction

  // A descriptor read that first becomes valid on AR after the pause began
  function automatic void read_seen(input int ctx);
    longint unsigned taken = cycle - pause_cycle[ctx];
    reads_seen[ctx]++;
    held_reads++;
    if (taken > longest) longest = taken;
    if (reads_seen[ctx] > READS_IN_FLIGHT)
      report($sformatf("descriptor read %0d of context %0d valid on AR %0d cycles after its pause",
                       reads_seen[ctx], ctx, taken));
  endfunction

  function automatic void step();
    // The port and AR are checked against the pauses of earlier access phases, because the write's
    // own access phase can still request a descriptor
    for (int c = 0; c < NUM_CTX; c++) begin
      if (paused[c] && asw_tb_probe_pkg::fetch_accept[c])
        report($sformatf("descriptor request of context %0d accepted %0d cycles after its pause", c,
                         cycle - pause_cycle[c]));
    end
    if (i_arvalid && (!ar_valid_r || ar_ready_r) && i_arid[2:0] == DESCRIPTOR_STREAM &&
        paused[i_arid[5:3]])
      read_seen(int'(i_arid[5:3]));
    ar_valid_r = i_arvalid;
    ar_ready_r = i_arready;

    if (i_psel && i_penable && i_pready && !i_pslverr && i_pwrite) apb_write();
  endfunction

  final begin
    if (!asw_tb_probe_pkg::cmd_visible)
      $error("%s: the command processor probe is not bound, so no descriptor request was checked", NAME);
    else if (pauses != 0)
      $display("PERF %s pauses=%0d held_reads=%0d longest=%0d", NAME, pauses, held_reads, longest);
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

bind asw_tb asw_pause_check #(
    .NAME("pause_check")
) u_pause_check (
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
    .i_arid   (arid)
);
