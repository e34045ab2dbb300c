// Job scenarios of tb_asw_cmd: rings, fences, pause, abort, faults and resets
// Testbench processes update queues, counters and models with blocking assignments inside clocked
// blocks, and helpers read a few fields of wider values.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */

always @(posedge clk) begin
  if (rd_req_valid && rd_req_ready) reads_seen[rd_req.ctx]++;
  if (wr_req_valid && wr_req_ready) writes_seen[wr_req.ctx]++;
  if (wr_cpl_valid) write_done_cycle[wr_cpl.ctx] = int'(cycle);
end

function automatic words_t with_flags(input words_t words, input bit wait_enable,
                                      input int wait_value, input bit signal, input bit irq_flag);
  words[0][4] = wait_enable;
  words[0][5] = signal;
  words[0][6] = irq_flag;
  words[1] = 32'(wait_value);
  return words;
endfunction

task automatic enable_context(input int c);
  apb_write(ctx_reg(c, CTX_CONTROL), 32'h1);
endtask

task automatic reset_context(input int c);
  apb_write(ctx_reg(c, CTX_CONTROL), 32'h4);
  clear_model(c);
endtask

task automatic check_fences(input int c);
  int start;
  logic [31:0] fence_value;
  start = int'(cycle);
  while (fence_written[c] != signal_count[c] && int'(cycle) - start < 5000) idle(10);
  apb_check(ctx_reg(c, CTX_FENCE), 32'(signal_count[c]), '1, $sformatf("ctx %0d FENCE", c));
  if (signal_count[c] != 0) begin
    start = int'(cycle);
    do begin
      idle(10);
      fence_value = u_engine.read_word(fence_address[c]);
    end while (fence_value != 32'(signal_count[c]) && int'(cycle) - start < 2000);
    if (fence_value != 32'(signal_count[c])) begin
      fail($sformatf("ctx %0d fence in memory %0d, expected %0d", c, fence_value, signal_count[c]));
    end
  end
endtask

// Random jobs on three contexts with waits on earlier signals, across a wrapping ring
task automatic run_random_jobs(input int contexts[$], input int count, input bit irq_events);
  int irq_jobs[NUM_CTX];
  foreach (contexts[i]) irq_jobs[contexts[i]] = 0;
  for (int n = 0; n < count; n++) begin
    foreach (contexts[i]) begin
      int c;
      words_t words;
      bit signal;
      bit irq_flag;
      bit wait_flag;
      int wait_value;
      c = contexts[i];
      signal = random_range(0, 1) == 1;
      irq_flag = irq_events && signal && random_range(0, 1) == 1;
      wait_flag = signal_count[c] != 0 && random_range(0, 9) < 4;
      wait_value = wait_flag ?
          random_range(signal_count[c] > 2 ? signal_count[c] - 2 : 0, signal_count[c]) : 0;
      words = with_flags(random_descriptor(random_type()), wait_flag, wait_value, signal, irq_flag);
      if (irq_flag) irq_jobs[c]++;
      wait_ring_room(c);
      submit(c, words);
      if (random_range(0, 2) != 0 || n == count - 1) doorbell(c);
    end
  end
  foreach (contexts[i]) begin
    int c;
    c = contexts[i];
    wait_jobs_done(c, 200000);
    check_fences(c);
    apb_check(ctx_reg(c, CTX_RING_HEAD), 32'(submitted[c] % (1 << RING_LOG2)), '1, "RING_HEAD");
    if (irq_events) begin
      apb_check(ctx_reg(c, CTX_EVENT), irq_jobs[c] != 0 ? 32'h1 : 32'h0, 32'h1, "EVENT.FENCE");
    end
  end
endtask

task automatic test_jobs_and_fences();
  int contexts[$];
  contexts = '{0, 1, 2};
  apb_write(REG_CONTROL, 32'h1);
  setup_context(0, RING_LOG2, 0);
  setup_context(1, RING_LOG2, 3);
  setup_context(2, RING_LOG2, 7);
  foreach (contexts[i]) begin
    apb_write(ctx_reg(contexts[i], CTX_EVENT_ENABLE), 32'h1);
    enable_context(contexts[i]);
  end
  apb_write(REG_IRQ_ENABLE, 32'h7);

  // Jobs long enough against the fetch latency that units of one context overlap
  job_latency_min = 50;
  job_latency_max = 400;
  run_random_jobs(contexts, 24, 1'b1);
  job_latency_min = 5;
  job_latency_max = 60;
  idle(20);
  apb_check(REG_IRQ_STATUS, 32'h0, 32'h8, "no summary for a context without events");
  if (!irq) fail("o_irq low with FENCE events enabled");
  foreach (contexts[i]) begin
    apb_check(ctx_reg(contexts[i], CTX_STATUS), 32'h1, 32'h113, "RUN, idle, no commit");
    apb_write(ctx_reg(contexts[i], CTX_EVENT), 32'hF);
  end
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_check(REG_STATUS, 32'h1, '1, "block idle");
  foreach (contexts[i]) begin
    apb_write(ctx_reg(contexts[i], CTX_CONTROL), 32'h0);
    poll(ctx_reg(contexts[i], CTX_STATUS), 32'h0, 32'h3, 200, "IDLE after disable");
    reset_context(contexts[i]);
  end
  $display("[%0d] jobs and fences: %0d fence writes, %0d signals finished out of order", cycle,
           fence_writes_seen, out_of_order_signals);
  if ($countones(UNITS) > 1 && out_of_order_signals == 0) begin
    fail("no job finished ahead of an earlier signal");
  end
endtask

task automatic pause_offers(input int c);
  pause_watch[c] = 1'b1;
  for (int u = 0; u < NUM_UNITS; u++) pause_allowed[u][c] = job_info[u][c].valid;
endtask

// Clearing ENABLE pauses a context without dropping its jobs
task automatic test_pause();
  localparam int C = 3;
  int reads;
  setup_context(C, RING_LOG2, 1);
  job_latency_min = 40;
  job_latency_max = 80;
  for (int n = 0; n < 6; n++) begin
    submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b0));
  end
  doorbell(C);
  enable_context(C);
  while (jobs_started[C] < 2) idle(5);

  // Jobs offered before the pause may still start; nothing new is fetched or offered
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h0);
  idle(2);
  pause_offers(C);
  reads = reads_seen[C];
  idle(400);
  if (reads_seen[C] != reads) fail("a descriptor was fetched while the context was paused");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h101, 32'h103, "paused context stays RUN");
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h4, 4'hF, 1'b1);

  // The global enable pauses every context as well
  apb_write(REG_CONTROL, 32'h0);
  enable_context(C);
  idle(2);
  pause_offers(C);
  reads = reads_seen[C];
  idle(300);
  if (reads_seen[C] != reads) fail("a descriptor was fetched while the block was disabled");
  pause_watch[C] = 1'b0;
  apb_write(REG_CONTROL, 32'h1);
  wait_jobs_done(C, 50000);
  check_fences(C);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h0);
  poll(ctx_reg(C, CTX_STATUS), 32'h0, 32'h103, 500, "IDLE after the paused jobs");
  job_latency_min = 5;
  job_latency_max = 60;
endtask

// ABORT with jobs queued and running, while another context keeps going
task automatic test_abort_running();
  localparam int C = 4;
  localparam int OTHER = 5;
  localparam int SIZE_LOG2 = 4;
  int prefix_before;
  int prefix_after;
  int started;
  logic [31:0] value;

  setup_context(C, SIZE_LOG2, 2);
  setup_context(OTHER, RING_LOG2, 5);
  u_engine.latency_min = 60;
  u_engine.latency_max = 120;
  job_latency_min = 100;
  job_latency_max = 300;
  for (int n = 0; n < 12; n++) begin
    submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, n % 2 == 0, 1'b0), 1'b1,
           SIZE_LOG2);
  end
  doorbell(C, SIZE_LOG2);
  enable_context(C);
  for (int n = 0; n < 6; n++)
    submit(OTHER, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b0));
  doorbell(OTHER);
  enable_context(OTHER);
  while (jobs_started[C] < 3) idle(5);

  prefix_before = signal_prefix(C);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h3);
  apb_check(ctx_reg(C, CTX_STATUS), 32'h2, 32'h3, "STOPPING right after ABORT");
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h4, 4'hF, 1'b1);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h3);
  wait_stopped(C, 2000, "STOPPED after ABORT");
  prefix_after = signal_prefix(C);
  started = jobs_started[C];
  apb_check(ctx_reg(C, CTX_EVENT), 32'h4, 32'hF, "EVENT.STOPPED only");
  apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'h0, '1, "no fault on ABORT");
  apb_read(ctx_reg(C, CTX_FENCE), value);
  if (int'(value) < prefix_before || int'(value) > prefix_after) begin
    fail($sformatf("FENCE %0d after ABORT outside %0d..%0d", value, prefix_before, prefix_after));
  end
  apb_read(ctx_reg(C, CTX_RING_HEAD), value);
  if (int'(value) < started || int'(value) > started + NUM_UNITS) begin
    fail($sformatf("RING_HEAD %0d after ABORT with %0d jobs started", value, started));
  end
  idle(600);
  if (jobs_started[C] != started) fail("a job of a stopped context started");

  wait_jobs_done(OTHER, 50000);
  check_fences(OTHER);

  // RESET clears the context, and a doorbell right after it is kept
  reset_context(C);
  for (int n = 0; n < 3; n++) begin
    submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b1), 1'b1, SIZE_LOG2);
  end
  doorbell(C, SIZE_LOG2);
  apb_check(ctx_reg(C, CTX_RING_TAIL), 32'd3, '1, "doorbell after RESET");
  apb_check(ctx_reg(C, CTX_RING_HEAD), 32'd0, '1, "RING_HEAD after RESET");
  apb_check(ctx_reg(C, CTX_FENCE), 32'd0, '1, "FENCE after RESET");
  apb_check(ctx_reg(C, CTX_STATUS), 32'h0, 32'h3, "IDLE after RESET");
  apb_check(ctx_reg(C, CTX_EVENT), 32'h0, '1, "EVENT after RESET");
  apb_check(ctx_reg(C, CTX_CONTROL), 32'h0, '1, "ENABLE after RESET");
  value = 32'(reads_seen[C]);
  idle(200);
  if (reads_seen[C] != int'(value)) fail("fetch before ENABLE after RESET");
  apb_write(ctx_reg(C, CTX_EVENT_ENABLE), 32'h1);
  enable_context(C);
  wait_jobs_done(C, 50000);
  check_fences(C);
  apb_check(ctx_reg(C, CTX_EVENT), 32'h1, 32'hF, "EVENT.FENCE after the re-run");

  u_engine.latency_min = 4;
  u_engine.latency_max = 40;
  job_latency_min = 5;
  job_latency_max = 60;
  for (int c = C; c <= OTHER; c++) begin
    apb_write(ctx_reg(c, CTX_CONTROL), 32'h2);
    wait_stopped(c, 2000, "STOPPED");
    reset_context(c);
  end
endtask

// ABORT while a descriptor read, and then a fence write, is in flight
task automatic test_abort_in_flight();
  localparam int C = 6;
  int reads;
  int writes;
  int stopped_cycle;
  logic [31:0] status;

  setup_context(C, RING_LOG2, 4);
  u_engine.latency_min = 150;
  u_engine.latency_max = 150;
  submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b1), 1'b0);
  doorbell(C);
  reads = reads_seen[C];
  enable_context(C);
  while (reads_seen[C] == reads) @(posedge clk);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h3);
  idle(40);
  apb_check(ctx_reg(C, CTX_STATUS), 32'h2, 32'h3, "STOPPING while the read is in flight");
  wait_stopped(C, 1000, "STOPPED after the read");
  apb_check(ctx_reg(C, CTX_RING_HEAD), 32'h0, '1, "RING_HEAD stays at the read descriptor");
  if (jobs_started[C] != 0) fail("a job of an aborted read started");
  reset_context(C);

  // The fence write goes out, then the context stops before it is acknowledged
  setup_context(C, RING_LOG2, 4);
  apb_write(ctx_reg(C, CTX_EVENT_ENABLE), 32'hF);
  submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b1));
  doorbell(C);
  writes = writes_seen[C];
  enable_context(C);
  while (writes_seen[C] == writes) @(posedge clk);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h3);
  apb_check(ctx_reg(C, CTX_FENCE), 32'h1, '1, "FENCE counted before the ABORT");
  forever begin
    apb_read(ctx_reg(C, CTX_STATUS), status);
    if (status[1:0] == 2'd3) break;
  end
  stopped_cycle = int'(cycle);
  if (write_done_cycle[C] > stopped_cycle) fail("STOPPED before the fence write completed");
  apb_check(ctx_reg(C, CTX_EVENT), 32'h4, 32'hF, "no EVENT.FENCE for a discarded write");
  reset_context(C);
  u_engine.latency_min = 4;
  u_engine.latency_max = 40;
endtask

// ABORT and a fault together, a fault while stopping, a fault in IDLE
task automatic fault_pulse(input int c, input fault_cause_e cause, input addr_t addr);
  tb_fault_valid <= 1'b1;
  tb_fault <= '{ctx: CTX_W'(c), cause: cause, addr: addr};
  @(posedge clk);
  tb_fault_valid <= 1'b0;
