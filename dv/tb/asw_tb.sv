// Top-level testbench: runs one case directory given by +case=DIR
//
// The case format is shared with the case generator and described in the test plan. Build with
// +define+ASW_TB_MV for the stream variant. Every testbench checker counts into the final line.
module asw_tb;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 8;
  localparam int NUM_CTX = 8;
  localparam int MAX_STRIP_CHECKS = 8;
  localparam int MAX_REPORTS = 20;
  localparam int MAX_MESSAGES = 200;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam int IRQ_BITS = 10;
`ifdef ASW_TB_MV
  localparam string VARIANT = "mv";
`else
  localparam string VARIANT = "flow";
`endif

  // Clock, reset and time base
  logic clk;
  logic rst_n;
  logic [63:0] time_base;
  logic [63:0] time_start;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // APB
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

  // AXI
  logic awvalid;
  logic awready;
  logic [5:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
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
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [5:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic irq;

  // Stream, driven low in the flow variant
  logic tvalid;
  logic tready;
  logic [127:0] tdata;
  logic tuser;
  logic tlast;
  logic [1:0] tdest;
  logic grant_valid;
  logic grant_ready;
  logic [1:0] grant_channel;
  logic hdr_valid;
  logic hdr_ready;
  logic [1:0] hdr_channel;
  logic [15:0] hdr_strip;
  logic [4:0] hdr_lines;
  logic [11:0] hdr_width;
  logic hdr_error;

  // Design under test
`ifdef ASW_TB_MV
  asw_mv_top dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .i_bvalid       (bvalid),
      .o_bready       (bready),
      .i_bid          (bid),
      .i_bresp        (bresp),
      .o_arvalid      (arvalid),
      .i_arready      (arready),
      .o_arid         (arid),
      .o_araddr       (araddr),
      .o_arlen        (arlen),
      .o_arsize       (arsize),
      .o_arburst      (arburst),
      .o_arcache      (arcache),
      .o_arprot       (arprot),
      .i_rvalid       (rvalid),
      .o_rready       (rready),
      .i_rid          (rid),
      .i_rdata        (rdata),
      .i_rresp        (rresp),
      .i_rlast        (rlast),
      .i_time         (time_base),
      .o_irq          (irq),
      .o_tvalid       (tvalid),
      .i_tready       (tready),
      .o_tdata        (tdata),
      .o_tuser        (tuser),
      .o_tlast        (tlast),
      .o_tdest        (tdest),
      .i_grant_valid  (grant_valid),
      .o_grant_ready  (grant_ready),
      .i_grant_channel(grant_channel),
      .o_hdr_valid    (hdr_valid),
      .i_hdr_ready    (hdr_ready),
      .o_hdr_channel  (hdr_channel),
      .o_hdr_strip    (hdr_strip),
      .o_hdr_lines    (hdr_lines),
      .o_hdr_width    (hdr_width),
      .o_hdr_error    (hdr_error)
  );

  asw_stream_sink #(
      .NAME("stream_sink")
  ) sink (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_tvalid       (tvalid),
      .o_tready       (tready),
      .i_tdata        (tdata),
      .i_tuser        (tuser),
      .i_tlast        (tlast),
      .i_tdest        (tdest),
      .o_grant_valid  (grant_valid),
      .i_grant_ready  (grant_ready),
      .o_grant_channel(grant_channel),
      .i_hdr_valid    (hdr_valid),
      .o_hdr_ready    (hdr_ready),
      .i_hdr_channel  (hdr_channel),
      .i_hdr_strip    (hdr_strip),
      .i_hdr_lines    (hdr_lines),
      .i_hdr_width    (hdr_width),
      .i_hdr_error    (hdr_error)
  );
`else
  asw_flow_top dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .o_prdata (prdata),
      .o_pready (pready),
      .o_pslverr(pslverr),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awid   (awid),
      .o_awaddr (awaddr),
      .o_awlen  (awlen),
      .o_awsize (awsize),
      .o_awburst(awburst),
      .o_awcache(awcache),
      .o_awprot (awprot),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .o_wlast  (wlast),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bid    (bid),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_arid   (arid),
      .o_araddr (araddr),
      .o_arlen  (arlen),
      .o_arsize (arsize),
      .o_arburst(arburst),
      .o_arcache(arcache),
      .o_arprot (arprot),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast),
      .i_time   (time_base),
      .o_irq    (irq)
  );

  assign tvalid = 1'b0;
  assign tready = 1'b0;
  assign tdata = '0;
  assign tuser = 1'b0;
  assign tlast = 1'b0;
  assign tdest = '0;
  assign grant_valid = 1'b0;
  assign grant_ready = 1'b0;
  assign grant_channel = '0;
  assign hdr_valid = 1'b0;
  assign hdr_ready = 1'b0;
  assign hdr_channel = '0;
  assign hdr_strip = '0;
  assign hdr_lines = '0;
  assign hdr_width = '0;
  assign hdr_error = 1'b0;
`endif

  // Bus-functional models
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

  asw_axi_mem #(
      .NUM_WRITE_STREAMS(asw_tb_probe_pkg::WRITE_STREAMS),
      .NAME             ("axi_mem")
  ) mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awcache(awcache),
      .i_awprot (awprot),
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
      .i_arburst(arburst),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  asw_stop_check #(
      .NAME("stop_check")
  ) stop (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr),
      .i_arvalid(arvalid),
      .i_arready(arready),
      .i_arid   (arid),
      .i_awvalid(awvalid),
      .i_awready(awready),
      .i_awid   (awid)
  );

  asw_quota_check #(
      .NAME("quota_check")
  ) quota (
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
      .i_awlen  (awlen),
      .i_bvalid (bvalid),
      .i_bready (bready),
      .i_bid    (bid)
  );

  // Test state
  string case_dir;
  string case_name;
  int errors;
  int assertion_errors;
  longint unsigned max_cycles;
  bit finished;
  string current_command;
  longint unsigned perf_start_cycle;
  logic [31:0] irq_enable_shadow;

  // Messages stop after MAX_MESSAGES so that a flood cannot hide the final line
  bit messages_capped = 1'b0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_MESSAGES) $error("asw_tb: cycle %0d: %s", cycle, message);
    if (errors >= MAX_MESSAGES && !messages_capped) begin
      messages_capped = 1'b1;
      $display("asw_tb: further errors are counted but not shown");
    end
  endfunction

  // A missed bandwidth figure is counted and printed without $error, because Verilator ends the
  // run at the first $error and the checks after the window would then never run.
  int measure_misses;

  function automatic void measure_miss(input string message);
    measure_misses++;
    $display("asw_tb: cycle %0d: MEASUREMENT MISSED: %s", cycle, message);
  endfunction

  function automatic int total_errors();
    int count = errors + measure_misses + assertion_errors + mem.error_count + apb.error_count +
        quota.error_count + stop.error_count;
