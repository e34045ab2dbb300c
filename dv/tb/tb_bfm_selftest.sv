// Self-test of the memory model and the APB requester
module tb_bfm_selftest;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic [5:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
  } request_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strobe;
    logic         last;
  } beat_t;

  typedef struct packed {
    logic [5:0]        id;
    logic [1:0]        resp;
    logic [7:0][255:0] data;
    logic [3:0]        beats;
  } read_result_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // AXI manager side
  logic awvalid;
  logic awready;
  logic [5:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic wvalid;
  logic wready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [5:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [5:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic rvalid;
  logic rready;
  logic [5:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  asw_axi_mem #(
      .NAME("mem")
  ) mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(2'b01),
      .i_awcache(4'b0011),
      .i_awprot (3'b000),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(2'b01),
      .i_arcache(4'b0011),
      .i_arprot (3'b000),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  // Request queues and response logs
  request_t ar_queue[$];
  request_t aw_queue[$];
  beat_t w_queue[$];
  read_result_t read_log[$];
  logic [5:0] write_log_id[$];
  logic [1:0] write_log_resp[$];
  read_result_t partial[64];
  int interleaved_beats;
  int burst_gaps;
  int reordered_reads;
  int read_issue_order[$];
  int open_read_id;
  int reads_in_flight;
  int writes_in_flight;
  bit drop_awvalid;
  bit hold_rready;

  // The block holds RREADY and BREADY high outside reset
  assign rready = rst_n && !hold_rready;
  assign bready = rst_n;

  // Channel drivers and response monitors, one process so that the counters have one writer
  initial begin
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    awid <= '0;
    awaddr <= '0;
    awlen <= '0;
    awsize <= 3'd5;
    wdata <= '0;
    wstrb <= '0;
    wlast <= 1'b0;
    arid <= '0;
    araddr <= '0;
    arlen <= '0;
    arsize <= 3'd5;
    cycle = 0;
    interleaved_beats = 0;
    burst_gaps = 0;
    reordered_reads = 0;
    drop_awvalid = 1'b0;
    hold_rready = 1'b0;
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        manager_reset();
      end else begin
        monitor_responses();
        drive_requests();
      end
    end
  end

  task automatic manager_reset();
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    reads_in_flight = 0;
    writes_in_flight = 0;
    open_read_id = -1;
    foreach (partial[i]) partial[i] = '0;
  endtask

  task automatic drive_requests();
    if (arvalid && arready) reads_in_flight++;
    if (awvalid && awready) writes_in_flight++;
    if (!arvalid || arready) begin
      if (ar_queue.size() > 0 && reads_in_flight < 32) begin
        arvalid <= 1'b1;
        {arid, araddr, arlen, arsize} <= ar_queue.pop_front();
      end else begin
        arvalid <= 1'b0;
      end
    end
    if (drop_awvalid) begin
      awvalid <= 1'b0;
    end else if (!awvalid || awready) begin
      if (aw_queue.size() > 0 && writes_in_flight < 16) begin
        awvalid <= 1'b1;
        {awid, awaddr, awlen, awsize} <= aw_queue.pop_front();
      end else begin
        awvalid <= 1'b0;
      end
    end
    if (!wvalid || wready) begin
      if (w_queue.size() > 0) begin
        wvalid <= 1'b1;
        {wdata, wstrb, wlast} <= w_queue.pop_front();
      end else begin
        wvalid <= 1'b0;
      end
    end
  endtask

  task automatic monitor_responses();
    if (!rvalid && open_read_id >= 0) burst_gaps++;
    if (rvalid && rready) begin
      if (open_read_id >= 0 && open_read_id != int'(rid)) interleaved_beats++;
      partial[rid].id = rid;
      if (rresp != RESP_OKAY) partial[rid].resp = rresp;
      partial[rid].data[partial[rid].beats[2:0]] = rdata;
      partial[rid].beats++;
      open_read_id = rlast ? -1 : int'(rid);
      if (rlast) begin
        reads_in_flight--;
        if (read_issue_order.size() > 0 && read_issue_order[0] != int'(rid)) reordered_reads++;
        foreach (read_issue_order[i]) begin
          if (read_issue_order[i] == int'(rid)) begin
            read_issue_order.delete(i);
            break;
          end
        end
        read_log.push_back(partial[rid]);
        partial[rid] = '0;
      end
    end
    if (bvalid && bready) begin
      writes_in_flight--;
      write_log_id.push_back(bid);
      write_log_resp.push_back(bresp);
    end
  endtask

  // Manager tasks

  function automatic logic [31:0] pattern(input logic [39:0] addr, input logic [31:0] salt);
    return addr[31:0] ^ {24'h0, addr[39:32]} ^ salt ^ 32'h5a00_0000;
  endfunction

  task automatic read_burst(input logic [5:0] id, input logic [39:0] addr, input int len);
    if (len < 0 || len > 255) fail($sformatf("read_burst with len %0d", len));
    ar_queue.push_back({id, addr, 8'(len), 3'd5});
    read_issue_order.push_back(int'(id));
  endtask

  task automatic write_burst(input logic [5:0] id, input logic [39:0] addr, input int len,
                             input logic [31:0] salt, input int last_on = -1);
    beat_t beat;
    aw_queue.push_back({id, addr, 8'(len), 3'd5});
    for (int b = 0; b <= len; b++) begin
      for (int w = 0; w < 8; w++) beat.data[w*32+:32] = pattern(addr + 40'(b * 32 + w * 4), salt);
      beat.strobe = '1;
      beat.last   = (last_on >= 0) ? (b == last_on) : (b == len);
      w_queue.push_back(beat);
    end
  endtask

  task automatic wait_reads(input int count, input int max_cycles = 5000);
    longint unsigned start = cycle;
    while (read_log.size() < count && cycle - start < longint'(max_cycles)) @(posedge clk);
    if (read_log.size() < count)
      fail($sformatf("%0d of %0d reads returned", read_log.size(), count));
  endtask

  task automatic wait_writes(input int count, input int max_cycles = 5000);
    longint unsigned start = cycle;
    while (write_log_id.size() < count && cycle - start < longint'(max_cycles)) @(posedge clk);
    if (write_log_id.size() < count) begin
      fail($sformatf("%0d of %0d write responses returned", write_log_id.size(), count));
    end
  endtask

  task automatic clear_logs();
    read_log.delete();
    write_log_id.delete();
    write_log_resp.delete();
    read_issue_order.delete();
    interleaved_beats = 0;
    reordered_reads   = 0;
  endtask

  function automatic void fail(input string message);
    errors++;
    $error("selftest: %s", message);
  endfunction

  // A read result against the pattern written with salt
  function automatic void check_read(input read_result_t result, input logic [39:0] addr,
                                     input int len, input logic [31:0] salt,
                                     input logic [1:0] resp = RESP_OKAY);
    logic [31:0] word;
    if (result.resp != resp)
      fail($sformatf("read %h id %h: resp %0d, expected %0d", addr, result.id, result.resp, resp));
    if (int'(result.beats) != len + 1)
      fail($sformatf("read %h: %0d beats, expected %0d", addr, result.beats, len + 1));
    if (resp != RESP_OKAY) return;
    for (int b = 0; b <= len; b++) begin
      for (int w = 0; w < 8; w++) begin
        word = result.data[b][w*32+:32];
        if (word != pattern(addr + 40'(b * 32 + w * 4), salt)) begin
          fail($sformatf(
               "read %h beat %0d word %0d: %h, expected %h",
               addr,
               b,
               w,
               word,
               pattern(
                   addr + 40'(b * 32 + w * 4), salt
               )
               ));
          return;
        end
      end
    end
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_block(input int cycles);
    rst_n <= 1'b0;
    idle(cycles);
    rst_n <= 1'b1;
  endtask

  // Expected checker errors, provoked one at a time
  task automatic expect_checker(input string what, input int baseline);
    idle(20);
    if (mem.expected_error_count == baseline) fail({"checker did not fire: ", what});
  endtask

  // APB register stub
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [31:0] stub_control;
  logic [31:0] stub_enable;
  int stub_wait;
  int stub_waited;

  asw_apb_bfm #(
      .NAME("apb")
  ) apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] value = old;
    for (int i = 0; i < 4; i++) if (strobe[i]) value[i*8+:8] = data[i*8+:8];
    return value;
  endfunction

  assign pready = rst_n && stub_waited >= stub_wait;

  always_comb begin
    prdata  = '0;
    pslverr = 1'b0;
    case (paddr)
      16'h0000: begin
        prdata  = 32'h4153_0100;
        pslverr = pwrite;
      end
      16'h0008: prdata = stub_control;
      16'h0014: prdata = stub_enable;
      default:  pslverr = 1'b1;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stub_control <= '0;
      stub_enable  <= '0;
      stub_waited  <= 0;
    end else if (psel && penable && !pready) begin
      stub_waited <= stub_waited + 1;
    end else if (psel && penable && pready) begin
      stub_waited <= 0;
      if (pprot != 3'b000) fail("PPROT not zero");
      if (pwrite && !pslverr && paddr == 16'h0008)
        stub_control <= merge(stub_control, pwdata, pstrb);
      if (pwrite && !pslverr && paddr == 16'h0014) begin
        stub_enable <= merge(stub_enable, pwdata, pstrb) & 32'h3ff;
      end
    end
  end

  // Scenarios
  task automatic test_basic();
    $display("selftest: basic write and read back");
    mem.set_fixed_latency(5);
    write_burst(6'o01, 40'h00_0000_1000, 7, 32'h1111_0000);
    write_burst(6'o01, 40'h00_0000_1100, 0, 32'h1111_0000);
    wait_writes(2);
    foreach (write_log_resp[i]) if (write_log_resp[i] != RESP_OKAY) fail("write response not OKAY");
    read_burst(6'o01, 40'h00_0000_1000, 7);
    read_burst(6'o01, 40'h00_0000_1100, 0);
    wait_reads(2);
    check_read(read_log[0], 40'h00_0000_1000, 7, 32'h1111_0000);
    check_read(read_log[1], 40'h00_0000_1100, 0, 32'h1111_0000);
    if (mem.read_word(40'h00_0000_1004) != pattern(40'h00_0000_1004, 32'h1111_0000)) begin
      fail("backdoor read disagrees with the written burst");
    end
    mem.write_word(40'h00_0000_2008, 32'hcafe_f00d);
    read_burst(6'o02, 40'h00_0000_2000, 0);
    wait_reads(3);
    if (read_log[2].data[0][95:64] != 32'hcafe_f00d) fail("backdoor write not seen by a read");
    clear_logs();
  endtask

  task automatic test_latency();
    longint unsigned start;
    $display("selftest: fixed latency");
    mem.set_fixed_latency(40);
    start = cycle;
    read_burst(6'o01, 40'h00_0000_1000, 0);
    wait_reads(1);
    if (cycle - start < 40 || cycle - start > 46) begin
      fail($sformatf("fixed latency 40 took %0d cycles", cycle - start));
    end
    mem.set_fixed_latency(0);
    clear_logs();
  endtask

  task automatic test_reorder();
    logic [39:0] addr;
    int offset;
    int id_seen[int];
    $display("selftest: random latency, reorder and interleave across IDs");
    mem.set_latency(1, 60);
    mem.set_reorder(1'b1);
    mem.set_interleave(1'b1);
    for (int i = 0; i < 24; i++) begin
      write_burst(6'(i % 5), 40'h00_0001_0000 + 40'(i * 256), 7, 32'h2222_0000);
    end
    wait_writes(24);
    clear_logs();
    for (int i = 0; i < 48; i++) begin
      offset = (i % 24) * 256;
      addr   = 40'h00_0001_0000 + 40'(offset);
      read_burst(6'(8 + i % 6), addr, 7);
    end
    wait_reads(48, 20000);
    // Per ID, data comes back in request order
    for (int i = 0; i < read_log.size(); i++) begin
      int id = int'(read_log[i].id) - 8;
      int nth = id_seen.exists(id) ? id_seen[id] : 0;
      int index = id + 6 * nth;
      id_seen[id] = nth + 1;
      offset = (index % 24) * 256;
      check_read(read_log[i], 40'h00_0001_0000 + 40'(offset), 7, 32'h2222_0000);
    end
    if (reordered_reads == 0) fail("reorder on, but no read overtook another");
    if (interleaved_beats == 0) fail("interleave on, but no beats interleaved");
    $display("selftest: %0d reads overtaken, %0d beats interleaved", reordered_reads,
             interleaved_beats);
    clear_logs();
    mem.set_reorder(1'b0);
    mem.set_interleave(1'b0);
    for (int i = 0; i < 16; i++) read_burst(6'(i % 4), 40'h00_0001_0000 + 40'(i * 256), 3);
    wait_reads(16, 20000);
    if (reordered_reads != 0 || interleaved_beats != 0) fail("reorder off, but reads reordered");
    foreach (read_log[i])
      check_read(read_log[i], 40'h00_0001_0000 + 40'(i * 256), 3, 32'h2222_0000);
    clear_logs();
  endtask

  task automatic test_raw_hazard();
    int baseline;
    $display("selftest: read ahead of an unacknowledged write");
    mem.set_fixed_latency(60);
    mem.set_raw_hazard(1'b1);
    mem.add_order_region(40'h00_0002_0000, 40'h00_0002_00FF);
    mem.set_expect_errors(1'b1);
    baseline = mem.expected_error_count;
    write_burst(6'o03, 40'h00_0002_0000, 0, 32'h3333_0000);
    idle(10);
    read_burst(6'o04, 40'h00_0002_0000, 0);
    wait_reads(1);
    wait_writes(1);
    expect_checker("read overtaking a write in an order region", baseline);
    mem.set_expect_errors(1'b0);
    if (read_log[0].data[0][31:0] != 32'h0) fail("raw_hazard: read saw an unacknowledged write");
    read_burst(6'o04, 40'h00_0002_0000, 0);
    wait_reads(2);
    check_read(read_log[1], 40'h00_0002_0000, 0, 32'h3333_0000);
    clear_logs();
    mem.set_raw_hazard(1'b0);
    write_burst(6'o03, 40'h00_0002_0100, 0, 32'h3333_0000);
    idle(10);
    read_burst(6'o04, 40'h00_0002_0100, 0);
    wait_reads(1);
    check_read(read_log[0], 40'h00_0002_0100, 0, 32'h3333_0000);
    wait_writes(1);
    mem.set_fixed_latency(3);
    clear_logs();
  endtask

  task automatic test_error_region();
    $display("selftest: error regions");
    mem.add_error_region(40'h00_0003_0040, 40'h00_0003_0043, 1'b1, 1'b1);
    mem.write_word(40'h00_0003_0040, 32'h7777_7777);
    write_burst(6'o04, 40'h00_0003_0000, 7, 32'h4444_0000);
    read_burst(6'o05, 40'h00_0003_0000, 7);
    read_burst(6'o05, 40'h00_0003_0100, 0);
    wait_writes(1);
    wait_reads(2);
    if (write_log_resp[0] != RESP_SLVERR) fail("write into an error region not SLVERR");
    check_read(read_log[0], 40'h00_0003_0000, 7, 0, RESP_SLVERR);
    if (read_log[1].resp != RESP_OKAY) fail("read outside the error region not OKAY");
    if (mem.read_word(40'h00_0003_0040) != 32'h7777_7777) fail("SLVERR write changed memory");
    mem.clear_error_regions();
    clear_logs();
  endtask

  task automatic test_backpressure();
    longint unsigned start;
    longint unsigned quiet;
    $display("selftest: backpressure");
    mem.set_fixed_latency(2);
    start = cycle;
    for (int i = 0; i < 16; i++) read_burst(6'o11, 40'h00_0001_0000 + 40'(i * 256), 7);
    wait_reads(16);
    quiet = cycle - start;
    clear_logs();
    mem.set_backpressure(60);
    for (int i = 0; i < 16; i++)
      write_burst(6'o11, 40'h00_0004_0000 + 40'(i * 256), 7, 32'h5555_0000);
    start = cycle;
    for (int i = 0; i < 16; i++) read_burst(6'o12, 40'h00_0001_0000 + 40'(i * 256), 7);
    wait_reads(16, 20000);
    wait_writes(16, 20000);
    foreach (read_log[i])
      check_read(read_log[i], 40'h00_0001_0000 + 40'(i * 256), 7, 32'h2222_0000);
    $display("selftest: 16 reads took %0d cycles without and %0d with backpressure", quiet,
             cycle - start);
    mem.set_backpressure(0);
    clear_logs();
    for (int i = 0; i < 16; i++) read_burst(6'o12, 40'h00_0004_0000 + 40'(i * 256), 7);
    wait_reads(16);
    foreach (read_log[i])
      check_read(read_log[i], 40'h00_0004_0000 + 40'(i * 256), 7, 32'h5555_0000);
    clear_logs();
  endtask

  task automatic test_rvalid_gaps();
    $display("selftest: rvalid gaps");
    mem.set_fixed_latency(2);
    burst_gaps = 0;
    for (int i = 0; i < 16; i++) read_burst(6'o13, 40'h00_0001_0000 + 40'(i * 256), 7);
    wait_reads(16);
    if (burst_gaps != 0) fail($sformatf("%0d gaps inside bursts without rvalid_gaps", burst_gaps));
    clear_logs();
    mem.set_rvalid_gaps(30);
    burst_gaps = 0;
    for (int i = 0; i < 16; i++) read_burst(6'o13, 40'h00_0001_0000 + 40'(i * 256), 7);
    wait_reads(16);
    foreach (read_log[i])
      check_read(read_log[i], 40'h00_0001_0000 + 40'(i * 256), 7, 32'h2222_0000);
    $display("selftest: %0d gaps inside 16 bursts at 30%% rvalid gaps", burst_gaps);
    if (burst_gaps == 0) fail("no gap inside a burst at 30% rvalid gaps");
    mem.set_rvalid_gaps(0);
    clear_logs();
  endtask

  task automatic test_reset();
    $display("selftest: reset with transactions outstanding");
    mem.set_fixed_latency(100);
    for (int i = 0; i < 8; i++) read_burst(6'o13, 40'h00_0001_0000 + 40'(i * 256), 7);
    write_burst(6'o13, 40'h00_0005_0000, 0, 32'h6666_0000);
    idle(30);
    if (mem.outstanding_reads() == 0) fail("no reads outstanding before reset");
    reset_block(4);
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    @(posedge clk);
    if (mem.outstanding_reads() != 0 || mem.outstanding_writes() != 0)
      fail("reset left transactions");
    idle(150);
    if (read_log.size() != 0 || write_log_id.size() != 0) fail("responses after reset");
    if (mem.read_word(40'h00_0001_0004) != pattern(40'h00_0001_0004, 32'h2222_0000)) begin
      fail("reset lost memory contents");
    end
    mem.set_fixed_latency(3);
    clear_logs();
  endtask

  task automatic test_checkers();
    int baseline;
    $display("selftest: checkers (the errors below are provoked)");
    mem.set_expect_errors(1'b1);
    mem.set_window_check(1'b1);
    mem.set_window(1, 0, 40'h00_0006_0000, 40'h00_0006_0fff, 1'b1, 1'b0);
    mem.set_window(1, 1, 40'h00_0007_0000, 40'h00_0007_00ff, 1'b1, 1'b1);

    baseline = mem.expected_error_count;
    read_burst(6'o10, 40'h00_0006_0100, 7);
    write_burst(6'o10, 40'h00_0007_0000, 7, 0);
    wait_reads(1);
    wait_writes(1);
    if (mem.expected_error_count != baseline) fail("in-window accesses flagged");
    clear_logs();

    baseline = mem.expected_error_count;
    write_burst(6'o10, 40'h00_0006_0100, 0, 0);
    expect_checker("write to a read-only window", baseline);
    baseline = mem.expected_error_count;
    read_burst(6'o10, 40'h00_0006_1000, 0);
    expect_checker("read past the window limit", baseline);
    baseline = mem.expected_error_count;
    read_burst(6'o20, 40'h00_0006_0000, 0);
    expect_checker("read by a context without windows", baseline);
    baseline = mem.expected_error_count;
    read_burst(6'o10, 40'h00_0007_00e0, 1);
    expect_checker("burst crossing 256 bytes", baseline);
    baseline = mem.expected_error_count;
    read_burst(6'o10, 40'h00_0007_0010, 0);
    expect_checker("unaligned burst", baseline);
    baseline = mem.expected_error_count;
    ar_queue.push_back({6'o10, 40'h00_0007_0000, 8'd8, 3'd5});
    expect_checker("len above 7", baseline);
    baseline = mem.expected_error_count;
    ar_queue.push_back({6'o10, 40'h00_0007_0000, 8'd0, 3'd4});
    expect_checker("size other than 5", baseline);
    baseline = mem.expected_error_count;
    write_burst(6'o16, 40'h00_0007_0000, 0, 0);
    expect_checker("write stream outside the map", baseline);
    baseline = mem.expected_error_count;
    write_burst(6'o10, 40'h00_0007_0000, 3, 0, 1);
    expect_checker("early WLAST", baseline);
    idle(50);
    clear_logs();

    // Quota of context 1: two reads
    mem.set_fixed_latency(50);
    mem.set_quota(1, 2, 1);
    baseline = mem.expected_error_count;
    for (int i = 0; i < 2; i++) read_burst(6'o11, 40'h00_0006_0000, 0);
    idle(20);
    if (mem.expected_error_count != baseline) fail("reads within quota flagged");
    read_burst(6'o11, 40'h00_0006_0000, 0);
    expect_checker("read quota", baseline);
    baseline = mem.expected_error_count;
    write_burst(6'o11, 40'h00_0007_0000, 0, 0);
    write_burst(6'o11, 40'h00_0007_0020, 0, 0);
    expect_checker("write quota", baseline);
    wait_reads(3);
    wait_writes(2);
    mem.set_quota(1, 32, 16);
    clear_logs();

    // AWVALID dropped baseline AWREADY
    mem.set_backpressure(100);
    baseline = mem.expected_error_count;
    write_burst(6'o11, 40'h00_0007_0000, 0, 0);
    idle(3);
    drop_awvalid = 1'b1;
    expect_checker("AWVALID dropped", baseline);
    drop_awvalid = 1'b0;
    mem.set_backpressure(0);
    aw_queue.delete();
    w_queue.delete();
    reset_block(2);

    // RREADY low
    mem.set_fixed_latency(3);
    baseline = mem.expected_error_count;
    hold_rready = 1'b1;
    idle(3);
    hold_rready = 1'b0;
    expect_checker("RREADY low", baseline);

    mem.set_expect_errors(1'b0);
    mem.clear_windows();
    mem.set_window_check(1'b0);
    clear_logs();
  endtask

  task automatic test_files();
    int fd;
    int mismatches;
    string dir = "build";
    void'($value$plusargs("workdir=%s", dir));
    $display("selftest: memory.txt and expect.txt");
    fd = $fopen({dir, "/selftest_memory.txt"}, "w");
    $fwrite(fd, "# initial memory\n\n00000100 deadbeef\n00000104 01234567  # trailing comment\n");
    $fclose(fd);
    fd = $fopen({dir, "/selftest_expect.txt"}, "w");
    $fwrite(fd, "00000100 deadbeef\n00000104 ffff4567 0000ffff\n00000108 00000000\n");
    $fclose(fd);
    mem.load_memory({dir, "/selftest_memory.txt"}, mismatches);
    if (mismatches != 0) fail("memory.txt did not load");
    mem.compare_expect({dir, "/selftest_expect.txt"}, mismatches);
    if (mismatches != 0) fail("expect.txt did not match");
    fd = $fopen({dir, "/selftest_expect_bad.txt"}, "w");
    $fwrite(fd, "00000100 deadbeee\n");
    $fclose(fd);
    mem.set_expect_errors(1'b1);
    mem.compare_expect({dir, "/selftest_expect_bad.txt"}, mismatches);
    mem.set_expect_errors(1'b0);
    if (mismatches != 1) fail("a wrong expect.txt word was not found");
  endtask

  task automatic test_apb();
    logic [31:0] data;
    $display("selftest: APB requester");
    apb.read_check(16'h0000, 32'h4153_0100);
    apb.write(16'h0008, 32'h1234_5678);
    apb.read_check(16'h0008, 32'h1234_5678);
    apb.write_strb(16'h0008, 32'haabb_ccdd, 4'b0101);
    apb.read_check(16'h0008, 32'h12bb_56dd);
    apb.write(16'h0000, 32'h0, 1'b1);
    apb.read(16'h0900, data, 1'b1);
    apb.write(16'h0014, 32'hffff_ffff);
    apb.read_check(16'h0014, 32'h0000_03ff);
    apb.set_expect_errors(1'b1);
    stub_wait = 2;
    apb.read(16'h0008, data);
    stub_wait = 0;
    if (data != 32'h12bb_56dd) fail("read with wait states returned the wrong data");
    apb.read(16'h0900, data);
    apb.set_expect_errors(1'b0);
    if (apb.expected_error_count != 2) begin
      fail($sformatf("APB checker fired %0d times, expected 2", apb.expected_error_count));
    end
  endtask

  initial begin
    automatic int unsigned seed = 1;
    errors = 0;
    stub_wait = 0;
    rst_n <= 1'b0;
    void'($value$plusargs("seed=%d", seed));
    mem.set_seed(seed);
    mem.set_window_check(1'b0);
    mem.set_latency(3, 3);
    reset_block(5);

    // First access in the first cycle after reset
    test_apb();
    test_basic();
    test_latency();
    test_reorder();
    test_raw_hazard();
    test_error_region();
    test_backpressure();
    test_rvalid_gaps();
    test_reset();
    test_checkers();
    test_files();
    idle(20);

    errors += mem.error_count + apb.error_count;
    if (errors == 0) $display("TEST PASSED: bfm_selftest");
    else $display("TEST FAILED: bfm_selftest (%0d errors)", errors);
    if (errors != 0) $fatal(1, "bfm_selftest failed");
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "bfm_selftest: time limit");
  end

endmodule