endtask

task automatic test_abort_and_fault();
  localparam int C = 7;
  setup_context(C);
  enable_context(C);
  fork
    apb_write(ctx_reg(C, CTX_CONTROL), 32'h3);
    begin
      @(posedge clk);
      fault_pulse(C, FAULT_WINDOW_WR, 40'h12_3456_7880);
    end
  join
  wait_stopped(C, 200, "STOPPED after ABORT and fault");
  apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'd2, '1, "fault with ABORT recorded");
  apb_check(ctx_reg(C, CTX_FAULT_ADDR_LO), 32'h3456_7880, '1, "FAULT_ADDR_LO");
  apb_check(ctx_reg(C, CTX_FAULT_ADDR_HI), 32'h12, '1, "FAULT_ADDR_HI");
  apb_check(ctx_reg(C, CTX_EVENT), 32'h6, 32'hF, "EVENT.FAULT and STOPPED");
  reset_context(C);
  apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'd0, '1, "RESET clears FAULT_CAUSE");
  apb_check(ctx_reg(C, CTX_FAULT_ADDR_LO), 32'd0, '1, "RESET clears FAULT_ADDR");

  // A fault while stopping after an ABORT is the first one; the next is not recorded
  enable_context(C);
  apb_write(ctx_reg(C, CTX_CONTROL), 32'h3);
  fault_pulse(C, FAULT_WINDOW_RD, 40'h00_0000_1000);
  fault_pulse(C, FAULT_RESP_WR, 40'h00_0000_2000);
  wait_stopped(C, 200, "STOPPED");
  apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'd1, '1, "first fault while stopping");
  apb_check(ctx_reg(C, CTX_FAULT_ADDR_LO), 32'h1000, '1, "first fault address");
  reset_context(C);

  // A fault in IDLE stops the context as well
  fault_pulse(C, FAULT_RESP_RD, 40'h00_0000_3000);
  wait_stopped(C, 200, "STOPPED after a fault in IDLE");
  apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'd3, '1, "fault in IDLE");
  if (stop[C] !== 1'b1) fail("o_stop low in STOPPED");
  reset_context(C);
  idle(1);
  if (stop[C] !== 1'b0) fail("o_stop high after RESET");
endtask

// Malformed descriptors: cause, address and RING_HEAD
typedef struct {
  string        name;
  words_t       words;
  fault_cause_e cause;
} malformed_t;

function automatic fault_cause_e type_cause(input words_t words, input fault_cause_e cause);
  return type_present(int'(words[0][3:0])) ? cause : FAULT_DESC_TYPE;
endfunction

task automatic add_case(ref malformed_t cases[$], input string name, input words_t words,
                        input fault_cause_e cause);
  malformed_t entry;
  entry.name  = name;
  entry.words = words;
  entry.cause = cause;
  cases.push_back(entry);
endtask

task automatic test_malformed();
  localparam int C = 1;
  malformed_t cases[$];
  words_t words;
  int width;
  int bad_rows[4] = '{0, 12, 72, 127};
  int bad_phases[3] = '{257, -257, 511};

  words = random_descriptor(4);
  words[0][3:0] = 4'd0;
  add_case(cases, "type 0", words, FAULT_DESC_TYPE);
  words[0][3:0] = 4'd6;
  add_case(cases, "type 6", words, FAULT_DESC_TYPE);
  words[0][3:0] = 4'd15;
  add_case(cases, "type 15", words, FAULT_DESC_TYPE);
  words = random_descriptor(4);
  words[9][2] = 1'b1;
  words[9][14:8] = 7'd16;
  add_case(cases, "stream target without a stream path", words, FAULT_DESC_TYPE);
  for (int t = 1; t <= 5; t++) begin
    if (!type_present(t))
      add_case(cases, $sformatf("type %0d not built", t), random_descriptor(t), FAULT_DESC_TYPE);
  end

  // Warp
  words = random_descriptor(4);
  words[10][7:0] = 8'h40;
  add_case(cases, "warp source base", words, type_cause(words, FAULT_DESC_ALIGN));
  words = random_descriptor(4);
  words[18] = words[18] + 32'h10;
  add_case(cases, "warp output pitch alignment", words, type_cause(words, FAULT_DESC_ALIGN));
  words = random_descriptor(4);
  words[9][1] = 1'b1;
  words[13][7:0] = 8'h04;
  words[15] = 32'h3;
  add_case(cases, "zero field leaves the field unchecked", words, type_cause(words, FAULT_NONE));
  words = random_descriptor(4);
  words[8][11:0] = 12'd7;
  add_case(cases, "warp width 7", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(4);
  words[8][27:16] = 12'd2161;
  add_case(cases, "warp height 2161", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(4);
  words[8][27:16] = 12'd2160;
  words[9][14:8] = 7'd64;
  add_case(cases, "warp at its largest", words, type_cause(words, FAULT_NONE));
  foreach (bad_rows[i]) begin
    words = random_descriptor(4);
    words[9][14:8] = 7'(bad_rows[i]);
    add_case(cases, $sformatf("warp strip rows %0d", bad_rows[i]), words, type_cause(
             words, FAULT_DESC_SIZE));
  end
  words = random_descriptor(4);
  width = int'(words[8][11:0]);
  words[12] = 32'(ceil_div(width, 8) * 256 - 256);
  add_case(cases, "warp source pitch short", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(4);
  width = int'(words[8][11:0]);
  words[18] = 32'((width * 4 - 1) / 256 * 256);
  add_case(cases, "warp output pitch short", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(4);
  words[18] = 32'hFFFF_FF00;
  add_case(cases, "warp output pitch large", words, type_cause(words, FAULT_NONE));
  words = random_descriptor(4);
  words[8][11:0] = 12'd4;
  words[16][7:0] = 8'h80;
  add_case(cases, "alignment ahead of size", words, type_cause(words, FAULT_DESC_ALIGN));

  // Scatter
  foreach (bad_phases[i]) begin
    words = random_descriptor(3);
    words[9][9:0] = 10'(bad_phases[i]);
    add_case(cases, $sformatf("scatter phase %0d", bad_phases[i]), words, type_cause(
             words, FAULT_DESC_SIZE));
  end
  words = random_descriptor(3);
  words[9][9:0] = 10'(-256);
  add_case(cases, "scatter phase -256", words, type_cause(words, FAULT_NONE));
  words = random_descriptor(3);
  words[8][8:0] = 9'd271;
  add_case(cases, "scatter 271 blocks wide", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(3);
  words[8][24:16] = 9'd0;
  add_case(cases, "scatter 0 blocks high", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(3);
  words[9][16] = 1'b0;
  words[13][7:0] = 8'h02;
  words[15] = 32'h0;
  add_case(cases, "scatter depth unchecked when off", words, type_cause(words, FAULT_NONE));
  words = random_descriptor(3);
  words[9][16] = 1'b1;
  words[15] = 32'h0;
  add_case(cases, "scatter depth pitch short", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(3);
  words[9][16] = 1'b0;
  words[9][17] = 1'b1;
  add_case(cases, "scatter parallax without depth", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(3);
  words[9][18:16] = 3'b011;
  words[10][7:0] = 8'h40;
  words[12] = 32'h0;
  add_case(cases, "scatter source unchecked with parallax and no motion", words, type_cause(
           words, FAULT_NONE));
  words[9][18] = 1'b1;
  add_case(cases, "scatter source checked with parallax and motion", words, type_cause(
           words, FAULT_DESC_ALIGN));

  // Depth
  words = random_descriptor(5);
  words[8][11:0] = 12'd7;
  add_case(cases, "depth width 7", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(5);
  words[8][27:16] = 12'd2161;
  add_case(cases, "depth height 2161", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(5);
  words[8] = {4'h0, 12'd2160, 4'h0, 12'd2160};
  words[12] = 32'(270 * (words[9][0] ? 256 : 128));
  words[15] = 32'd768;
  add_case(cases, "depth at its largest", words, type_cause(words, FAULT_NONE));
  words = random_descriptor(5);
  words[8] = {4'h0, 12'd8, 4'h0, 12'd8};
  words[12] = 32'd256;
  words[15] = 32'd256;
  add_case(cases, "depth at its smallest", words, type_cause(words, FAULT_NONE));
  words = random_descriptor(5);
  words[13][7:0] = 8'h10;
  add_case(cases, "depth block base", words, type_cause(words, FAULT_DESC_ALIGN));
  words = random_descriptor(5);
  words[12] = words[12] + 32'h80;
  add_case(cases, "depth source pitch alignment", words, type_cause(words, FAULT_DESC_ALIGN));
  words = random_descriptor(5);
  words[9][0] = 1'b1;
  width = int'(words[8][11:0]);
  words[12] = 32'((ceil_div(width, 8) * 256 - 1) / 256 * 256);
  add_case(cases, "depth D32F source pitch short", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(5);
  words[9][0] = 1'b0;
  words[8][11:0] = 12'd2160;
  words[12] = 32'd34560;
  words[15] = 32'd768;
  add_case(cases, "depth D16 source pitch exact", words, type_cause(words, FAULT_NONE));
  words[9][0] = 1'b1;
  add_case(cases, "depth D32F with a D16 pitch", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(5);
  width = int'(words[8][11:0]);
  words[15] = 32'((ceil_div(width, 8) * 2 - 1) / 256 * 256);
  add_case(cases, "depth block pitch short", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(5);
  words[11] = 32'hFFFF_FF12;
  words[14] = 32'hFFFF_FF34;
  words[16] = 32'h0000_0001;
  words[17] = 32'hFFFF_FFFF;
  words[18] = 32'hFFFF_FFFF;
  add_case(cases, "depth projection words unchecked", words, type_cause(words, FAULT_NONE));

  // Pyramid and flow
  words = random_descriptor(1);
  words[8][11:0] = 12'd15;
  add_case(cases, "pyramid width 15", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(1);
  words[13][7:0] = 8'h01;
  add_case(cases, "pyramid base", words, type_cause(words, FAULT_DESC_ALIGN));
  words = random_descriptor(2);
  words[8][27:16] = 12'd1081;
  add_case(cases, "flow height 1081", words, type_cause(words, FAULT_DESC_SIZE));
  words = random_descriptor(2);
  words[14][7:0] = 8'h20;
  add_case(cases, "flow scratch base", words, type_cause(words, FAULT_DESC_ALIGN));
  words = random_descriptor(2);
  words[18] = 32'h0;
  add_case(cases, "flow field pitch short", words, type_cause(words, FAULT_DESC_SIZE));

  foreach (cases[i]) begin
    setup_context(C);
    submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b0, 1'b0));
    submit(C, cases[i].words, cases[i].cause == FAULT_NONE);
    doorbell(C);
    enable_context(C);
    if (cases[i].cause == FAULT_NONE) begin
      wait_jobs_done(C, 20000);
      apb_check(ctx_reg(C, CTX_STATUS), 32'h1, 32'h3, {cases[i].name, ": no fault"});
      apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'h0, '1, {cases[i].name, ": no fault"});
      apb_write(ctx_reg(C, CTX_CONTROL), 32'h2);
    end
    wait_stopped(C, 2000, cases[i].name);
    if (cases[i].cause != FAULT_NONE) begin
      apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'(cases[i].cause), '1, cases[i].name);
      apb_check(ctx_reg(C, CTX_FAULT_ADDR_LO), ring_base[C][31:0] + 32'd128, '1, cases[i].name);
      apb_check(ctx_reg(C, CTX_FAULT_ADDR_HI), 32'(ring_base[C][39:32]), '1, cases[i].name);
      apb_check(ctx_reg(C, CTX_RING_HEAD), 32'd1, '1, {cases[i].name, ": RING_HEAD"});
      apb_check(ctx_reg(C, CTX_EVENT), 32'h6, 32'h6, {cases[i].name, ": events"});
    end
    reset_context(C);
  end
endtask

// An error response on a descriptor read, and on a fence write
task automatic test_read_error();
  localparam int C = 2;
  setup_context(C);
  submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b0, 1'b0));
  submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b0, 1'b0), 1'b0);
  u_engine.error_low  = ring_base[C] + 40'd128;
  u_engine.error_high = ring_base[C] + 40'd255;
  doorbell(C);
  enable_context(C);
  wait_stopped(C, 2000, "STOPPED after a read error");
  apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'd3, '1, "RESP_RD");
  apb_check(ctx_reg(C, CTX_FAULT_ADDR_LO), ring_base[C][31:0] + 32'd128, '1, "read error address");
  apb_check(ctx_reg(C, CTX_RING_HEAD), 32'd1, '1, "RING_HEAD at the failed read");
  reset_context(C);

  setup_context(C);
  u_engine.error_low  = fence_address[C];
  u_engine.error_high = fence_address[C];
  apb_write(ctx_reg(C, CTX_EVENT_ENABLE), 32'hF);
  submit(C, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b1));
  doorbell(C);
  enable_context(C);
  wait_stopped(C, 2000, "STOPPED after a write error");
  apb_check(ctx_reg(C, CTX_FAULT_CAUSE), 32'd4, '1, "RESP_WR");
  apb_check(ctx_reg(C, CTX_FENCE), 32'd1, '1, "FENCE counted before the failed write");
  apb_check(ctx_reg(C, CTX_EVENT), 32'h6, 32'hF, "no EVENT.FENCE for a failed write");
  u_engine.error_low  = '1;
  u_engine.error_high = '0;
  reset_context(C);
endtask

// A context that is not eligible never holds the port
task automatic test_eligibility();
  localparam int BLOCKED = 6;
  localparam int RUNNING = 7;
  setup_context(BLOCKED);
  setup_context(RUNNING, RING_LOG2, 6);
  u_engine.rd_eligible_mask[BLOCKED] = 1'b0;
  for (int n = 0; n < 7; n++) begin
    submit(BLOCKED, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b0));
    submit(RUNNING, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b0));
  end
  doorbell(BLOCKED);
  doorbell(RUNNING);
  enable_context(BLOCKED);
  enable_context(RUNNING);
  wait_jobs_done(RUNNING, 50000);
  check_fences(RUNNING);
  if (reads_seen[BLOCKED] != 0 || jobs_started[BLOCKED] != 0) fail("ineligible context fetched");

  // Fence writes wait for write eligibility while the counter moves on
  u_engine.rd_eligible_mask[BLOCKED] = 1'b1;
  u_engine.wr_eligible_mask[BLOCKED] = 1'b0;
  poll(ctx_reg(BLOCKED, CTX_FENCE), 32'd2, '1, 50000, "two signals retired");
  idle(300);
  if (writes_seen[BLOCKED] != 0) fail("fence write of a context that is not write eligible");
  apb_check(ctx_reg(BLOCKED, CTX_FENCE), 32'd2, '1, "retire stops at two queued writes");
  u_engine.wr_eligible_mask[BLOCKED] = 1'b1;
  wait_jobs_done(BLOCKED, 50000);
  check_fences(BLOCKED);
  for (int c = BLOCKED; c <= RUNNING; c++) begin
    apb_write(ctx_reg(c, CTX_CONTROL), 32'h2);
    wait_stopped(c, 2000, "STOPPED");
    reset_context(c);
  end
endtask

// Flags that drop for single cycles while jobs run: requests follow them a cycle late and are
// withdrawn or replaced when they drop
task automatic test_eligibility_drops();
  int contexts[$];
  contexts = '{3, 4, 5};
  foreach (contexts[i]) begin
    reset_context(contexts[i]);
    setup_context(contexts[i], RING_LOG2, i);
    enable_context(contexts[i]);
  end
  u_engine.eligible_drop_percent = 30;
  u_engine.withdrawn = 0;
  run_random_jobs(contexts, 16, 1'b0);
  u_engine.eligible_drop_percent = 0;
  $display("[%0d] eligibility drops: %0d requests withdrawn or replaced", cycle,
           u_engine.withdrawn);
  if (u_engine.withdrawn == 0) fail("no request was withdrawn after its flag dropped");
  foreach (contexts[i]) begin
    apb_write(ctx_reg(contexts[i], CTX_CONTROL), 32'h0);
    poll(ctx_reg(contexts[i], CTX_STATUS), 32'h0, 32'h3, 200, "IDLE after disable");
    reset_context(contexts[i]);
  end
endtask

// Descriptor reads and fence writes that the engine bounces are made again, so every job still
// runs once and in ring order, and every fence value reaches memory
task automatic test_bounce();
  int contexts[$];
  contexts = '{1, 2, 6};
  foreach (contexts[i]) begin
    reset_context(contexts[i]);
    setup_context(contexts[i], RING_LOG2, i);
    enable_context(contexts[i]);
  end
  u_engine.bounce_percent = 30;
  u_engine.bounced = 0;
  run_random_jobs(contexts, 16, 1'b0);
  u_engine.bounce_percent = 0;
  $display("[%0d] bounce: %0d requests bounced", cycle, u_engine.bounced);
  if (u_engine.bounced == 0) fail("no request was bounced");
  foreach (contexts[i]) begin
    apb_write(ctx_reg(contexts[i], CTX_CONTROL), 32'h0);
    poll(ctx_reg(contexts[i], CTX_STATUS), 32'h0, 32'h3, 200, "IDLE after disable");
    reset_context(contexts[i]);
  end
endtask

// Block reset in mid-traffic, a doorbell in the first cycle after it, and a clean re-run
task automatic test_block_reset_traffic();
  int contexts[$];
  contexts = '{0, 1};
  setup_context(0, RING_LOG2, 2);
  setup_context(1, RING_LOG2, 6);
  foreach (contexts[i]) begin
    for (int n = 0; n < 5; n++) begin
      submit(contexts[i], with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b0));
    end
    doorbell(contexts[i]);
    enable_context(contexts[i]);
  end
  while (jobs_started[0] + jobs_started[1] < 3) idle(5);
  block_reset(5);

  apb_write(ctx_reg(0, CTX_RING_TAIL), 32'd1);
  apb_check(ctx_reg(0, CTX_RING_TAIL), 32'd1, '1, "doorbell in the first cycle after reset");
  apb_check(ctx_reg(0, CTX_RING_HEAD), 32'd0, '1, "RING_HEAD after block reset");
  apb_check(ctx_reg(0, CTX_STATUS), 32'h0, '1, "STATUS after block reset");
  apb_check(REG_CONTROL, 32'h0, '1, "CONTROL after block reset");
  apb_check(REG_STATUS, 32'h1, '1, "block idle after reset");

  apb_write(REG_CONTROL, 32'h1);
  setup_context(0, RING_LOG2, 2);
  submit(0, with_flags(random_descriptor(random_type()), 1'b0, 0, 1'b1, 1'b0));
  enable_context(0);
  wait_jobs_done(0, 20000);
  contexts = '{0, 1};
  setup_context(1, RING_LOG2, 6);
  enable_context(1);
  run_random_jobs(contexts, 6, 1'b0);
endtask
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