`ifdef ASW_TB_MV
    count += sink.error_count;
`endif
    return count;
  endfunction

  // The one final line, then $fatal on failure
  task automatic finish_test();
    int count;
    if (finished) return;
    finished = 1'b1;
    count = total_errors();
    if (count == 0) begin
      $display("TEST PASSED: %s", case_name);
      $finish;
    end else begin
      if (measure_misses != 0)
        $display("asw_tb: %0d measurements missed, %0d other errors", measure_misses,
                 count - measure_misses);
      $display("TEST FAILED: %s (%0d errors)", case_name, count);
      $fatal(1, "case %s failed", case_name);
    end
  endtask

  // Cycle counter, time base and watchdog
  initial begin
    cycle = 0;
    time_base <= '0;
    forever begin
      @(posedge clk);
      cycle++;
      time_base <= time_start + 64'(cycle);
      if (max_cycles != 0 && cycle >= max_cycles && !finished) begin
        fail($sformatf("cycle watchdog: %0d cycles reached during '%s'", max_cycles, current_command
             ));
        finish_test();
      end
    end
  end

  // Text helpers

  // Drops the comment and the line end
  function automatic string strip_comment(input string line);
    int last = line.len() - 1;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") begin
        last = i - 1;
        break;
      end
    end
    while (last >= 0 && (line[last] == "\n" || line[last] == 8'd13)) last--;
    return line.substr(0, last);
  endfunction

  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'd13;
  endfunction

  function automatic int count_fields(input string line);
    int count = 0;
    bit in_field = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (is_space(line[i])) begin
        in_field = 1'b0;
      end else if (!in_field) begin
        in_field = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  // Text after the first field, for mem_mode
  function automatic string after_first_field(input string line);
    int i = 0;
    while (i < line.len() && is_space(line[i])) i++;
    while (i < line.len() && !is_space(line[i])) i++;
    return line.substr(i, line.len() - 1);
  endfunction

  function automatic string base_name(input string path);
    int last = path.len() - 1;
    while (last > 0 && path[last] == "/") last--;
    for (int i = last; i >= 0; i--) begin
      if (path[i] == "/") return path.substr(i + 1, last);
    end
    return path.substr(0, last);
  endfunction

  // Strip checker: each byte of each output row exactly once a frame, strips in order
  /* verilator lint_off UNUSEDSIGNAL */
  // Check indices are ints below MAX_STRIP_CHECKS, so their upper bits are never read
  int num_strip_checks;
  int strip_ctx[MAX_STRIP_CHECKS];
  logic [39:0] strip_base[MAX_STRIP_CHECKS];
  longint unsigned strip_pitch[MAX_STRIP_CHECKS];
  int strip_width[MAX_STRIP_CHECKS];
  int strip_height[MAX_STRIP_CHECKS];
  int strip_rows[MAX_STRIP_CHECKS];
  byte unsigned strip_written[MAX_STRIP_CHECKS][];
  longint unsigned strip_frame_bytes[MAX_STRIP_CHECKS];
  int strip_frames_checked[MAX_STRIP_CHECKS];
  int strip_acked[MAX_STRIP_CHECKS];
  int strip_reports[MAX_STRIP_CHECKS];

  task automatic add_strip_check(input int ctx, input logic [39:0] base,
                                 input longint unsigned pitch, input int width, input int height,
                                 input int rows);
    int index = num_strip_checks;
    if (index == MAX_STRIP_CHECKS || ctx < 0 || ctx >= NUM_CTX || width <= 0 || height <= 0 ||
        rows <= 0 || pitch < longint'(width) * 4) begin
      fail($sformatf("strip_check for context %0d cannot be set up", ctx));
      return;
    end
    strip_ctx[index] = ctx;
    strip_base[index] = base;
    strip_pitch[index] = pitch;
    strip_width[index] = width;
    strip_height[index] = height;
    strip_rows[index] = rows;
    strip_written[index] = new[width * 4 * height];
    strip_frame_bytes[index] = 0;
    strip_frames_checked[index] = 0;
    strip_acked[index] = -1;
    strip_reports[index] = 0;
    num_strip_checks++;
  endtask

  function automatic void strip_error(input int index, input string message);
    strip_reports[index]++;
    if (strip_reports[index] <= MAX_REPORTS) begin
      fail($sformatf("strip_check context %0d: %s", strip_ctx[index], message));
    end else begin
      errors++;
    end
  endfunction

  // Row of an address on a checked surface, or -1
  function automatic int surface_row(input int index, input logic [39:0] addr);
    logic [39:0] delta = addr - strip_base[index];
    longint unsigned offset = longint'(delta);
    if (addr < strip_base[index]) return -1;
    if (offset / strip_pitch[index] >= longint'(strip_height[index])) return -1;
    return int'(offset / strip_pitch[index]);
  endfunction

  function automatic void check_frame_complete(input int index);
    int missing = 0;
    int doubled = 0;
    int first = -1;
    for (int i = 0; i < strip_written[index].size(); i++) begin
      if (strip_written[index][i] == 0) begin
        missing++;
        if (first < 0) first = i;
      end
      if (strip_written[index][i] > 1) doubled++;
    end
    if (missing != 0) begin
      strip_error(index, $sformatf(
                  "frame %0d: %0d bytes never written, first at row %0d byte %0d",
                  strip_frames_checked[index],
                  missing,
                  first / (strip_width[index] * 4),
                  first % (strip_width[index] * 4)
                  ));
    end
    if (doubled != 0) begin
      strip_error(
          index, $sformatf(
          "frame %0d: %0d bytes written more than once", strip_frames_checked[index], doubled));
    end
    strip_frames_checked[index]++;
  endfunction

  function automatic void clear_frame(input int index);
    for (int i = 0; i < strip_written[index].size(); i++) strip_written[index][i] = 0;
    strip_frame_bytes[index] = 0;
    strip_acked[index] = -1;
  endfunction

  task automatic start_frame(input int ctx);
    for (int i = 0; i < num_strip_checks; i++) begin
      if (strip_ctx[i] != ctx) continue;
      // The program names the frame as done, so an empty frame is an error too
      check_frame_complete(i);
      clear_frame(i);
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // Write monitor: pairs AW with W beats in order, and B with AW per ID
  typedef struct packed {
    logic [5:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
  } aw_record_t;

  typedef struct packed {logic [31:0] strobe;} w_record_t;

  aw_record_t monitor_aw[$];
  w_record_t monitor_w[$];
  int monitor_beat;
  int monitor_b_check[64][$];
  int monitor_b_strip[64][$];

  function automatic void monitor_reset();
    monitor_aw.delete();
    monitor_w.delete();
    monitor_beat = 0;
    foreach (monitor_b_check[i]) begin
      monitor_b_check[i].delete();
      monitor_b_strip[i].delete();
    end
  endfunction

  function automatic void monitor_address();
    int check = -1;
    int strip = -1;
    int row;
    for (int i = 0; i < num_strip_checks; i++) begin
      if (strip_ctx[i] != int'(awid[5:3])) continue;
      row = surface_row(i, awaddr);
      if (row < 0) continue;
      check = i;
      strip = row / strip_rows[i];
      if (strip < strip_acked[i]) begin
        strip_error(i, $sformatf(
                    "write to strip %0d at %h after a write to strip %0d was acknowledged",
                    strip,
                    awaddr,
                    strip_acked[i]
                    ));
      end
    end
    monitor_b_check[awid].push_back(check);
    monitor_b_strip[awid].push_back(strip);
    monitor_aw.push_back({awid, awaddr, awlen});
  endfunction

  function automatic void monitor_bytes(input logic [2:0] ctx, input logic [39:0] addr,
                                        input logic [31:0] strobe);
    logic [39:0] delta;
    longint unsigned offset;
    int row;
    int column;
    int index;
    for (int i = 0; i < num_strip_checks; i++) begin
      if (strip_ctx[i] != int'(ctx)) continue;
      for (int b = 0; b < 32; b++) begin
        if (!strobe[b]) continue;
        row = surface_row(i, addr + 40'(b));
        if (row < 0) continue;
        delta  = addr + 40'(b) - strip_base[i];
        offset = longint'(delta);
        column = int'(offset % strip_pitch[i]);
        if (column >= strip_width[i] * 4) continue;
        index = row * strip_width[i] * 4 + column;
        if (strip_written[i][index] == 1) begin
          strip_error(
              i, $sformatf(
              "row %0d byte %0d written twice in frame %0d", row, column, strip_frames_checked[i]));
        end
        if (strip_written[i][index] != 255) strip_written[i][index]++;
        strip_frame_bytes[i]++;
      end
    end
  endfunction

  function automatic void monitor_data();
    w_record_t w;
    while (monitor_aw.size() > 0 && monitor_w.size() > 0) begin
      w = monitor_w.pop_front();
      monitor_bytes(monitor_aw[0].id[5:3], monitor_aw[0].addr + 40'(monitor_beat * 32), w.strobe);
      if (monitor_beat >= int'(monitor_aw[0].len)) begin
        void'(monitor_aw.pop_front());
        monitor_beat = 0;
      end else begin
        monitor_beat++;
      end
    end
  endfunction

  int strays_expected = 0;

  function automatic void monitor_response();
    int check;
    int strip;
    if (monitor_b_check[bid].size() == 0 && strays_expected > 0) begin
      strays_expected--;
      return;
    end
    if (monitor_b_check[bid].size() == 0) begin
      fail($sformatf("B response for ID %h with no write outstanding", bid));
      return;
    end
    check = monitor_b_check[bid].pop_front();
    strip = monitor_b_strip[bid].pop_front();
    if (check >= 0 && strip > strip_acked[check]) strip_acked[check] = strip;
  endfunction

  // First address handshake of each ID since latency_start, 0 while none
  longint unsigned first_read[64];
  longint unsigned first_write[64];
  longint unsigned latency_start_cycle;

  // Bytes requested per context since bytes_start, counted at the address handshakes
  longint unsigned ctx_bytes[NUM_CTX];

  function automatic void count_bytes(input logic [2:0] ctx, input logic [7:0] len);
    ctx_bytes[ctx] += longint'(len) * 32 + 32;
  endfunction

  // Token-bucket bound on the bursts of chosen streams of one context, from rate_start. The bytes
  // of any run of cycles must stay within depth + cycles * rate / 256 + 4096, so we keep
  // G = 256 * bytes - rate * cycles and compare it with its lowest earlier value.
  localparam longint RATE_SLACK_BYTES = 4096;
  bit rate_active;
  int rate_ctx;
  logic [7:0] rate_read_streams;
  logic [7:0] rate_write_streams;
  longint rate_per_cycle;
  longint rate_depth;
  longint rate_bytes;
  longint rate_cycles;
  longint rate_level;
  longint rate_lowest;
  longint rate_worst;

  function automatic void rate_reset(input int ctx, input logic [7:0] read_streams,
                                     input logic [7:0] write_streams, input longint rate,
                                     input longint depth);
    rate_active = 1'b1;
    rate_ctx = ctx;
    rate_read_streams = read_streams;
    rate_write_streams = write_streams;
    rate_per_cycle = rate;
    rate_depth = depth;
    rate_bytes = 0;
    rate_cycles = 0;
    rate_level = 0;
    rate_lowest = 0;
    rate_worst = longint'(-1) <<< 62;
  endfunction

  function automatic void rate_monitor();
    longint moved = 0;
    if (!rate_active) return;
    if (arvalid && arready && int'(arid[5:3]) == rate_ctx && rate_read_streams[arid[2:0]])
      moved += longint'(arlen) * 32 + 32;
    if (awvalid && awready && int'(awid[5:3]) == rate_ctx && rate_write_streams[awid[2:0]])
      moved += longint'(awlen) * 32 + 32;
    rate_bytes += moved;
    rate_cycles++;
    rate_level += 256 * moved - rate_per_cycle;
    if (rate_level - rate_lowest > rate_worst) rate_worst = rate_level - rate_lowest;
    if (rate_level < rate_lowest) rate_lowest = rate_level;
  endfunction

  // Flow turns of one context. A turn runs from the context's first flow read after a write to
  // its save area until the next such write, which the unit makes when it switches away.
  bit turn_active;
  int turn_ctx;
  logic [39:0] turn_save_lo;
  logic [39:0] turn_save_hi;
  bit turn_open;
  longint unsigned turn_begin;
  longint turn_bytes;
  int turn_count;
  int turn_short;
  longint turn_quantum;
  longint unsigned turn_least_limit;
  longint turn_least_bytes;
  longint unsigned turn_least_cycles;

  function automatic void turn_reset(input int ctx, input logic [39:0] lo, input logic [39:0] hi,
                                    input longint quantum, input longint unsigned least);
    turn_active = 1'b1;
    turn_quantum = quantum;
    turn_least_limit = least;
    turn_ctx = ctx;
    turn_save_lo = lo;
    turn_save_hi = hi;
    turn_open = 1'b0;
    turn_count = 0;
    turn_short = 0;
    turn_least_bytes = 64'h7FFF_FFFF_FFFF_FFFF;
    turn_least_cycles = '1;
  endfunction

  function automatic void turn_monitor();
    if (!turn_active) return;
    if (arvalid && arready && int'(arid[5:3]) == turn_ctx && arid[2:0] >= 3'd5) begin
      if (!turn_open) begin
        turn_open  = 1'b1;
        turn_begin = cycle;
        turn_bytes = 0;
      end
      turn_bytes += longint'(arlen) * 32 + 32;
    end
    if (awvalid && awready && int'(awid[5:3]) == turn_ctx && awid[2:0] == 3'd4 && turn_open) begin
      if (awaddr >= turn_save_lo && awaddr <= turn_save_hi) begin
        turn_open = 1'b0;
        turn_count++;
        if (turn_bytes < turn_least_bytes) turn_least_bytes = turn_bytes;
        if (cycle - turn_begin < turn_least_cycles) turn_least_cycles = cycle - turn_begin;
        if (turn_bytes < turn_quantum && cycle - turn_begin < turn_least_limit) turn_short++;
      end else begin
        turn_bytes += longint'(awlen) * 32 + 32;
      end
    end
  endfunction

  task automatic turn_command(input int line_number, input string line);
    string command;
    string label;
    int ctx;
    logic [39:0] lo;
    logic [39:0] hi;
    longint quantum;
    longint unsigned least;
    int fields = count_fields(line);
    void'($sscanf(line, "%s", command));
    if (command == "turn_start") begin
      if (fields != 6 || $sscanf(line, "%s %d %h %h %d %d", command, ctx, lo, hi, quantum, least) != 6
          || ctx < 0 || ctx >= NUM_CTX || lo > hi) begin
        fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        return;
      end
      turn_reset(ctx, lo, hi, quantum, least);
      return;
    end
    if (fields != 2 || $sscanf(line, "%s %s", command, label) != 2 || !turn_active) begin
      fail($sformatf("program.txt:%0d: unparsed or no turn_start: %s", line_number, line));
      return;
    end
    $display("PERF %s turns=%0d short=%0d least_bytes=%0d least_cycles=%0d", label, turn_count,
             turn_short, turn_count ? turn_least_bytes : 0, turn_count ? turn_least_cycles : 0);
    if (turn_count == 0) fail($sformatf("program.txt:%0d: %s: no flow turn ended", line_number, label));
    if (turn_short != 0) begin
      fail($sformatf("program.txt:%0d: %s: %0d turns ended below %0d flow bytes and %0d cycles",
                     line_number, label, turn_short, turn_quantum, turn_least_limit));
    end
    turn_active = 1'b0;
  endtask

  // Flow windows for the context switch cost. A context of the window's mask is busy from its
  // first flow read (streams 5 to 7) to its last write response on flow stream 4, and the window
  // lasts the cycles in which at least one of them is busy, so the gap between jobs run one after
  // the other is left out. The unit drains its pipeline before it moves to another context, so
  // the flow reads of two contexts never interleave within a row. A change is a flow read of
  // another context than the flow read before it, and a resume is a change to a context that has
  // read before in the window.
  localparam int MAX_FLOW_WINDOWS = 8;
  bit flow_window_active;
  logic [NUM_CTX-1:0] flow_window_mask;
  longint unsigned flow_first_read[NUM_CTX];
  longint unsigned flow_last_response[NUM_CTX];
  bit flow_read_seen[NUM_CTX];
  int flow_last_ctx;
  int flow_changes;
  int flow_resumes;
  int flow_read_bursts[3];
  int flow_write_bursts;
  int flow_windows;
  longint unsigned flow_window_cycles[MAX_FLOW_WINDOWS];
  int flow_window_changes[MAX_FLOW_WINDOWS];
  int flow_window_resumes[MAX_FLOW_WINDOWS];

  function automatic void flow_window_reset(input logic [NUM_CTX-1:0] mask);
    flow_window_active = 1'b1;
    flow_window_mask = mask;
    flow_last_ctx = -1;
    flow_changes = 0;
    flow_resumes = 0;
    flow_write_bursts = 0;
    foreach (flow_read_bursts[i]) flow_read_bursts[i] = 0;
    foreach (flow_read_seen[c]) begin
      flow_read_seen[c] = 1'b0;
      flow_first_read[c] = 0;
      flow_last_response[c] = 0;
    end
  endfunction

  function automatic void flow_window_monitor();
    int ctx;
    if (!flow_window_active) return;
    ctx = int'(arid[5:3]);
    if (arvalid && arready && flow_window_mask[ctx] && arid[2:0] >= 3'd5) begin
      flow_read_bursts[arid[2:0]-3'd5]++;
      if (!flow_read_seen[ctx]) flow_first_read[ctx] = cycle;
      if (flow_last_ctx >= 0 && ctx != flow_last_ctx) begin
        flow_changes++;
        if (flow_read_seen[ctx]) flow_resumes++;
      end
      flow_read_seen[ctx] = 1'b1;
      flow_last_ctx = ctx;
    end
    if (awvalid && awready && flow_window_mask[awid[5:3]] && awid[2:0] == 3'd4) flow_write_bursts++;
    if (bvalid && bready && flow_window_mask[bid[5:3]] && bid[2:0] == 3'd4)
      flow_last_response[bid[5:3]] = cycle;
  endfunction

  // Cycles in which at least one context of the window was busy
  function automatic longint unsigned flow_busy_cycles();
    longint unsigned total = 0;
    longint unsigned span_start = 0;
    longint unsigned span_end = 0;
    bit open = 1'b0;
    bit taken[NUM_CTX];
    int next;
    foreach (taken[c]) taken[c] = !flow_read_seen[c];
    forever begin
      next = -1;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!taken[c] && (next < 0 || flow_first_read[c] < flow_first_read[next])) next = c;
      end
      if (next < 0) break;
      taken[next] = 1'b1;
      if (open && flow_first_read[next] <= span_end) begin
        if (flow_last_response[next] > span_end) span_end = flow_last_response[next];
      end else begin
        if (open) total += span_end - span_start;
        open = 1'b1;
        span_start = flow_first_read[next];
        span_end = flow_last_response[next];
      end
    end
    if (open) total += span_end - span_start;
    return total;
  endfunction

  task automatic flow_window_command(input int line_number, input string line);
    string command;
    string label;
    logic [NUM_CTX-1:0] mask;
    longint unsigned cycles;
    int fields = count_fields(line);
    void'($sscanf(line, "%s", command));
    if (command == "flow_window_start") begin
      if (fields != 2 || $sscanf(line, "%s %h", command, mask) != 2 || mask == 0) begin
        fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        return;
      end
      flow_window_reset(mask);
      return;
    end
    if (fields != 2 || $sscanf(line, "%s %s", command, label) != 2 || !flow_window_active) begin
      fail($sformatf("program.txt:%0d: unparsed or no flow_window_start: %s", line_number, line));
      return;
    end
    flow_window_active = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (flow_window_mask[c] && (!flow_read_seen[c] || flow_last_response[c] < flow_first_read[c]))
      begin
        fail($sformatf("program.txt:%0d: %s: context %0d made no flow read or no write after it",
                       line_number, label, c));
        return;
      end
    end
    if (flow_windows == MAX_FLOW_WINDOWS) begin
      fail($sformatf("program.txt:%0d: more than %0d flow windows", line_number, MAX_FLOW_WINDOWS));
      return;
    end
    cycles = flow_busy_cycles();
    flow_window_cycles[flow_windows] = cycles;
    flow_window_changes[flow_windows] = flow_changes;
    flow_window_resumes[flow_windows] = flow_resumes;
    flow_windows++;
    $display("PERF %s cycles=%0d changes=%0d resumes=%0d i_reads=%0d j_reads=%0d state_reads=%0d writes=%0d",
             label, cycles, flow_changes, flow_resumes, flow_read_bursts[0], flow_read_bursts[1],
             flow_read_bursts[2], flow_write_bursts);
  endtask

  // Switch cost from the last two flow windows, the earlier with the jobs one after the other and
  // the later with the same jobs at once. The turn is the rows that one turn held in the later
  // window, at the row time of the earlier one.
  task automatic switch_check(input int line_number, input string line);
    string command;
    string label;
    int rows;
    real percent;
    int turns;
    int resumes;
    longint unsigned alone;
    longint unsigned shared;
    real cost;
    real turn;
    real ratio;
    if (count_fields(line) != 4 || $sscanf(line, "%s %s %d %f", command, label, rows, percent) != 4
        || rows <= 0) begin
      fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
      return;
    end
    if (flow_windows < 2) begin
      fail($sformatf("program.txt:%0d: %s: needs two flow windows", line_number, label));
      return;
    end
    alone = flow_window_cycles[flow_windows-2];
    shared = flow_window_cycles[flow_windows-1];
    resumes = flow_window_resumes[flow_windows-1];
    turns = flow_window_changes[flow_windows-1] + 1;
    if (flow_window_resumes[flow_windows-2] != 0 || resumes == 0) begin
      fail($sformatf("program.txt:%0d: %s: %0d resumes one after the other and %0d at once",
                     line_number, label, flow_window_resumes[flow_windows-2], resumes));
      return;
    end
    cost = (real'(shared) - real'(alone)) / real'(resumes);
    turn = real'(alone) / real'(turns);
    ratio = 100.0 * cost / turn;
    $display("PERF %s cost=%0.0f turn=%0.0f ratio=%0.1f%% target_below=%0g%% resumes=%0d turns=%0d rows_per_turn=%0.2f row_cycles=%0.0f",
             label, cost, turn, ratio, percent, resumes, turns, real'(rows) / real'(turns),
             real'(alone) / real'(rows));
    if (ratio >= percent) begin
      measure_miss($sformatf(
                   "%s: a switch that resumes a flow job costs %0.0f cycles, %0.1f%% of a turn of %0.0f cycles, not under the target of %0g%%",
                   label, cost, ratio, turn, percent));
    end
  endtask

  // Register shadow for the interrupt check
  function automatic void monitor_apb();
    logic [IRQ_BITS-1:0] expected;
    if (!(psel && penable && pready) || pslverr) return;
    if (pwrite && paddr == REG_IRQ_ENABLE) begin
      for (int i = 0; i < 4; i++) begin
        if (pstrb[i]) irq_enable_shadow[i*8+:8] = pwdata[i*8+:8];
      end
    end
    if (!pwrite && paddr == REG_IRQ_STATUS) begin
      expected = prdata[IRQ_BITS-1:0] & irq_enable_shadow[IRQ_BITS-1:0];
      if (irq != (expected != 0)) begin
        fail($sformatf(
             "o_irq %0d while IRQ_STATUS %h and IRQ_ENABLE %h", irq, prdata, irq_enable_shadow));
      end
    end
  endfunction

  initial begin
    irq_enable_shadow = '0;
    rate_active = 1'b0;
    turn_active = 1'b0;
    flow_window_active = 1'b0;
    flow_windows = 0;
    foreach (ctx_bytes[c]) ctx_bytes[c] = 0;
    foreach (first_read[i]) first_read[i] = 0;
    foreach (first_write[i]) first_write[i] = 0;
    monitor_reset();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        monitor_reset();
        irq_enable_shadow = '0;
        continue;
      end
      if (bvalid && bready) monitor_response();
      if (awvalid && awready) monitor_address();
      if (awvalid && awready) count_bytes(awid[5:3], awlen);
      if (arvalid && arready) count_bytes(arid[5:3], arlen);
      if (arvalid && arready && first_read[arid] == 0) first_read[arid] = cycle;
      if (awvalid && awready && first_write[awid] == 0) first_write[awid] = cycle;
      if (wvalid && wready) monitor_w.push_back(wstrb);
      rate_monitor();
      turn_monitor();
      flow_window_monitor();
      monitor_data();
      monitor_apb();
    end
  end

  // Configuration

  task automatic read_config(input string path);
    int fd;
    int line_number = 0;
    string line;
    string key;
    string text;
    bit known;
    int values[6];
    logic [39:0] base;
    longint unsigned pitch;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      line = strip_comment(line);
      if (count_fields(line) == 0) continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "variant": begin
          if (count_fields(line) != 2 || $sscanf(line, "%s %s", key, text) != 2) begin
            fail($sformatf("config.txt:%0d: unparsed: %s", line_number, line));
          end else if (text != VARIANT) begin
            fail($sformatf("case is for variant %s, testbench built for %s", text, VARIANT));
          end
        end
        "max_cycles": begin
          if (count_fields(line) != 2 || $sscanf(line, "%s %d", key, max_cycles) != 2) begin
            fail($sformatf("config.txt:%0d: unparsed: %s", line_number, line));
          end
        end
        "time_start": begin
          if (count_fields(line) != 2 || $sscanf(line, "%s %h", key, time_start) != 2) begin
            fail($sformatf("config.txt:%0d: unparsed: %s", line_number, line));
          end
        end
        "strip_check": begin
          if (count_fields(
                  line
              ) != 7 || $sscanf(
                  line,
                  "%s %h %h %h %h %h %h",
                  key,
                  values[0],
                  base,
                  pitch,
                  values[1],
                  values[2],
                  values[3]
              ) != 7) begin
            fail($sformatf("config.txt:%0d: unparsed: %s", line_number, line));
          end else begin
            add_strip_check(values[0], base, pitch, values[1], values[2], values[3]);
          end
        end
        default: begin
`ifdef ASW_TB_MV
          if (key.substr(0, 6) == "stream_") sink.apply_config(line, known);
          else mem.apply_config(line, known);
`else
          mem.apply_config(line, known);
`endif
          if (!known) fail($sformatf("config.txt:%0d: unknown key: %s", line_number, line));
`ifdef ASW_TB_MV
          if (key == "seed" && $sscanf(line, "%s %d", key, values[0]) == 2) begin
            sink.set_seed(values[0]);
          end
`endif
        end
      endcase
    end
    $fclose(fd);
  endtask

  // Program commands

  task automatic apb_access(input int line_number, input bit write, input logic [15:0] addr,
                            input logic [31:0] data, input logic [3:0] strobe,
                            input bit expect_error);
    string kind = write ? "write" : "read";
    apb.transfer(write, addr, data, strobe);
    if (apb.last_slave_error != expect_error) begin
      fail($sformatf(
           "program.txt:%0d: %s %h: PSLVERR %0d, expected %0d",
           line_number,
           kind,
           addr,
           apb.last_slave_error,
           expect_error
           ));
    end
  endtask

  task automatic block_reset(input int cycles);
    strays_expected = 0;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < num_strip_checks; i++) begin
      if (strip_frame_bytes[i] != 0) begin
        $display("asw_tb: cycle %0d: reset drops the open frame of strip_check context %0d", cycle,
                 strip_ctx[i]);
      end
      clear_frame(i);
    end
  endtask

  // Miss counter preset, a testbench hook into the command processor. The whole register is
  // forced, because a force may not select part of a variable, so a miss of another context in
  // the forced cycle is lost. The netlist build has no such register and leaves the hook out.
`ifdef ASW_TB_HOOKS
  logic [NUM_CTX-1:0][31:0] miss_preset_counts;

  task automatic miss_preset(input int ctx, input logic [31:0] value);
    miss_preset_counts = dut.u_core.u_cmd.u_ctrl.miss_count_r;
    miss_preset_counts[ctx] = value;
    force dut.u_core.u_cmd.u_ctrl.miss_count_r = miss_preset_counts;
    @(posedge clk);
    release dut.u_core.u_cmd.u_ctrl.miss_count_r;
  endtask
`endif

  task automatic run_command(input int line_number, input string line);
    string command;
    string text;
    logic [39:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] value;
    logic [3:0] strobe;
    int count;
    int fields = count_fields(line);
    longint unsigned start;
    bit known;
    bit done;

    void'($sscanf(line, "%s", command));
    current_command = line;
    if ($test$plusargs("verbose")) $display("asw_tb: cycle %0d: %s", cycle, line);
    case (command)
      "write", "write_err": begin
        if (fields != 3 || $sscanf(line, "%s %h %h", command, addr, data) != 3) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          apb_access(line_number, 1'b1, addr[15:0], data, 4'hf, command == "write_err");
        end
      end
      "write_strb": begin
        if (fields != 4 || $sscanf(line, "%s %h %h %h", command, addr, data, strobe) != 4) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          apb_access(line_number, 1'b1, addr[15:0], data, strobe, 1'b0);
        end
      end
      "read": begin
        if (fields != 4 || $sscanf(line, "%s %h %h %h", command, addr, value, mask) != 4) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          apb_access(line_number, 1'b0, addr[15:0], 32'h0, 4'h0, 1'b0);
          if ((apb.last_read_data & mask) != (value & mask)) begin
            fail($sformatf(
                 "program.txt:%0d: read %h: %h, expected %h mask %h",
                 line_number,
                 addr[15:0],
                 apb.last_read_data,
                 value,
                 mask
                 ));
          end
        end
      end
      "read_err": begin
        if (fields != 2 || $sscanf(line, "%s %h", command, addr) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          apb_access(line_number, 1'b0, addr[15:0], 32'h0, 4'h0, 1'b1);
        end
      end
      "poll": begin
        if (fields != 5 || $sscanf(
                line, "%s %h %h %h %d", command, addr, value, mask, count
            ) != 5) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          start = cycle;
          done  = 1'b0;
          while (!done) begin
            apb.transfer(1'b0, addr[15:0], 32'h0, 4'h0);
            if (apb.last_slave_error) begin
              fail($sformatf("program.txt:%0d: poll %h: PSLVERR", line_number, addr[15:0]));
              break;
            end
            done = (apb.last_read_data & mask) == (value & mask);
            if (!done && cycle - start >= longint'(count)) begin
              fail($sformatf(
                   "program.txt:%0d: poll %h timed out after %0d cycles, last %h",
                   line_number,
                   addr[15:0],
                   count,
                   apb.last_read_data
                   ));
              break;
            end
          end
        end
      end
      "wait": begin
        if (fields != 2 || $sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          repeat (count) @(posedge clk);
        end
      end
      "wait_irq": begin
        if (fields != 2 || $sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          start = cycle;
          while (!irq && cycle - start < longint'(count)) @(posedge clk);
          if (!irq)
            fail($sformatf("program.txt:%0d: no o_irq within %0d cycles", line_number, count));
        end
      end
      "mem_write": begin
        if (fields != 3 || $sscanf(line, "%s %h %h", command, addr, data) != 3) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          mem.write_word(addr[39:0], data);
        end
      end
      "stray_b": begin
        if (fields != 2 || $sscanf(line, "%s %h", command, data) != 2 || data > 63) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else if (mem.write_outstanding(data[5:0])) begin
          fail($sformatf(
               "program.txt:%0d: stray_b: ID %h has a write outstanding", line_number, data));
        end else begin
          strays_expected++;
          mem.send_stray_b(data[5:0]);
        end
      end
      "rlast_faults": begin
        if (fields != 3 || $sscanf(line, "%s %d %d", command, data, start) != 3) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else if (mem.rlast_faults_sent < longint'(data) ||
                     mem.rlast_faults_sent > longint'(start)) begin
          fail($sformatf("program.txt:%0d: %0d read beats with a wrong RLAST, expected %0d to %0d",
                         line_number, mem.rlast_faults_sent, data, start));
        end else begin
          $display("asw_tb: %0d read beats with a wrong RLAST", mem.rlast_faults_sent);
        end
      end
      "mem_mode": begin
        text = after_first_field(line);
        void'($sscanf(text, "%s", command));
        if (!(command inside {"latency", "fixed_latency", "backpressure", "reorder", "interleave",
                              "raw_hazard"})) begin
          fail($sformatf("program.txt:%0d: mem_mode key not allowed: %s", line_number, line));
        end else begin
          mem.apply_config(text, known);
          if (!known) fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end
      end
      "block_reset": begin
        if (fields != 2 || $sscanf(line, "%s %d", command, count) != 2 || count < 1) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          block_reset(count);
        end
      end
      "miss_preset": begin
        if (fields != 3 || $sscanf(
                line, "%s %d %h", command, count, data
            ) != 3 || count < 0 || count >= NUM_CTX) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
`ifdef ASW_TB_HOOKS
          miss_preset(count, data);
`else
          fail($sformatf("program.txt:%0d: miss_preset needs the RTL build", line_number));
`endif
        end
      end
      "frame": begin
        if (fields != 2 || $sscanf(line, "%s %h", command, count) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          start_frame(count);
        end
      end
      "at": begin
        if (fields != 2 || $sscanf(line, "%s %d", command, start) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else if (cycle > start) begin
          fail($sformatf("program.txt:%0d: cycle %0d has already passed", line_number, start));
        end else begin
          while (cycle < start) @(posedge clk);
        end
      end
      "perf_start": perf_start_cycle = cycle;
      "perf_stop": perf_stop(line_number, line);
      "bytes_start": foreach (ctx_bytes[c]) ctx_bytes[c] = 0;
      "latency_start": begin
        latency_start_cycle = cycle;
        foreach (first_read[i]) first_read[i] = 0;
        foreach (first_write[i]) first_write[i] = 0;
      end
      "latency_check": latency_check(line_number, line);
      "rate_start", "rate_check", "report": rate_command(line_number, line);
      "turn_start", "turn_check": turn_command(line_number, line);
      "flow_window_start", "flow_window_stop": flow_window_command(line_number, line);
      "switch_check": switch_check(line_number, line);
      "stream_grants", "stream_backpressure", "stream_stall", "stream_wait", "stream_count",
          "stream_errors", "stream_granted":
      stream_command(line_number, line);
      "bytes_report": begin
        if (fields < 3 || $sscanf(line, "%s %s", command, text) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          check_bandwidth(line_number, 0, after_first_field(after_first_field(line)), 1'b0, text);
        end
      end
      "bytes_share": begin
        if (fields < 4 || fields % 2 != 0 || $sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          check_share(line_number, count, after_first_field(after_first_field(line)));
        end
      end
      "stop_limit": begin
        if (fields != 3 || $sscanf(line, "%s %d %d", command, addr, count) != 3 || addr >= NUM_CTX ||
            count <= 0) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          stop.set_limit(int'(addr), longint'(count));
        end
      end
      "bytes_maxmin": begin
        if (fields < 5 || (fields - 2) % 3 != 0 || $sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          check_maxmin(line_number, count, after_first_field(after_first_field(line)));
        end
      end
      "bytes_within": begin
        if (fields < 3 || $sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          check_bandwidth(line_number, count, after_first_field(after_first_field(line)));
        end
      end
      default: fail($sformatf("program.txt:%0d: unknown command: %s", line_number, line));
    endcase
  endtask

  // Cycles and rate since perf_start, held to the target that the line may give. A miss is
  // counted without $error, so that the memory compare at the end still runs.
  task automatic perf_stop(input int line_number, input string line);
    string command;
    string label;
    string bound;
    int count;
    real target;
    real rate;
    longint unsigned cycles = cycle - perf_start_cycle;
    int fields = count_fields(line);
    if (!(fields == 3 && $sscanf(line, "%s %s %d", command, label, count) == 3) &&
        !(fields == 5 && $sscanf(line, "%s %s %d %s %f", command, label, count, bound, target) == 5 &&
          bound inside {"min_rate", "max_rate", "max_cycles"})) begin
      fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
      return;
    end
    rate = real'(count) / real'(cycles);
    if (fields == 3) begin
      $display("PERF %s cycles=%0d pixels=%0d pixels_per_clock=%0.3f", label, cycles, count, rate);
      return;
    end
    $display("PERF %s cycles=%0d pixels=%0d pixels_per_clock=%0.3f %s=%s", label, cycles, count,
             rate, bound, bound == "max_cycles" ? $sformatf("%0.0f", target) : $sformatf("%0g", target));
    case (bound)
      "min_rate":
      if (rate < target)
        measure_miss($sformatf("%s: %0.3f a clock (%0d in %0d cycles), below the target of %0g",
                               label, rate, count, cycles, target));
      "max_rate":
      if (rate > target)
        measure_miss($sformatf("%s: %0.3f a clock (%0d in %0d cycles), above the ceiling of %0g",
                               label, rate, count, cycles, target));
      default:
      if (real'(cycles) > target)
        measure_miss($sformatf("%s: %0d cycles, above the limit of %0.0f", label, cycles, target));
    endcase
  endtask

  // Waits for the first address handshake of an ID since latency_start and checks its delay
  task automatic latency_check(input int line_number, input string line);
    string command;
    string label;
    string direction;
    int ctx;
    int stream;
    int limit;
    int count;
    longint unsigned seen;
    longint unsigned start = cycle;
    if (count_fields(line) != 7 || $sscanf(
            line, "%s %s %d %s %d %d %d", command, label, ctx, direction, stream, limit, count
        ) != 7 || !(direction inside {"rd", "wr"}) || ctx < 0 || ctx >= NUM_CTX || stream < 0 ||
        stream > 7) begin
      fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
      return;
    end
    forever begin
      seen = (direction == "rd") ? first_read[ctx*8+stream] : first_write[ctx*8+stream];
      if (seen != 0 || cycle - start >= longint'(count)) break;
      @(posedge clk);
    end
    if (seen == 0) begin
      fail($sformatf("program.txt:%0d: no %s on context %0d stream %0d within %0d cycles",
                     line_number, direction, ctx, stream, count));
      return;
    end
    $display("PERF %s cycles=%0d limit=%0d", label, seen - latency_start_cycle, limit);
    if (seen - latency_start_cycle > longint'(limit)) begin
      fail($sformatf("program.txt:%0d: %s took %0d cycles, above %0d", line_number, label,
                     seen - latency_start_cycle, limit));
    end
  endtask

  // Bucket bound of one context's streams, and register values printed for the log
  task automatic rate_command(input int line_number, input string line);
    string command;
    string label;
    int values[5];
    logic [15:0] addr;
    longint excess;
    int fields = count_fields(line);
    void'($sscanf(line, "%s", command));
    case (command)
      "rate_start": begin
        if (fields != 6 || $sscanf(
                line, "%s %d %h %h %d %d", command, values[0], values[1], values[2], values[3], values[4]
            ) != 6 || values[0] < 0 || values[0] >= NUM_CTX) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          rate_reset(values[0], 8'(values[1]), 8'(values[2]), longint'(values[3]), longint'(values[4]));
        end
      end
      "rate_check": begin
        if (fields != 2 || $sscanf(line, "%s %s", command, label) != 2 || !rate_active) begin
          fail($sformatf("program.txt:%0d: unparsed or no rate_start: %s", line_number, line));
        end else begin
          // Excess over the rate alone, rounded up to whole bytes
          excess = (rate_worst + 255) / 256;
          $display("BYTES %s ctx%0d=%0d cycles=%0d burst=%0d limit=%0d", label, rate_ctx, rate_bytes,
                   rate_cycles, excess, rate_depth + RATE_SLACK_BYTES);
          if (rate_worst > 256 * (rate_depth + RATE_SLACK_BYTES)) begin
            fail($sformatf("program.txt:%0d: %s: %0d bytes above the bucket rate, limit %0d",
                           line_number, label, excess, rate_depth + RATE_SLACK_BYTES));
          end
          rate_active = 1'b0;
        end
      end
      default: begin
        if (fields != 3 || $sscanf(line, "%s %s %h", command, label, addr) != 3) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          apb_access(line_number, 1'b0, addr, 32'h0, 4'h0, 1'b0);
          $display("PERF %s value=%0d", label, apb.last_read_data);
        end
      end
    endcase
  endtask

  // Stream sink commands
  task automatic stream_command(input int line_number, input string line);
`ifdef ASW_TB_MV
    string command;
    int values[3];
    int fields = count_fields(line);
    longint unsigned start = cycle;
    void'($sscanf(line, "%s %d %d %d", command, values[0], values[1], values[2]));
    case (command)
      "stream_grants": begin
        if (fields != 3) fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        else sink.set_grants(4'(values[0]), values[1]);
      end
      "stream_backpressure": begin
        if (fields != 2) fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        else sink.set_backpressure(values[0]);
      end
      "stream_stall": begin
        if (fields != 2) fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        else sink.stall(values[0]);
      end
      "stream_wait": begin
        if (fields != 4 || values[0] < 0 || values[0] > 3) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else begin
          while (sink.channel_strips[values[0]] < values[1] &&
                 cycle - start < longint'(values[2])) begin
            @(posedge clk);
          end
          if (sink.channel_strips[values[0]] < values[1]) begin
            fail($sformatf("program.txt:%0d: channel %0d has %0d strips after %0d cycles",
                           line_number, values[0], sink.channel_strips[values[0]], values[2]));
          end
        end
      end
      "stream_count": begin
        if (fields != 3 || values[0] < 0 || values[0] > 3) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else if (sink.channel_strips[values[0]] != values[1]) begin
          fail($sformatf("program.txt:%0d: channel %0d has %0d strips, expected %0d", line_number,
                         values[0], sink.channel_strips[values[0]], values[1]));
        end
      end
      "stream_granted": begin
        if (fields != 3 || values[0] < 0 || values[0] > 3) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else if (sink.grants[values[0]] != values[1]) begin
          fail($sformatf("program.txt:%0d: channel %0d holds %0d grants, expected %0d", line_number,
                         values[0], sink.grants[values[0]], values[1]));
        end
      end
      "stream_errors": begin
        if (fields != 4 || values[0] < 0 || values[0] > 3) begin
          fail($sformatf("program.txt:%0d: unparsed: %s", line_number, line));
        end else if (sink.channel_errors[values[0]] < values[1] ||
                     sink.channel_errors[values[0]] > values[2]) begin
          fail($sformatf("program.txt:%0d: channel %0d has %0d error strips, expected %0d to %0d",
                         line_number, values[0], sink.channel_errors[values[0]], values[1],
                         values[2]));
        end
      end
      default: fail($sformatf("program.txt:%0d: unknown command: %s", line_number, line));
    endcase
`else
    fail($sformatf("program.txt:%0d: stream command in the flow build: %s", line_number, line));
`endif
  endtask

  // The listed contexts' byte counts differ by at most percent of the largest
  function automatic void check_bandwidth(input int line_number, input int percent,
                                          input string list, input bit checked = 1'b1,
                                          input string label = "");
    string text = list;
    string report = label == "" ? "" : {" ", label};
    int ctx;
    longint unsigned low = '1;
    longint unsigned high = 0;
    while (count_fields(
        text
    ) > 0) begin
      if ($sscanf(text, "%h", ctx) != 1 || ctx < 0 || ctx >= NUM_CTX) begin
        fail($sformatf("program.txt:%0d: unparsed context list: %s", line_number, list));
        return;
      end
      report = {report, $sformatf(" ctx%0d=%0d", ctx, ctx_bytes[ctx])};
      if (ctx_bytes[ctx] < low) low = ctx_bytes[ctx];
      if (ctx_bytes[ctx] > high) high = ctx_bytes[ctx];
      text = after_first_field(text);
    end
    $display("BYTES%s", report);
    if (!checked) return;
    if (high == 0) begin
      fail($sformatf("program.txt:%0d: no bytes moved by the listed contexts", line_number));
    end else if ((high - low) * 100 > longint'(percent) * high) begin
      measure_miss($sformatf(
           "program.txt:%0d: bytes differ by more than %0d%%:%s", line_number, percent, report));
    end
  endfunction

  // Each listed context's bytes within percent of its weighted share of the listed contexts' total
  function automatic void check_share(input int line_number, input int percent, input string list);
    string text = list;
    string report = "";
    int ctx[NUM_CTX];
    int weight[NUM_CTX];
    int count = 0;
    longint unsigned total = 0;
    longint unsigned weights = 0;
    real share;
    real spread;
    real worst = 0.0;
    while (count_fields(text) >= 2) begin
      if (count == NUM_CTX || $sscanf(text, "%d %d", ctx[count], weight[count]) != 2 ||
          ctx[count] < 0 || ctx[count] >= NUM_CTX || weight[count] <= 0) begin
        fail($sformatf("program.txt:%0d: unparsed context and weight list: %s", line_number, list));
        return;
      end
      total += ctx_bytes[ctx[count]];
      weights += longint'(weight[count]);
      text = after_first_field(after_first_field(text));
      count++;
    end
    if (total == 0) begin
      fail($sformatf("program.txt:%0d: no bytes moved by the listed contexts", line_number));
      return;
    end
    for (int i = 0; i < count; i++) begin
      share  = real'(total) * real'(weight[i]) / real'(weights);
      spread = (real'(ctx_bytes[ctx[i]]) - share) / share * 100.0;
      if (spread < 0.0) spread = -spread;
      if (spread > worst) worst = spread;
      report = {report, $sformatf(" ctx%0d=%0d share=%0.0f", ctx[i], ctx_bytes[ctx[i]], share)};
    end
    $display("BYTES%s worst=%0.1f%%", report, worst);
    if (worst > real'(percent)) begin
      measure_miss($sformatf("program.txt:%0d: a context is %0.1f%% off its weighted share, above %0d%%:%s",
                     line_number, worst, percent, report));
    end
  endfunction

  // Each listed context's bytes within percent of its weighted max-min share. A context whose
  // unit limit (nonzero) lies below its weighted share is held to that limit, and what the limited
  // contexts leave of the total is shared by weight among the others, until no share passes its limit.
  function automatic void check_maxmin(input int line_number, input int percent,
                                       input string list);
    string text = list;
    string report = "";
    int ctx[NUM_CTX];
    int weight[NUM_CTX];
    longint unsigned limit[NUM_CTX];
    bit held[NUM_CTX];
    real share[NUM_CTX];
    int count = 0;
    longint unsigned total = 0;
    real left;
    real weights;
    real spread;
    real worst = 0.0;
    bit changed = 1'b1;
    while (count_fields(text) >= 3) begin
      if (count == NUM_CTX ||
          $sscanf(text, "%d %d %d", ctx[count], weight[count], limit[count]) != 3 ||
          ctx[count] < 0 || ctx[count] >= NUM_CTX || weight[count] <= 0) begin
        fail($sformatf("program.txt:%0d: unparsed context, weight and limit list: %s", line_number,
                       list));
        return;
      end
      total += ctx_bytes[ctx[count]];
      held[count] = 1'b0;
      text = after_first_field(after_first_field(after_first_field(text)));
      count++;
    end
    if (total == 0) begin
      fail($sformatf("program.txt:%0d: no bytes moved by the listed contexts", line_number));
      return;
    end

    // Water filling over the limits
    while (changed) begin
      changed = 1'b0;
      left = real'(total);
      weights = 0.0;
      for (int i = 0; i < count; i++) begin
        if (held[i]) left -= real'(limit[i]);
        else weights += real'(weight[i]);
      end
      for (int i = 0; i < count; i++) begin
        if (held[i]) share[i] = real'(limit[i]);
        else share[i] = weights > 0.0 ? left * real'(weight[i]) / weights : 0.0;
      end
      for (int i = 0; i < count; i++) begin
        if (!held[i] && limit[i] != 0 && real'(limit[i]) < share[i]) begin
          held[i] = 1'b1;
          changed = 1'b1;
        end
      end
    end

    for (int i = 0; i < count; i++) begin
      if (share[i] <= 0.0) begin
        fail($sformatf("program.txt:%0d: context %0d has no share left", line_number, ctx[i]));
        return;
      end
      spread = (real'(ctx_bytes[ctx[i]]) - share[i]) / share[i] * 100.0;
      if (spread < 0.0) spread = -spread;
      if (spread > worst) worst = spread;
      report = {report, $sformatf(" ctx%0d=%0d share=%0.0f%s", ctx[i], ctx_bytes[ctx[i]], share[i],
                                  held[i] ? "(unit)" : "")};
    end
    $display("BYTES maxmin%s worst=%0.1f%%", report, worst);
    if (worst > real'(percent)) begin
      measure_miss($sformatf("program.txt:%0d: a context is %0.1f%% off its max-min share, above %0d%%:%s",
                             line_number, worst, percent, report));
    end
  endfunction

  task automatic run_program(input string path);
    int fd;
    int line_number = 0;
    string line;
    string command;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      line = strip_comment(line);
      if (count_fields(line) == 0) continue;
      void'($sscanf(line, "%s", command));
      if (command == "end") break;
      run_command(line_number, line);
    end
    $fclose(fd);
  endtask

  // End-of-case checks
  task automatic final_checks();
    int mismatches;
    for (int i = 0; i < num_strip_checks; i++) begin
      if (strip_frame_bytes[i] != 0) check_frame_complete(i);
      if (strip_frames_checked[i] == 0) strip_error(i, "no output written");
    end
`ifdef ASW_TB_MV
    if (sink.open_strips() != 0)
      fail($sformatf("%0d stream strips not finished", sink.open_strips()));
    sink.final_check();
`endif
    mem.final_check();
    quota.summary();
    stop.summary();
    mem.compare_expect({case_dir, "/expect.txt"}, mismatches);
    if (mismatches != 0) $display("asw_tb: expect.txt: %0d words differ", mismatches);
  endtask

  // Case runner
  initial begin
    int load_errors;
    errors = 0;
    measure_misses = 0;
    assertion_errors = 0;
    max_cycles = 0;
    time_start = '0;
    finished = 1'b0;
    num_strip_checks = 0;
    current_command = "reset";
    rst_n <= 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      case_dir  = "";
      case_name = "(no +case)";
      fail("no +case=DIR given");
      finish_test();
    end
    case_name = base_name(case_dir);

    // The port assertions below check RREADY and BREADY
    mem.set_ready_check(1'b0);
`ifdef ASW_TB_MV
    sink.set_dir(case_dir);
`endif
    read_config({case_dir, "/config.txt"});
    if (max_cycles == 0) fail("config.txt gives no max_cycles");
    mem.load_memory({case_dir, "/memory.txt"}, load_errors);
    if (load_errors != 0) $display("asw_tb: memory.txt: %0d lines not loaded", load_errors);

    // The first command runs in the first cycle after reset
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    run_program({case_dir, "/program.txt"});
    current_command = "end of program";
    final_checks();
    finish_test();
  end

  // Port assertions
`ifndef SYNTHESIS
  logic [ 58:0] aw_payload;
  logic [288:0] w_payload;
  logic [ 58:0] ar_payload;
  logic [131:0] stream_payload;
  logic [ 35:0] header_payload;

  assign aw_payload = {awid, awaddr, awlen, awsize, awburst};
  assign w_payload = {wdata, wstrb, wlast};
  assign ar_payload = {arid, araddr, arlen, arsize, arburst};
  assign stream_payload = {tdata, tuser, tlast, tdest};
  assign header_payload = {hdr_channel, hdr_strip, hdr_lines, hdr_width, hdr_error};

  property held_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !(awvalid || wvalid || arvalid || bready || rready || pready || irq || tvalid ||
        grant_ready || hdr_valid))
  else begin
    assertion_errors++;
    $error("in reset: AW %0d W %0d AR %0d B %0d R %0d PREADY %0d IRQ %0d stream %0d", $sampled(
                                                                                          awvalid),
           $sampled(wvalid), $sampled(arvalid), $sampled(bready), $sampled(rready),
           $sampled(pready), $sampled(irq), $sampled(tvalid || grant_ready || hdr_valid));
  end

  a_ready_high :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> pready && rready && bready)
  else begin
    assertion_errors++;
    $error("outside reset: PREADY %0d, RREADY %0d, BREADY %0d", $sampled(pready), $sampled(rready),
           $sampled(bready));
  end

  a_aw_hold :
  assert property (held_until_ready(awvalid, awready, aw_payload))
  else begin
    assertion_errors++;
    $error("AW channel changed before AWREADY");
  end

  a_w_hold :
  assert property (held_until_ready(wvalid, wready, w_payload))
  else begin
    assertion_errors++;
    $error("W channel changed before WREADY");
  end

  a_ar_hold :
  assert property (held_until_ready(arvalid, arready, ar_payload))
  else begin
    assertion_errors++;
    $error("AR channel changed before ARREADY");
  end

  a_grant_hold :
  assert property (held_until_ready(grant_valid, grant_ready, grant_channel))
  else begin
    assertion_errors++;
    $error("stream sink changed its grant before GRANT_READY");
  end

  a_stream_hold :
  assert property (held_until_ready(tvalid, tready, stream_payload))
  else begin
    assertion_errors++;
    $error("stream beat changed before TREADY");
  end

  a_header_hold :
  assert property (held_until_ready(hdr_valid, hdr_ready, header_payload))
  else begin
    assertion_errors++;
    $error("strip header changed before it was accepted");
  end

  a_known_outputs :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {
        awvalid,
        wvalid,
        arvalid,
        bready,
        rready,
        pready,
        pslverr,
        irq,
        tvalid,
        grant_ready,
        hdr_valid
      }
  ))
  else begin
    assertion_errors++;
    $error("a valid, ready, o_pslverr or o_irq output is unknown outside reset");
  end
`endif

endmodule
