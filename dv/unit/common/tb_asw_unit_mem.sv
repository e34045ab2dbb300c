// Self-test of the shared unit memory model
module tb_asw_unit_mem;

  import asw_pkg::*;
  import asw_axi_pkg::*;

  // The requester and the checks update their queues in order inside edge blocks
  /* verilator lint_off BLKSEQ */

  localparam string NAME = "tb_asw_unit_mem";
  localparam int PORTS = 2;
  localparam int CHECKED_PORT = 0;
  localparam int PLAIN_PORT = 1;
  localparam longint WATCHDOG_CYCLES = 400_000;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Settings and ports
  int                     rd_latency_min;
  int                     rd_latency_max;
  int                     wr_latency_min;
  int                     wr_latency_max;
  int                     ready_percent;
  int                     max_reads;
  int                     max_writes;
  bit                     reorder;
  bit                     raw_hazard;
  logic     [  PORTS-1:0] rd_hold;
  logic                   wr_hold;
  logic     [NUM_CTX-1:0] stop;
  logic     [  PORTS-1:0] rd_req_valid;
  logic     [  PORTS-1:0] rd_req_ready;
  mem_req_t [  PORTS-1:0] rd_req;
  logic     [  PORTS-1:0] rd_cpl_valid;
  rd_cpl_t  [  PORTS-1:0] rd_cpl;
  logic                   wr_req_valid;
  logic                   wr_req_ready;
  mem_req_t               wr_req;
  logic                   wr_beat_valid;
  logic                   wr_beat_ready;
  wr_beat_t               wr_beat;
  logic                   wr_cpl_valid;
  wr_cpl_t                wr_cpl;

  // Memory image, and the messages the model reports
  logic     [        7:0] memory         [longint];
  string                  reported       [$];

  function automatic logic [7:0] byte_at(longint address);
    return memory.exists(address) ? memory[address] : 8'(address * 7 + 3);
  endfunction

  class selftest_store extends asw_unit_mem_pkg::asw_unit_mem_store;
    virtual function beat_t read_beat(int port, mem_req_t req, int beat);
      beat_t data;
      for (int b = 0; b < 32; b++) data[8*b+:8] = byte_at(longint'(req.addr) + 32 * beat + b);
      return data;
    endfunction

    virtual function void write_beat(mem_req_t req, int beat, wr_beat_t data, cpl_status_e status);
      if (status == CPL_DISCARD) return;
      for (int b = 0; b < 32; b++) begin
        if (data.strobe[b]) memory[longint'(req.addr)+32*beat+b] = data.data[8*b+:8];
      end
    endfunction

    virtual function void error(string message);
      reported.push_back(message);
    endfunction
  endclass

  asw_unit_mem #(
      .READ_PORTS (PORTS),
      .ORDER_CHECK(2'b01)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_stop          (stop),
      .i_rd_latency_min(rd_latency_min),
      .i_rd_latency_max(rd_latency_max),
      .i_wr_latency_min(wr_latency_min),
      .i_wr_latency_max(wr_latency_max),
      .i_ready_percent (ready_percent),
      .i_max_reads     (max_reads),
      .i_max_writes    (max_writes),
      .i_reorder       (reorder),
      .i_raw_hazard    (raw_hazard),
      .i_rd_hold       (rd_hold),
      .i_wr_hold       (wr_hold),
      .i_rd_req_valid  (rd_req_valid),
      .o_rd_req_ready  (rd_req_ready),
      .i_rd_req        (rd_req),
      .o_rd_cpl_valid  (rd_cpl_valid),
      .o_rd_cpl        (rd_cpl),
      .i_wr_req_valid  (wr_req_valid),
      .o_wr_req_ready  (wr_req_ready),
      .i_wr_req        (wr_req),
      .i_wr_beat_valid (wr_beat_valid),
      .o_wr_beat_ready (wr_beat_ready),
      .i_wr_beat       (wr_beat),
      .o_wr_cpl_valid  (wr_cpl_valid),
      .o_wr_cpl        (wr_cpl)
  );

  initial begin
    selftest_store store;
    store = new;
    u_mem.store = store;
  end

  // Requests in flight as the requester sees them, and the beats received
  typedef struct {
    mem_req_t req;
    longint   accepted;
    beat_t    data[$];
  } read_t;

  read_t   issued           [PORTS] [$];
  read_t   finished         [PORTS] [$];
  wr_cpl_t write_cpls       [    $];
  int      reorders;
  int      outstanding_peak;
  int      latency_low_seen;

  function automatic int issued_index(int port, rd_cpl_t beat);
    for (int k = 0; k < issued[port].size(); k++) begin
      if (issued[port][k].req.ctx == beat.ctx && issued[port][k].req.tag == beat.tag) return k;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      if (rd_req_ready != '0 || wr_req_ready || wr_beat_ready || rd_cpl_valid != '0 || wr_cpl_valid)
        if (cycle > 1) fail("valid or ready output high in reset");
    end else begin
      if (u_mem.reads[0].size() > outstanding_peak) outstanding_peak = u_mem.reads[0].size();
      for (int p = 0; p < PORTS; p++) begin
        if (rd_cpl_valid[p]) begin
          int k;
          k = issued_index(p, rd_cpl[p]);
          if (k < 0) begin
            fail($sformatf(
                 "port %0d completion of ctx %0d tag %0d never requested",
                 p,
                 rd_cpl[p].ctx,
                 rd_cpl[p].tag
                 ));
          end else begin
            if (issued[p][k].data.size() == 0 && cycle - issued[p][k].accepted < latency_low_seen)
              latency_low_seen = int'(cycle - issued[p][k].accepted);
            for (int j = 0; j < k; j++) begin
              if (issued[p][j].req.ctx == rd_cpl[p].ctx)
                fail($sformatf(
                     "port %0d ctx %0d tag %0d overtook tag %0d",
                     p,
                     rd_cpl[p].ctx,
                     rd_cpl[p].tag,
                     issued[p][j].req.tag
                     ));
            end
            if (k > 0) reorders++;
            issued[p][k].data.push_back(rd_cpl[p].data);
            if (rd_cpl[p].last) begin
              finished[p].push_back(issued[p][k]);
              issued[p].delete(k);
            end
          end
        end
      end
      if (wr_cpl_valid) write_cpls.push_back(wr_cpl);
    end
  end

  // Requester
  task automatic read(int port, int ctx, longint address, int len, int tag);
    rd_req_valid[port] = 1'b1;
    rd_req[port].ctx   = ctx_t'(ctx);
    rd_req[port].addr  = addr_t'(address);
    rd_req[port].len   = LEN_W'(len);
    rd_req[port].tag   = tag_t'(tag);
    do @(posedge clk); while (!rd_req_ready[port]);
    begin
      read_t entry;
      entry.req = rd_req[port];
      entry.accepted = cycle;
      issued[port].push_back(entry);
    end
    @(negedge clk);
    rd_req_valid[port] = 1'b0;
  endtask

  task automatic write(int ctx, longint address, int len, int tag, logic [7:0] fill);
    wr_req_valid = 1'b1;
    wr_req.ctx   = ctx_t'(ctx);
    wr_req.addr  = addr_t'(address);
    wr_req.len   = LEN_W'(len);
    wr_req.tag   = tag_t'(tag);
    do @(posedge clk); while (!wr_req_ready);
    @(negedge clk);
    wr_req_valid = 1'b0;
    for (int beat = 0; beat <= len; beat++) begin
      wr_beat_valid  = 1'b1;
      wr_beat.data   = {32{fill}};
      wr_beat.strobe = '1;
      wr_beat.last   = beat == len;
      do @(posedge clk); while (!wr_beat_ready);
      @(negedge clk);
    end
    wr_beat_valid = 1'b0;
  endtask

  task automatic wait_idle();
    longint limit;
    limit = cycle + 20_000;
    while ((!u_mem.idle() || issued[0].size() + issued[1].size() != 0) && cycle < limit)
      @(negedge clk);
    if (!u_mem.idle()) fail("model did not drain");

    // The last completions are still on the ports for a cycle
    repeat (2) @(negedge clk);
  endtask

  function automatic void check_data(read_t entry, string name);
    for (int beat = 0; beat < entry.data.size(); beat++) begin
      for (int b = 0; b < 32; b++) begin
        logic [7:0] expected;
        expected = byte_at(longint'(entry.req.addr) + 32 * beat + b);
        if (entry.data[beat][8*b+:8] !== expected) begin
          fail($sformatf(
               "%s: read %h beat %0d byte %0d is %h, expected %h",
               name,
               entry.req.addr,
               beat,
               b,
               entry.data[beat][8*b+:8],
               expected
               ));
          return;
        end
      end
    end
  endfunction

  function automatic void expect_reports(int count, string name);
    if (reported.size() != count) begin
      fail($sformatf("%s: %0d model reports, expected %0d", name, reported.size(), count));
      foreach (reported[k]) $display("  report: %s", reported[k]);
    end
    reported.delete();
  endfunction

  // Tests
  task automatic test_order();
    rd_latency_min = 5;
    rd_latency_max = 60;
    ready_percent = 50;
    reorders = 0;
    fork
      for (int n = 0; n < 40; n++)
      read(CHECKED_PORT, n % 4, 64'h1000 + 128 * n, n % 8 > 3 ? 3 : 0, n);
      for (int n = 0; n < 40; n++) read(PLAIN_PORT, n % 3, 64'h8000 + 256 * n, 7, n);
    join
    wait_idle();
    if (reorders != 0) fail("order: completions out of request order without reordering");
    for (int p = 0; p < PORTS; p++) begin
      if (finished[p].size() != 40)
        fail($sformatf("order: port %0d finished %0d reads", p, finished[p].size()));
      for (int k = 0; k < finished[p].size(); k++) begin
        if (finished[p][k].data.size() != int'(finished[p][k].req.len) + 1)
          fail($sformatf("order: port %0d read %0d had %0d beats", p, k, finished[p][k].data.size()
               ));
        check_data(finished[p][k], "order");
      end
      finished[p].delete();
    end
    if (latency_low_seen < rd_latency_min)
      fail($sformatf("order: a read completed after %0d cycles", latency_low_seen));
    expect_reports(0, "order");
  endtask

  task automatic test_reorder();
    reorder = 1'b1;
    rd_latency_min = 1;
    rd_latency_max = 120;
    ready_percent = 100;
    reorders = 0;
    for (int n = 0; n < 60; n++) read(PLAIN_PORT, n % 4, 64'h2_0000 + 64 * n, 1, n);
    wait_idle();
    if (reorders == 0) fail("reorder: no completion overtook another context");
    for (int k = 0; k < finished[PLAIN_PORT].size(); k++)
      check_data(finished[PLAIN_PORT][k], "reorder");
    finished[PLAIN_PORT].delete();
    reorder = 1'b0;
    expect_reports(0, "reorder");
  endtask

  task automatic test_limits();
    rd_latency_min = 80;
    rd_latency_max = 80;
    max_reads = 3;
    outstanding_peak = 0;
    for (int n = 0; n < 12; n++) read(CHECKED_PORT, 1, 64'h3_0000 + 32 * n, 0, n);
    wait_idle();
    if (outstanding_peak != 3)
      fail($sformatf("limits: %0d reads outstanding at the peak, limit 3", outstanding_peak));
    finished[CHECKED_PORT].delete();
    max_reads = 0;

    // A held port takes nothing
    rd_hold[PLAIN_PORT] = 1'b1;
    repeat (50) begin
      @(negedge clk);
      if (rd_req_ready[PLAIN_PORT]) fail("limits: ready on a held port");
    end
    rd_hold[PLAIN_PORT] = 1'b0;
    wr_hold = 1'b1;
    repeat (50) begin
      @(negedge clk);
      if (wr_req_ready) fail("limits: write ready while held");
    end
    wr_hold = 1'b0;
    expect_reports(0, "limits");
  endtask

  // Written data lands with the completion, and a read on the checked port that
  // overlaps the unacknowledged write is reported
  task automatic test_hazard();
    longint address;
    rd_latency_min = 4;
    rd_latency_max = 4;
    wr_latency_min = 300;
    wr_latency_max = 300;
    address = 64'h4_0000;
    raw_hazard = 1'b1;
    write(3, address, 1, 9, 8'h5A);
    read(PLAIN_PORT, 3, address + 32, 0, 1);
    while (issued[PLAIN_PORT].size() != 0) @(negedge clk);
    if (finished[PLAIN_PORT][0].data[0][7:0] !== 8'((address + 32) * 7 + 3))
      fail("hazard: a read ahead of the write completion saw the new data");
    expect_reports(0, "hazard unchecked port");
    read(CHECKED_PORT, 3, address, 1, 2);
    expect_reports(1, "hazard checked port");
    wait_idle();
    if (write_cpls.size() != 1 || write_cpls[0].status != CPL_OK || write_cpls[0].tag != 9)
      fail("hazard: write completion missing");
    read(PLAIN_PORT, 3, address, 1, 3);
    wait_idle();
    if (finished[PLAIN_PORT][$].data[1][7:0] !== 8'h5A)
      fail("hazard: the read after the write completion missed the new data");

    // Without the hazard mode the data lands with its beats
    raw_hazard = 1'b0;
    write(3, address + 64, 0, 10, 8'hC3);
    if (memory[address+64] !== 8'hC3) fail("hazard: data did not land with its beat");
    wait_idle();
    write_cpls.delete();
    finished[PLAIN_PORT].delete();
    finished[CHECKED_PORT].delete();
    expect_reports(0, "hazard");
  endtask

  task automatic test_stop_and_rules();
    rd_latency_min = 30;
    rd_latency_max = 30;
    wr_latency_min = 10;
    wr_latency_max = 10;
    stop[5] = 1'b1;
    read(PLAIN_PORT, 5, 64'h5_0000, 7, 1);
    write(5, 64'h5_0100, 0, 2, 8'h11);
    wait_idle();
    if (finished[PLAIN_PORT].size() != 1 || finished[PLAIN_PORT][0].data.size() != 1)
      fail("stop: a read of a stopped context did not end in one beat");
    if (write_cpls.size() != 1 || write_cpls[0].status != CPL_DISCARD)
      fail("stop: a write of a stopped context did not complete as a discard");
    if (memory.exists(64'h5_0100)) fail("stop: a discarded write landed");
    stop[5] = 1'b0;
    write_cpls.delete();
    finished[PLAIN_PORT].delete();
    expect_reports(0, "stop");

    read(PLAIN_PORT, 1, 64'h6_0010, 0, 1);
    expect_reports(1, "rules: unaligned read");
    read(PLAIN_PORT, 1, 64'h6_00E0, 1, 2);
    expect_reports(1, "rules: read across 256 bytes");
    wait_idle();
    finished[PLAIN_PORT].delete();
  endtask

  task automatic test_reset();
    rd_latency_min = 100;
    rd_latency_max = 100;
    for (int n = 0; n < 4; n++) read(CHECKED_PORT, 2, 64'h7_0000 + 32 * n, 0, n);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (!u_mem.idle()) fail("reset: requests kept through reset");
    issued[CHECKED_PORT].delete();
    rst_n = 1'b1;
    repeat (200) @(negedge clk);
    if (finished[CHECKED_PORT].size() != 0) fail("reset: completion of a request from before it");
    read(CHECKED_PORT, 2, 64'h7_0000, 0, 9);
    wait_idle();
    if (finished[CHECKED_PORT].size() != 1) fail("reset: no completion after it");
    expect_reports(0, "reset");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    rd_latency_min = 1;
    rd_latency_max = 1;
    wr_latency_min = 1;
    wr_latency_max = 1;
    ready_percent = 100;
    max_reads = 0;
    max_writes = 0;
    reorder = 1'b0;
    raw_hazard = 1'b0;
    rd_hold = '0;
    wr_hold = 1'b0;
    stop = '0;
    rd_req_valid = '0;
    rd_req = '0;
    wr_req_valid = 1'b0;
    wr_req = '0;
    wr_beat_valid = 1'b0;
    wr_beat = '0;
    reorders = 0;
    outstanding_peak = 0;
    latency_low_seen = 1 << 30;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_order();
    test_reorder();
    test_limits();
    test_hazard();
    test_stop_and_rules();
    test_reset();

    if (errors == 0) begin
      $display("TEST PASSED: %s", NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", NAME, errors);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
