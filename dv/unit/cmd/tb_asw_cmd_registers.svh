// Register scenarios of tb_asw_cmd: reset values, access types, events and shadow commit
// Testbench processes update queues, counters and models with blocking assignments inside clocked
// blocks, and helpers read a few fields of wider values.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */

function automatic logic [31:0] ctx_reset_value(input logic [7:0] offset);
  logic [31:0] value;
  value = '0;
  if (offset == CTX_RING_SIZE || offset == CTX_WEIGHT) value = 32'd1;
  if (offset == CTX_QUOTA) value = 32'h0008_0010;
  if (offset >= CTX_WINDOW && offset < CTX_HOMOGRAPHY && offset[3:0] == 4'h8) value = 32'hFF;
  if (offset == 8'hA0 || offset == 8'hB0 || offset == 8'hC0) value = 32'h1000_0000;
  return value;
endfunction

function automatic ctx_cfg_t cfg_reset();
  ctx_cfg_t cfg;
  cfg = '0;
  cfg.weight = 8'd1;
  cfg.read_quota = 6'd16;
  cfg.write_quota = 5'd8;
  for (int w = 0; w < NUM_WINDOWS; w++) cfg.windows[w].limit = 40'hFF;
  cfg.homography[0] = 32'h1000_0000;
  cfg.homography[4] = 32'h1000_0000;
  cfg.homography[8] = 32'h1000_0000;
  return cfg;
endfunction

task automatic pulse_miss(input int c);
  miss_valid <= 1'b1;
  miss_ctx   <= CTX_W'(c);
  @(posedge clk);
  miss_valid <= 1'b0;
endtask

// The first access starts in the first cycle after reset
task automatic test_first_access();
  apb_check(REG_ID, ID_VALUE, '1, "first access after reset");
endtask

task automatic test_reset_values();
  apb_check(REG_CONFIG, {20'd0, 4'd8, 7'd0, 1'(VARIANT)}, '1, "CONFIG");
  apb_check(REG_CONTROL, 32'd0, '1, "CONTROL");
  apb_check(REG_STATUS, 32'd1, '1, "STATUS");
  apb_check(REG_IRQ_STATUS, 32'd0, '1, "IRQ_STATUS");
  apb_check(REG_IRQ_ENABLE, 32'd0, '1, "IRQ_ENABLE");
  apb_check(REG_BE_CAP, 32'h000C_0018, '1, "BE_CAP");
  apb_check(REG_DRR_QUANTUM, 32'h0000_1000, '1, "DRR_QUANTUM");
  apb_check(REG_STREAM_WATCHDOG, 32'd0, '1, "STREAM_WATCHDOG");
  apb_check(REG_FLOW_QUANTUM, 32'h0000_2000, '1, "FLOW_QUANTUM");
  for (int c = 0; c < NUM_CTX; c++) begin
    for (int offset = 0; offset <= 'hC8; offset += 4) begin
      apb_check(ctx_reg(c, 8'(offset)), ctx_reset_value(8'(offset)), '1, $sformatf(
                "ctx %0d reset value", c));
    end
    if (ctx_cfg[c] != cfg_reset()) fail($sformatf("ctx %0d active copy after reset", c));
  end
  if (be_read_cap != 6'd24 || be_write_cap != 5'd12 || drr_quantum != 24'h1000
      || stream_watchdog != '0 || flow_quantum != 24'h00_2000 || stop != '0) begin
    fail("global outputs after reset");
  end
endtask

// Read-write fields, read-only registers, unmapped addresses, strobes
task automatic check_rw(input logic [15:0] addr, input logic [31:0] mask,
                        input logic [31:0] ones = '0);
  logic [31:0] value;
  value = $urandom;
  apb_write(addr, value);
  apb_check(addr, (value & mask) | ones, '1, "read-write field");
  apb_write(addr, ~value);
  apb_check(addr, (~value & mask) | ones, '1, "read-write field");
endtask

task automatic check_read_only(input logic [15:0] addr);
  logic [31:0] prior;
  logic [31:0] later;
  apb_read(addr, prior);
  apb_write(addr, ~prior, 4'hF, 1'b1);
  apb_read(addr, later);
  if (later != prior) fail($sformatf("read-only %h changed by a write", addr));
endtask

task automatic test_access_types();
  logic [15:0] unmapped[$];
  logic [31:0] data;

  check_rw(REG_CONTROL, 32'h1);
  apb_write(REG_CONTROL, 32'd0);
  check_rw(REG_IRQ_ENABLE, 32'h3FF);
  apb_write(REG_IRQ_ENABLE, 32'd0);
  check_rw(REG_BE_CAP, 32'h001F_003F);
  apb_write(REG_BE_CAP, 32'h0009_0011);
  idle(1);
  if (be_read_cap != 6'h11 || be_write_cap != 5'h09) fail("BE_CAP outputs");
  check_rw(REG_DRR_QUANTUM, 32'h00FF_FFFF);
  check_rw(REG_STREAM_WATCHDOG, 32'hFFFF_FFFF);
  check_rw(REG_FLOW_QUANTUM, 32'h00FF_FFFF);
  apb_write(REG_FLOW_QUANTUM, 32'h0000_2000);
  check_read_only(REG_ID);
  check_read_only(REG_CONFIG);
  check_read_only(REG_STATUS);

  unmapped = '{16'h0028, 16'h00FC, 16'h01CC, 16'h01FC, 16'h08CC, 16'h0900, 16'h0A00, 16'hFFFC};
  foreach (unmapped[i]) begin
    apb_read(unmapped[i], data, 1'b1);
    apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
  end

  for (int c = 0; c < NUM_CTX; c++) begin
    check_rw(ctx_reg(c, CTX_RING_BASE_LO), 32'hFFFF_FF00);
    check_rw(ctx_reg(c, CTX_RING_BASE_HI), 32'hFF);
    check_rw(ctx_reg(c, CTX_EVENT_ENABLE), 32'hF);
    check_rw(ctx_reg(c, CTX_FENCE_ADDR_LO), 32'hFFFF_FFFC);
    check_rw(ctx_reg(c, CTX_FENCE_ADDR_HI), 32'hFF);
    check_rw(ctx_reg(c, CTX_CLASS), 32'h3);
    check_rw(ctx_reg(c, CTX_WEIGHT), 32'hFF);
    check_rw(ctx_reg(c, CTX_QUOTA), 32'h001F_003F);
    check_rw(ctx_reg(c, CTX_BUCKET_RATE), 32'hFFFF);
    check_rw(ctx_reg(c, CTX_BUCKET_DEPTH), 32'hFF_FFFF);
    check_rw(ctx_reg(c, CTX_SAVE_BASE_LO), 32'hFFFF_FF00);
    check_rw(ctx_reg(c, CTX_SAVE_BASE_HI), 32'hFF);
    check_rw(ctx_reg(c, CTX_FLOW_THRESHOLD), 32'hFFFF);
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      check_rw(ctx_reg(c, 8'(int'(CTX_WINDOW) + 16 * w)), 32'hFFFF_FF00);
      check_rw(ctx_reg(c, 8'(int'(CTX_WINDOW) + 16 * w + 4)), 32'h0003_00FF);
      check_rw(ctx_reg(c, 8'(int'(CTX_WINDOW) + 16 * w + 8)), 32'hFFFF_FF00, 32'hFF);
      check_rw(ctx_reg(c, 8'(int'(CTX_WINDOW) + 16 * w + 12)), 32'hFF);
    end
    for (int i = 0; i < H_COEFFS; i++) check_rw(ctx_reg(c, 8'(int'(CTX_HOMOGRAPHY) + 4 * i)), '1);
    check_read_only(ctx_reg(c, CTX_RING_HEAD));
    check_read_only(ctx_reg(c, CTX_STATUS));
    check_read_only(ctx_reg(c, CTX_FENCE));
    check_read_only(ctx_reg(c, CTX_FAULT_CAUSE));
    check_read_only(ctx_reg(c, CTX_FAULT_ADDR_LO));
    check_read_only(ctx_reg(c, CTX_FAULT_ADDR_HI));
    check_read_only(ctx_reg(c, CTX_MISS_COUNT));
    check_read_only(ctx_reg(c, CTX_PARALLAX_SATURATED));
    check_read_only(ctx_reg(c, CTX_PARALLAX_NEAR));
  end

  // Ring size is clamped to 1 to 12, and the tail is taken modulo the ring size
  for (int value = 0; value < 16; value++) begin
    apb_write(ctx_reg(3, CTX_RING_SIZE), 32'hFFFF_FFF0 | 32'(value));
    apb_check(ctx_reg(3, CTX_RING_SIZE), value < 1 ? 1 : (value > 12 ? 12 : value), '1,
              "RING_SIZE clamp");
  end
  apb_write(ctx_reg(3, CTX_RING_SIZE), 32'd12);
  check_rw(ctx_reg(3, CTX_RING_TAIL), 32'hFFF);
  apb_write(ctx_reg(3, CTX_RING_TAIL), 32'h0000_0ABC);
  apb_write(ctx_reg(3, CTX_RING_SIZE), 32'd3);
  apb_check(ctx_reg(3, CTX_RING_TAIL), 32'h4, '1, "RING_TAIL modulo the ring size");

  // ENABLE locks the ring registers, and RESET is refused while the context runs
  apb_write(ctx_reg(3, CTX_RING_BASE_LO), 32'h0000_1200);
  apb_write(ctx_reg(3, CTX_CONTROL), 32'h1);
  apb_check(ctx_reg(3, CTX_CONTROL), 32'h1, '1, "CONTROL.ENABLE");
  apb_write(ctx_reg(3, CTX_RING_BASE_LO), 32'h0000_3400, 4'hF, 1'b1);
  apb_write(ctx_reg(3, CTX_RING_BASE_HI), 32'h12, 4'hF, 1'b1);
  apb_write(ctx_reg(3, CTX_RING_SIZE), 32'h5, 4'hF, 1'b1);
  apb_check(ctx_reg(3, CTX_RING_BASE_LO), 32'h0000_1200, '1, "locked RING_BASE_LO");
  apb_check(ctx_reg(3, CTX_RING_SIZE), 32'h3, '1, "locked RING_SIZE");
  apb_check(ctx_reg(3, CTX_STATUS), 32'd1, 32'h3, "state RUN");
  apb_write(ctx_reg(3, CTX_CONTROL), 32'h5, 4'hF, 1'b1);
  apb_check(ctx_reg(3, CTX_CONTROL), 32'h1, '1, "refused RESET changes nothing");
  apb_write(ctx_reg(3, CTX_CONTROL), 32'h0, 4'h0);
  apb_check(ctx_reg(3, CTX_CONTROL), 32'h1, '1, "CONTROL write without strobe");
  apb_write(ctx_reg(3, CTX_CONTROL), 32'h0);
  poll(ctx_reg(3, CTX_STATUS), 32'd0, 32'h3, 100, "state IDLE later ENABLE clear");
  apb_write(ctx_reg(3, CTX_RING_BASE_LO), 32'h0000_3400);
  apb_check(ctx_reg(3, CTX_RING_BASE_LO), 32'h0000_3400, '1, "unlocked RING_BASE_LO");

  // W1S bits read as zero
  apb_write(ctx_reg(3, CTX_CONTROL), 32'h8);
  apb_check(ctx_reg(3, CTX_CONTROL), 32'h0, '1, "W1S reads zero");
  apb_check(ctx_reg(3, CTX_STATUS), 32'h10, 32'h13, "commit pending");

  // Byte strobes
  apb_write(REG_STREAM_WATCHDOG, 32'd0);
  apb_write(REG_STREAM_WATCHDOG, 32'hFFFF_FFFF, 4'b0101);
  apb_check(REG_STREAM_WATCHDOG, 32'h00FF_00FF, '1, "PSTRB 0101");
  apb_write(REG_STREAM_WATCHDOG, 32'h1234_5678, 4'b1000);
  apb_check(REG_STREAM_WATCHDOG, 32'h12FF_00FF, '1, "PSTRB 1000");
  apb_write(ctx_reg(1, 8'hA4), 32'hAAAA_AAAA);
  apb_write(ctx_reg(1, 8'hA4), 32'h5555_5555, 4'b0110);
  apb_check(ctx_reg(1, 8'hA4), 32'hAA55_55AA, '1, "PSTRB 0110");
  apb_write(ctx_reg(1, CTX_QUOTA), 32'h0000_0000);
  apb_write(ctx_reg(1, CTX_QUOTA), 32'hFFFF_FFFF, 4'b0100);
  apb_check(ctx_reg(1, CTX_QUOTA), 32'h001F_0000, '1, "PSTRB on QUOTA");
  apb_write(ctx_reg(1, CTX_RING_SIZE), 32'h7, 4'b1110);
  apb_check(ctx_reg(1, CTX_RING_SIZE), 32'h1, '1, "RING_SIZE without strobe");
  apb_write(ctx_reg(1, CTX_FENCE_ADDR_LO), 32'h0);
  apb_write(ctx_reg(1, CTX_FENCE_ADDR_LO), 32'h1234_5678, 4'b0011);
  apb_check(ctx_reg(1, CTX_FENCE_ADDR_LO), 32'h0000_5678, '1, "PSTRB on FENCE_ADDR_LO");

  block_reset(3);
endtask

// Parallax counts of completed scatter jobs
task automatic pulse_counts(input int c, input logic [31:0] saturated, input logic [31:0] near);
  @(negedge clk);
  count_valid = 1'b1;
  count_ctx = CTX_W'(c);
  count_saturated = saturated;
  count_near = near;
  @(negedge clk);
  count_valid = 1'b0;
  count_saturated = $urandom;
  count_near = $urandom;
endtask

task automatic check_counts(input logic [31:0] saturated[NUM_CTX], input logic [31:0] near[NUM_CTX],
                            input string what);
  for (int c = 0; c < NUM_CTX; c++) begin
    apb_check(ctx_reg(c, CTX_PARALLAX_SATURATED), saturated[c], '1, {what, ": PARALLAX_SATURATED"});
    apb_check(ctx_reg(c, CTX_PARALLAX_NEAR), near[c], '1, {what, ": PARALLAX_NEAR"});
  end
endtask

task automatic test_parallax_counts();
  logic [31:0] saturated[NUM_CTX];
  logic [31:0] near[NUM_CTX];
  for (int c = 0; c < NUM_CTX; c++) begin
    saturated[c] = '0;
    near[c] = '0;
  end

  // Back-to-back pulses of several contexts, then values that wrap
  for (int n = 0; n < 40; n++) begin
    int c;
    logic [31:0] add_saturated;
    logic [31:0] add_near;
    c = random_range(0, NUM_CTX - 1);
    add_saturated = 32'(random_range(0, 72900));
    add_near = (n % 3 == 0) ? 32'd0 : 32'(random_range(0, 72900));
    pulse_counts(c, add_saturated, add_near);
    saturated[c] += add_saturated;
    near[c] += add_near;
  end
  check_counts(saturated, near, "sums");
  pulse_counts(5, 32'hFFFF_FFFF - saturated[5] + 32'd3, 32'hFFFF_FFFF - near[5] + 32'd1);
  saturated[5] = 32'd2;
  near[5] = 32'd0;
  check_counts(saturated, near, "wrap");

  // RESET clears only its own context
  apb_write(ctx_reg(2, CTX_CONTROL), 32'h4);
  saturated[2] = '0;
  near[2] = '0;
  check_counts(saturated, near, "RESET of context 2");

  // Reports of a stopping or stopped context are dropped
  apb_write(ctx_reg(6, CTX_CONTROL), 32'h2);
  pulse_counts(6, 32'd5, 32'd6);
  wait_stopped(6, 200, "abort of an idle context");
  pulse_counts(6, 32'd7, 32'd8);
  check_counts(saturated, near, "reports while stopping and stopped");
  apb_write(ctx_reg(6, CTX_CONTROL), 32'h4);
  pulse_counts(6, 32'd9, 32'd10);
  saturated[6] = 32'd9;
  near[6] = 32'd10;
  check_counts(saturated, near, "RESET of a stopped context, then a report");

  block_reset(3);
  for (int c = 0; c < NUM_CTX; c++) begin
    saturated[c] = '0;
    near[c] = '0;
  end
  check_counts(saturated, near, "block reset");
endtask

// Events, W1C, interrupt summary and o_irq
task automatic check_irq(input logic expected, input string what);
  idle(2);
  if (irq !== expected) fail($sformatf("o_irq %b, expected %b: %s", irq, expected, what));
endtask

task automatic test_events_and_irq();
  pulse_miss(2);
  pulse_miss(2);
  apb_check(ctx_reg(2, CTX_MISS_COUNT), 32'd2, '1, "MISS_COUNT");
  apb_check(ctx_reg(2, CTX_EVENT), 32'h8, '1, "EVENT.MISS");
  apb_check(ctx_reg(3, CTX_EVENT), 32'h0, '1, "other context's EVENT");
  apb_check(REG_IRQ_STATUS, 32'h0, '1, "summary without enable");
  apb_write(ctx_reg(2, CTX_EVENT_ENABLE), 32'h8);
  apb_check(REG_IRQ_STATUS, 32'h4, '1, "summary bit 2");
  check_irq(1'b0, "IRQ_ENABLE clear");
  apb_write(REG_IRQ_ENABLE, 32'h4);
  check_irq(1'b1, "summary enabled");

  // W1C with its strobe low clears nothing
  apb_write(ctx_reg(2, CTX_EVENT), 32'h8, 4'b1110);
  apb_check(ctx_reg(2, CTX_EVENT), 32'h8, '1, "W1C without strobe");
  apb_write(ctx_reg(2, CTX_EVENT), 32'h7);
  apb_check(ctx_reg(2, CTX_EVENT), 32'h8, '1, "W1C of other bits");
  apb_write(ctx_reg(2, CTX_EVENT), 32'h8);
  apb_check(ctx_reg(2, CTX_EVENT), 32'h0, '1, "W1C");
  check_irq(1'b0, "event cleared");

  // A new event in the cycle of the W1C write wins. The miss report takes a cycle to reach
  // EVENT, so it is given in the setup phase.
  fork
    apb_write(ctx_reg(2, CTX_EVENT), 32'h8);
    begin
      miss_valid <= 1'b1;
      miss_ctx   <= 3'd2;
      @(posedge clk);
      miss_valid <= 1'b0;
    end
  join
  idle(2);
  apb_check(ctx_reg(2, CTX_EVENT), 32'h8, '1, "event wins over W1C");
  apb_check(ctx_reg(2, CTX_MISS_COUNT), 32'd3, '1, "MISS_COUNT");
  check_irq(1'b1, "event kept");
  apb_write(ctx_reg(2, CTX_EVENT), 32'hF);
  apb_write(REG_IRQ_ENABLE, 32'h0);

  // Global interrupt bits
  watchdog_event <= 1'b1;
  @(posedge clk);
  watchdog_event <= 1'b0;
  protocol_error <= 1'b1;
  @(posedge clk);
  protocol_error <= 1'b0;
  apb_check(REG_IRQ_STATUS, 32'h300, '1, "IRQ_STATUS global bits");
  check_irq(1'b0, "global bits disabled");
  apb_write(REG_IRQ_ENABLE, 32'h200);
  check_irq(1'b1, "AXI_PROTOCOL enabled");
  apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0001);
  apb_check(REG_IRQ_STATUS, 32'h300, '1, "IRQ_STATUS W1C without strobe");
  fork
    apb_write(REG_IRQ_STATUS, 32'h200);
    begin
      @(posedge clk);
      protocol_error <= 1'b1;
      @(posedge clk);
      protocol_error <= 1'b0;
    end
  join
  apb_check(REG_IRQ_STATUS, 32'h300, '1, "event wins over IRQ_STATUS W1C");
  apb_write(REG_IRQ_STATUS, 32'h100);
  apb_check(REG_IRQ_STATUS, 32'h200, '1, "W1C of STREAM_WATCHDOG");
  apb_write(REG_IRQ_STATUS, 32'h200);
  apb_check(REG_IRQ_STATUS, 32'h000, '1, "W1C of AXI_PROTOCOL");
  check_irq(1'b0, "global bits cleared");
  apb_write(REG_IRQ_ENABLE, 32'h0);
endtask

// Shadow copy, commit flag and the active copy
task automatic cfg_load_pulse(input int c);
  tb_cfg_load[c] <= 1'b1;
  @(posedge clk);
  tb_cfg_load[c] <= 1'b0;
endtask

task automatic test_shadow_commit();
  localparam int C = 5;
  localparam int COMMIT_WAIT = 1024;
  ctx_cfg_t expected;
  logic [31:0] value;

  expected = cfg_reset();
  apb_write(ctx_reg(C, CTX_CLASS), 32'h3);
  expected.deadline_class = 1'b1;
  expected.bucket_enable  = 1'b1;
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h5A);
  expected.weight = 8'h5A;
  apb_write(ctx_reg(C, CTX_QUOTA), 32'h0005_0007);
  expected.read_quota  = 6'd7;
  expected.write_quota = 5'd5;
  apb_write(ctx_reg(C, CTX_BUCKET_RATE), 32'h1234);
  expected.bucket_rate = 16'h1234;
  apb_write(ctx_reg(C, CTX_BUCKET_DEPTH), 32'hAB_CDEF);
  expected.bucket_depth = 24'hAB_CDEF;
  apb_write(ctx_reg(C, CTX_SAVE_BASE_LO), 32'h1234_5600);
  apb_write(ctx_reg(C, CTX_SAVE_BASE_HI), 32'h9A);
  expected.save_base = 40'h9A_1234_5600;
  apb_write(ctx_reg(C, CTX_FLOW_THRESHOLD), 32'h4321);
  expected.flow_threshold = 16'h4321;
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    value = $urandom;
    apb_write(ctx_reg(C, 8'(int'(CTX_WINDOW) + 16 * w)), value);
    expected.windows[w].base[31:0] = {value[31:8], 8'h00};
    value = $urandom;
    apb_write(ctx_reg(C, 8'(int'(CTX_WINDOW) + 16 * w + 4)), value);
    expected.windows[w].base[39:32] = value[7:0];
    expected.windows[w].read_enable = value[16];
    expected.windows[w].write_enable = value[17];
    value = $urandom;
    apb_write(ctx_reg(C, 8'(int'(CTX_WINDOW) + 16 * w + 8)), value);
    expected.windows[w].limit[31:0] = {value[31:8], 8'hFF};
    value = $urandom;
    apb_write(ctx_reg(C, 8'(int'(CTX_WINDOW) + 16 * w + 12)), value);
    expected.windows[w].limit[39:32] = value[7:0];
  end
  for (int i = 0; i < H_COEFFS; i++) begin
    value = $urandom;
    apb_write(ctx_reg(C, 8'(int'(CTX_HOMOGRAPHY) + 4 * i)), value);
    expected.homography[i] = value;
  end

  // Nothing moves without a commit
  cfg_load_pulse(C);
  idle(1);
  if (ctx_cfg[C] != cfg_reset()) fail("active copy changed without a commit");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h0, 32'h10, "no commit pending");
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  apb_check(ctx_reg(C, CTX_STATUS), 32'h10, 32'h10, "commit pending");
  idle(3);
  if (ctx_cfg[C] != cfg_reset()) fail("active copy changed prior cfg_load");
  cfg_load_pulse(C - 1);
  idle(1);
  if (ctx_cfg[C] != cfg_reset()) fail("active copy changed on another context's load");
  cfg_load_pulse(C);
  idle(1);
  if (ctx_cfg[C] != expected) fail("active copy later commit and cfg_load");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h0, 32'h10, "commit taken");

  // COMMIT in the cycle of a cfg_load is kept for the next load
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h77);
  fork
    apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
    begin
      @(posedge clk);
      tb_cfg_load[C] <= 1'b1;
      @(posedge clk);
      tb_cfg_load[C] <= 1'b0;
    end
  join
  idle(1);
  if (ctx_cfg[C].weight != 8'h5A) fail("load in the COMMIT cycle took the commit");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h10, 32'h10, "commit still pending");
  cfg_load_pulse(C);
  idle(1);
  if (ctx_cfg[C].weight != 8'h77) fail("commit not taken by the next load");

  // A second COMMIT in the cycle of the load that takes the first stays pending
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h66);
  fork
    apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
    begin
      @(posedge clk);
      tb_cfg_load[C] <= 1'b1;
      @(posedge clk);
      tb_cfg_load[C] <= 1'b0;
    end
  join
  idle(1);
  if (ctx_cfg[C].weight != 8'h66) fail("pending commit not taken by the load");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h10, 32'h10, "second COMMIT kept");
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h77);
  cfg_load_pulse(C);
  idle(1);
  if (ctx_cfg[C].weight != 8'h77) fail("second commit not taken");

  // A shadow write in the cycle of the load waits for the next commit
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  fork
    apb_write(ctx_reg(C, CTX_WEIGHT), 32'h33);
    begin
      @(posedge clk);
      tb_cfg_load[C] <= 1'b1;
      @(posedge clk);
      tb_cfg_load[C] <= 1'b0;
    end
  join
  idle(1);
  if (ctx_cfg[C].weight != 8'h77) fail("shadow write in the load cycle reached the active copy");
  apb_check(ctx_reg(C, CTX_WEIGHT), 32'h33, '1, "shadow read");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h0, 32'h10, "commit consumed");
  cfg_load_pulse(C);
  idle(1);
  if (ctx_cfg[C].weight != 8'h77) fail("load without commit");

  // A context reset loads the active copy at once
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h44);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h4);
  idle(1);
  if (ctx_cfg[C].weight != 8'h44) fail("RESET did not load the active copy");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h0, 32'h10, "RESET clears the commit flag");
  apb_check(ctx_reg(C, CTX_WEIGHT), 32'h44, '1, "RESET keeps the shadow copy");

  // Without cfg_load a commit loads 1,024 cycles after the access phase of its COMMIT
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h21);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  repeat (COMMIT_WAIT - 1) @(posedge clk);
  #1;
  if (ctx_cfg[C].weight != 8'h44) fail("commit loaded before its wait ended");
  @(posedge clk);
  #1;
  if (ctx_cfg[C].weight != 8'h21) fail("commit not loaded at the end of its wait");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h0, 32'h10, "commit taken by the wait");

  // A second COMMIT during the wait does not restart it, and the load takes both
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h22);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  idle(400);
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h23);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  repeat (COMMIT_WAIT - 405) @(posedge clk);
  #1;
  if (ctx_cfg[C].weight != 8'h21) fail("second COMMIT: loaded early");
  @(posedge clk);
  #1;
  if (ctx_cfg[C].weight != 8'h23) fail("second COMMIT restarted the wait");

  // A COMMIT in the cycle in which the wait ends starts a new wait
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h24);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  repeat (COMMIT_WAIT - 2) @(posedge clk);
  #1;
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h8);
  if (ctx_cfg[C].weight != 8'h24) fail("wait did not end with the COMMIT");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h10, 32'h10, "COMMIT at the end of the wait kept");
  apb_write(ctx_reg(C, CTX_WEIGHT), 32'h25);
  repeat (COMMIT_WAIT - 5) @(posedge clk);
  #1;
  if (ctx_cfg[C].weight != 8'h24) fail("new wait ended early");
  @(posedge clk);
  #1;
  if (ctx_cfg[C].weight != 8'h25) fail("new wait did not load");
endtask
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
