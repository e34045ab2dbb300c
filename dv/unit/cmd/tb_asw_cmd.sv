// Unit testbench of the command processor and register block
// Testbench processes update queues, counters and models with blocking assignments inside clocked
// blocks, and the helpers take whole descriptors of which they read a few fields.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_asw_cmd
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int VARIANT = VARIANT_FLOW,
    parameter logic [NUM_UNITS-1:0] UNITS = '1,
    parameter int MAX_CYCLES = 600000
);

  localparam string TEST_NAME = VARIANT == VARIANT_MV ? "asw_cmd_mv" : "asw_cmd_flow";

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= MAX_CYCLES) begin
      $display("cycle watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: %s", TEST_NAME);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
  endfunction

  // DUT ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic rd_req_valid;
  logic rd_req_ready;
  mem_req_t rd_req;
  logic rd_cpl_valid;
  rd_cpl_t rd_cpl;
  logic wr_req_valid;
  logic wr_req_ready;
  mem_req_t wr_req;
  logic wr_beat_valid;
  logic wr_beat_ready;
  wr_beat_t wr_beat;
  logic wr_cpl_valid;
  wr_cpl_t wr_cpl;

  logic [NUM_CTX-1:0] rd_eligible;
  logic [NUM_CTX-1:0] wr_eligible;
  logic engine_fault_valid;
  fault_t engine_fault;
  logic fault_valid;
  fault_t fault;
  logic tb_fault_valid = 1'b0;
  fault_t tb_fault = '0;
  logic [NUM_CTX-1:0] ctx_idle;
  logic protocol_error = 1'b0;
  logic watchdog_event = 1'b0;

  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  logic [NUM_CTX-1:0] stop;
  logic [5:0] be_read_cap;
  logic [4:0] be_write_cap;
  logic [23:0] drr_quantum;
  logic [31:0] stream_watchdog;
  logic [23:0] flow_quantum;

  logic [NUM_CTX-1:0] cfg_load;
  logic [NUM_CTX-1:0] sched_cfg_load;
  logic [NUM_CTX-1:0] tb_cfg_load = '0;
  job_info_t [NUM_UNITS-1:0][NUM_CTX-1:0] job_info;
  warp_job_t [NUM_CTX-1:0] warp_job;
  scatter_job_t [NUM_CTX-1:0] scatter_job;
  pyramid_job_t [NUM_CTX-1:0] pyramid_job;
  flow_job_t [NUM_CTX-1:0] flow_job;
  depth_job_t [NUM_CTX-1:0] depth_job;
  logic job_done_valid;
  job_done_t job_done;
  logic [NUM_CTX-1:0] unit_busy;
  logic miss_valid = 1'b0;
  ctx_t miss_ctx = '0;
  logic count_valid = 1'b0;
  ctx_t count_ctx = '0;
  logic [31:0] count_saturated = '0;
  logic [31:0] count_near = '0;

  assign fault_valid = engine_fault_valid || tb_fault_valid;
  assign fault = tb_fault_valid ? tb_fault : engine_fault;
  assign cfg_load = sched_cfg_load | tb_cfg_load;

  asw_cmd #(
      .VARIANT      (VARIANT),
      .UNITS_PRESENT(UNITS)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_psel                 (psel),
      .i_penable              (penable),
      .i_pwrite               (pwrite),
      .i_paddr                (paddr),
      .i_pwdata               (pwdata),
      .i_pstrb                (pstrb),
      .i_pprot                (3'b000),
      .o_prdata               (prdata),
      .o_pready               (pready),
      .o_pslverr              (pslverr),
      .o_irq                  (irq),
      .o_rd_req_valid         (rd_req_valid),
      .i_rd_req_ready         (rd_req_ready),
      .o_rd_req               (rd_req),
      .i_rd_cpl_valid         (rd_cpl_valid),
      .i_rd_cpl               (rd_cpl),
      .o_wr_req_valid         (wr_req_valid),
      .i_wr_req_ready         (wr_req_ready),
      .o_wr_req               (wr_req),
      .o_wr_beat_valid        (wr_beat_valid),
      .i_wr_beat_ready        (wr_beat_ready),
      .o_wr_beat              (wr_beat),
      .i_wr_cpl_valid         (wr_cpl_valid),
      .i_wr_cpl               (wr_cpl),
      .i_rd_eligible          (rd_eligible),
      .i_wr_eligible          (wr_eligible),
      .i_fault_valid          (fault_valid),
      .i_fault                (fault),
      .i_ctx_idle             (ctx_idle),
      .i_protocol_error       (protocol_error),
      .o_ctx_cfg              (ctx_cfg),
      .o_stop                 (stop),
      .o_be_read_cap          (be_read_cap),
      .o_be_write_cap         (be_write_cap),
      .o_drr_quantum          (drr_quantum),
      .o_stream_watchdog      (stream_watchdog),
      .o_flow_quantum         (flow_quantum),
      .i_cfg_load             (cfg_load),
      .o_job_info             (job_info),
      .o_warp_job             (warp_job),
      .o_scatter_job          (scatter_job),
      .o_pyramid_job          (pyramid_job),
      .o_flow_job             (flow_job),
      .o_depth_job            (depth_job),
      .i_job_done_valid       (job_done_valid),
      .i_job_done             (job_done),
      .i_unit_busy            (unit_busy),
      .i_miss_valid           (miss_valid),
      .i_miss_ctx             (miss_ctx),
      .i_count_valid          (count_valid),
      .i_count_ctx            (count_ctx),
      .i_count_saturated      (count_saturated),
      .i_count_near           (count_near),
      .i_stream_watchdog_event(watchdog_event)
  );

  asw_cmd_tb_engine u_engine (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_cpl_valid (rd_cpl_valid),
      .o_rd_cpl       (rd_cpl),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .i_wr_beat_valid(wr_beat_valid),
      .o_wr_beat_ready(wr_beat_ready),
      .i_wr_beat      (wr_beat),
      .o_wr_cpl_valid (wr_cpl_valid),
      .o_wr_cpl       (wr_cpl),
      .o_rd_eligible  (rd_eligible),
      .o_wr_eligible  (wr_eligible),
      .o_fault_valid  (engine_fault_valid),
      .o_fault        (engine_fault),
      .o_ctx_idle     (ctx_idle),
      .i_stop         (stop)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference model of the contexts, from the specification

  localparam int RING_LOG2 = 3;

  typedef logic [DESC_WORDS-1:0][31:0] words_t;

  typedef struct {
    words_t words;
    int     ctx;
    int     ring_index;
    int     unit;
    bit     signal;
    bit     irq;
    bit     wait_enable;
    int     wait_value;
    int     signal_index;
    int     segments;
  } job_t;

  job_t expected_jobs[NUM_UNITS][NUM_CTX][$];
  int reads_seen[NUM_CTX];
  int writes_seen[NUM_CTX];
  int write_done_cycle[NUM_CTX];
  int out_of_order_signals = 0;
  job_t running_job[NUM_UNITS];
  bit signal_done[NUM_CTX][$];
  int signal_count[NUM_CTX];
  int fence_written[NUM_CTX];
  int submitted[NUM_CTX];
  int jobs_started[NUM_CTX];
  int jobs_finished[NUM_CTX];
  addr_t ring_base[NUM_CTX];
  addr_t fence_address[NUM_CTX];

  function automatic logic [15:0] ctx_reg(input int c, input logic [7:0] offset);
    return 16'(16'h100 * (c + 1)) + 16'(offset);
  endfunction

  function automatic bit type_present(input int job_type);
    bit present;
    case (job_type)
      1: present = UNITS[UNIT_PYR] && VARIANT == VARIANT_FLOW;
      2: present = UNITS[UNIT_FLOW] && VARIANT == VARIANT_FLOW;
      3: present = UNITS[UNIT_SCAT];
      4: present = UNITS[UNIT_WARP];
      5: present = UNITS[UNIT_DEP];
      default: present = 1'b0;
    endcase
    return present;
  endfunction

  function automatic int unit_of(input int job_type);
    case (job_type)
      1: return int'(UNIT_PYR);
      2: return int'(UNIT_FLOW);
      3: return int'(UNIT_SCAT);
      5: return int'(UNIT_DEP);
      default: return int'(UNIT_WARP);
    endcase
  endfunction

  function automatic int ceil_div(input int value, input int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int expected_segments(input words_t words);
    int job_type;
    int height;
    int levels;
    int total;
    job_type = int'(words[0][3:0]);
    height = int'(words[8][27:16]);
    levels = int'(words[9][5:4]);
    total = 0;
    case (job_type)
      4: total = ceil_div(height, int'(words[9][14:8]));
      3: total = int'(words[8][24:16]);
      5: total = ceil_div(height, 8);
      1: for (int l = 0; l <= levels; l++) total += ceil_div(height, 1 << (l + 4));
      default: for (int l = 0; l <= levels; l++) total += ceil_div(height, 1 << (l + 2));
    endcase
    return total;
  endfunction

  function automatic addr_t address_of(input logic [31:0] low, input logic [31:0] high);
    return {high[7:0], low};
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic logic [31:0] random_base();
    return {24'($urandom % 32'h0080_0000), 8'h00};
  endfunction

  function automatic logic [31:0] pitch_for(input int bytes);
    return 32'(ceil_div(bytes, 256) * 256 + 256 * random_range(0, 2));
  endfunction

  // A legal descriptor of the given type with random contents
  function automatic words_t random_descriptor(input int job_type);
    words_t words;
    int width;
    int height;
    int blocks;
    words = '0;
    for (int w = 0; w < DESC_WORDS; w++) words[w] = $urandom;
    words[0] = 32'(job_type);
    words[1] = '0;
    words[2] = $urandom;
    words[3] = $urandom;
    words[4] = $urandom;
    case (job_type)
      4: begin
        width = random_range(8, 2160);
        height = random_range(8, 2160);
        words[8] = {4'h0, 12'(height), 4'h0, 12'(width)};
        words[8][15:12] = 4'($urandom);
        words[8][31:28] = 4'($urandom);
        words[9] = {
          17'($urandom),
          7'(8 * random_range(1, 8)),
          2'($urandom),
          2'(random_range(0, 3)),
          1'($urandom),
          1'b0,
          1'(random_range(0, 1)),
          1'(random_range(0, 1))
        };
        words[10] = random_base();
        words[11] = {24'($urandom), 8'($urandom)};
        words[12] = pitch_for(ceil_div(width, 8) * 256);
        words[13] = random_base();
        words[15] = pitch_for(ceil_div(width, 8) * 4);
        words[16] = random_base();
        words[18] = pitch_for(width * 4);
      end
      3: begin
        blocks = random_range(1, 270);
        words[8] = {7'd0, 9'(random_range(1, 270)), 7'd0, 9'(blocks)};
        words[9] = {15'd0, 1'(random_range(0, 1)), 6'd0, 10'(random_range(-256, 256))};
        words[10] = random_base();
        words[12] = pitch_for(blocks * 4);
        words[13] = random_base();
        words[15] = pitch_for(blocks * 2);
        words[16] = random_base();
        words[18] = pitch_for(blocks * 4);
      end
      5: begin
        width = random_range(8, 2160);
        height = random_range(8, 2160);
        words[8] = {4'h0, 12'(height), 4'h0, 12'(width)};
        words[9] = {30'($urandom), 2'($urandom)};
        words[10] = random_base();
        words[12] = pitch_for(ceil_div(width, 8) * (words[9][0] ? 256 : 128));
        words[13] = random_base();
        words[15] = pitch_for(ceil_div(width, 8) * 2);
      end
      1: begin
        width = random_range(16, 2160);
        words[8] = {4'h0, 12'(random_range(16, 2160)), 4'h0, 12'(width)};
        words[9] = {26'd0, 2'(random_range(0, 3)), 3'd0, 1'(random_range(0, 1))};
        words[10] = random_base();
        words[12] = pitch_for(ceil_div(width, 8) * 256);
        words[13] = random_base();
      end
      default: begin
        width = random_range(8, 1080);
        words[8] = {4'h0, 12'(random_range(8, 1080)), 4'h0, 12'(width)};
        words[9] = {26'd0, 2'(random_range(0, 3)), 4'd0};
        words[10] = random_base();
        words[12] = random_base();
        words[14] = random_base();
        words[16] = random_base();
        words[18] = pitch_for(ceil_div(width, 4) * 4);
      end
    endcase
    return words;
  endfunction

  // Expected decoded structures
  function automatic warp_job_t expected_warp(input words_t words);
    warp_job_t job;
    job.width = words[8][11:0];
    job.height = words[8][27:16];
    job.format = texel_format_e'(words[9][0]);
    job.zero_field = words[9][1];
    job.to_stream = words[9][2];
    job.channel = words[9][5:4];
    job.strip_rows = words[9][14:8];
    job.src_base = address_of(words[10], words[11]);
    job.src_pitch = words[12];
    job.field_base = address_of(words[13], words[14]);
    job.field_pitch = words[15];
    job.out_base = address_of(words[16], words[17]);
    job.out_pitch = words[18];
    return job;
  endfunction

  function automatic scatter_job_t expected_scatter(input words_t words);
    scatter_job_t job;
    job.blocks_wide = words[8][8:0];
    job.blocks_high = words[8][24:16];
    job.phase = words[9][9:0];
    job.depth_enable = words[9][16];
    job.parallax_enable = words[9][17];
    job.motion_enable = words[9][18];
    job.src_base = address_of(words[10], words[11]);
    job.src_pitch = words[12];
    job.depth_base = address_of(words[13], words[14]);
    job.depth_pitch = words[15];
    job.dst_base = address_of(words[16], words[17]);
    job.dst_pitch = words[18];
    job.tx = words[19][15:0];
    job.ty = words[19][31:16];
    job.tz = words[20][15:0];
    job.focal = words[21][15:0];
    job.cx = words[22][15:0];
    job.cy = words[22][31:16];
    return job;
  endfunction

  function automatic depth_job_t expected_depth(input words_t words);
    depth_job_t job;
    job.width = words[8][11:0];
    job.height = words[8][27:16];
    job.format = depth_format_e'(words[9][0]);
    job.reversed = words[9][1];
    job.src_base = address_of(words[10], words[11]);
    job.src_pitch = words[12];
    job.dst_base = address_of(words[13], words[14]);
    job.dst_pitch = words[15];
    job.proj_a = words[16];
    job.proj_b = words[17];
    job.proj_negative = words[18][0];
    return job;
  endfunction

  function automatic pyramid_job_t expected_pyramid(input words_t words);
    pyramid_job_t job;
    job.width = words[8][11:0];
    job.height = words[8][27:16];
    job.format = texel_format_e'(words[9][0]);
    job.last_level = words[9][5:4];
    job.src_base = address_of(words[10], words[11]);
    job.src_pitch = words[12];
    job.pyramid_base = address_of(words[13], words[14]);
    return job;
  endfunction

  function automatic flow_job_t expected_flow(input words_t words);
    flow_job_t job;
    job.width = words[8][11:0];
    job.height = words[8][27:16];
    job.top_level = words[9][5:4];
    job.new_pyramid_base = address_of(words[10], words[11]);
    job.old_pyramid_base = address_of(words[12], words[13]);
    job.scratch_base = address_of(words[14], words[15]);
    job.field_base = address_of(words[16], words[17]);
    job.field_pitch = words[18];
    return job;
  endfunction

  // Number of signals, in ring order, whose jobs have all finished
  function automatic int signal_prefix(input int c);
    int count;
    count = 0;
    while (count < signal_done[c].size() && signal_done[c][count]) count++;
    return count;
  endfunction

  function automatic void clear_model(input int c);
    for (int u = 0; u < NUM_UNITS; u++) expected_jobs[u][c].delete();
    signal_done[c].delete();
    signal_count[c] = 0;
    fence_written[c] = 0;
    submitted[c] = 0;
    jobs_started[c] = 0;
    jobs_finished[c] = 0;
    reads_seen[c] = 0;
    writes_seen[c] = 0;
    write_done_cycle[c] = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scheduler stand-in: one job at a time on each unit, random run time

  int unsigned job_latency_min = 5;
  int unsigned job_latency_max = 60;
  int unit_ctx[NUM_UNITS];
  int unit_remaining[NUM_UNITS];
  int unit_stopping[NUM_UNITS];
  bit unit_starting[NUM_UNITS];
  int unit_pointer[NUM_UNITS];
  int slot_state[NUM_UNITS][NUM_CTX];
  job_done_t done_queue[$];
  bit pause_watch[NUM_CTX];
  bit pause_allowed[NUM_UNITS][NUM_CTX];
  logic [NUM_CTX-1:0] busy_ctx;

  function automatic void check_start(input int u, input int c);
    job_t job;
    job_info_t info;
    if (expected_jobs[u][c].size() == 0) begin
      fail($sformatf("unit %0d started an unexpected job of context %0d", u, c));
      return;
    end
    job = expected_jobs[u][c].pop_front();
    running_job[u] = job;
    if (pause_watch[c]) begin
      if (!pause_allowed[u][c])
        fail($sformatf("ctx %0d unit %0d: new job offered while paused", c, u));
      pause_allowed[u][c] = 1'b0;
    end
    info = job_info[u][c];
    jobs_started[c]++;
    if (info.deadline != {job.words[3], job.words[2]}) fail("job_info deadline");
    if (info.strip_interval != job.words[4]) fail("job_info strip interval");
    if (int'(info.num_segments) != job.segments) begin
      fail($sformatf(
           "ctx %0d unit %0d ring %0d: num_segments %0d, expected %0d",
           c,
           u,
           job.ring_index,
           info.num_segments,
           job.segments
           ));
    end
    if (info.to_stream != (u == int'(UNIT_WARP) ? job.words[9][2] : 1'b0)) fail("to_stream");
    if (info.channel != (u == int'(UNIT_WARP) ? job.words[9][5:4] : 2'd0)) fail("channel");
    if (job.wait_enable && signal_prefix(c) < job.wait_value) begin
      fail($sformatf(
           "ctx %0d ring %0d started before fence %0d (signals done %0d)",
           c,
           job.ring_index,
           job.wait_value,
           signal_prefix(
               c
           )
           ));
    end
    case (u)
      int'(UNIT_WARP): if (warp_job[c] != expected_warp(job.words)) fail("warp job fields");
      int'(UNIT_SCAT):
      if (scatter_job[c] != expected_scatter(job.words)) fail("scatter job fields");
      int'(UNIT_PYR): if (pyramid_job[c] != expected_pyramid(job.words)) fail("pyramid job fields");
      int'(UNIT_DEP): if (depth_job[c] != expected_depth(job.words)) fail("depth job fields");
      default: if (flow_job[c] != expected_flow(job.words)) fail("flow job fields");
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_cfg_load <= '0;
      job_done_valid <= 1'b0;
      job_done <= '0;
      unit_busy <= '0;
      done_queue.delete();
      for (int u = 0; u < NUM_UNITS; u++) begin
        unit_ctx[u] = -1;
        unit_starting[u] = 1'b0;
        unit_stopping[u] = -1;
        unit_pointer[u] = 0;
        for (int c = 0; c < NUM_CTX; c++) slot_state[u][c] = 0;
      end
    end else begin
      sched_cfg_load <= '0;
      job_done_valid <= 1'b0;

      for (int u = 0; u < NUM_UNITS; u++) begin
        // Running job: finish, or end some cycles after a stop
        if (unit_ctx[u] >= 0 && !unit_starting[u]) begin
          int c;
          c = unit_ctx[u];
          if (stop[c] && unit_stopping[u] < 0) unit_stopping[u] = random_range(0, 40);
          if (unit_stopping[u] > 0) begin
            unit_stopping[u]--;
          end else if (unit_stopping[u] == 0) begin
            done_queue.push_back('{ctx: CTX_W'(c), unit: unit_e'(u), error: 1'b1});
            slot_state[u][c] = 0;
            unit_ctx[u] = -1;
            unit_stopping[u] = -1;
          end else if (unit_remaining[u] == 0) begin
            done_queue.push_back('{ctx: CTX_W'(c), unit: unit_e'(u), error: 1'b0});
            slot_state[u][c] = 2;
            unit_ctx[u] = -1;
            jobs_finished[c]++;
            if (running_job[u].signal) begin
              signal_done[c][running_job[u].signal_index] = 1'b1;
              if (signal_prefix(c) <= running_job[u].signal_index) out_of_order_signals++;
            end
          end else begin
            unit_remaining[u]--;
          end
        end

        // Start one cycle after its cfg_load
        if (unit_ctx[u] >= 0 && unit_starting[u]) begin
          int c;
          c = unit_ctx[u];
          unit_starting[u] = 1'b0;
          if (!job_info[u][c].valid || stop[c]) begin
            unit_ctx[u] = -1;
          end else begin
            slot_state[u][c] = 1;
            unit_remaining[u] = int'(job_latency_min + $urandom % (job_latency_max - job_latency_min + 1));
            check_start(u, c);
          end
        end

        // A slot whose report went out waits for its offer to drop
        for (int c = 0; c < NUM_CTX; c++) begin
          if (slot_state[u][c] == 3 && !job_info[u][c].valid) slot_state[u][c] = 0;
          if (stop[c] && slot_state[u][c] != 1) slot_state[u][c] = 0;
        end

        if (unit_ctx[u] < 0) begin
          for (int k = 0; k < NUM_CTX; k++) begin
            int c;
            c = (unit_pointer[u] + k) % NUM_CTX;
            if (job_info[u][c].valid && slot_state[u][c] == 0 && !stop[c]) begin
              unit_ctx[u] = c;
              unit_starting[u] = 1'b1;
              unit_pointer[u] = (c + 1) % NUM_CTX;
              sched_cfg_load[c] <= 1'b1;
              break;
            end
          end
        end
      end

      // One report a cycle
      if (done_queue.size() != 0) begin
        job_done_t report;
        report = done_queue.pop_front();
        job_done_valid <= 1'b1;
        job_done <= report;
        if (!report.error) slot_state[report.unit][report.ctx] = 3;
      end

      busy_ctx = '0;
      for (int u = 0; u < NUM_UNITS; u++) if (unit_ctx[u] >= 0) busy_ctx[unit_ctx[u]] = 1'b1;
      foreach (done_queue[i]) busy_ctx[done_queue[i].ctx] = 1'b1;
      unit_busy <= busy_ctx;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitors

  int write_owner[$];
  int fence_writes_seen = 0;
  // A bounced fence write of a running context is written again with the same value
  bit [NUM_CTX-1:0] rewrite_allowed = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_owner.delete();
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        int c;
        c = int'(wr_req.ctx);
        write_owner.push_back(c);
        if (wr_req.addr != {fence_address[c][39:5], 5'd0}) begin
          fail($sformatf(
               "fence write of ctx %0d at %h, expected %h", c, wr_req.addr, fence_address[c]));
        end
      end
      if (wr_beat_valid && wr_beat_ready) begin
        int c;
        int lane;
        logic [31:0] value;
        c = write_owner.pop_front();
        lane = int'(fence_address[c][4:2]);
        value = wr_beat.data[32*lane+:32];
        fence_writes_seen++;
        if (wr_beat.strobe != (32'hF << (4 * lane))) fail("fence write strobe");
        if (!stop[c] && rewrite_allowed[c] && int'(value) == fence_written[c]) begin
          rewrite_allowed[c] = 1'b0;
        end else if (!stop[c]) begin
          if (int'(value) != fence_written[c] + 1) begin
            fail($sformatf("ctx %0d fence write %0d after %0d", c, value, fence_written[c]));
          end
          if (int'(value) > signal_prefix(c)) begin
            fail(
                $sformatf(
                "ctx %0d fence write %0d before its jobs finished (%0d)", c, value, signal_prefix(c)
                ));
          end
          fence_written[c] = int'(value);
        end
      end
      if (wr_cpl_valid && wr_cpl.status == CPL_DISCARD && !stop[wr_cpl.ctx]) begin
        rewrite_allowed[wr_cpl.ctx] = 1'b1;
      end
    end
  end

  // Valid and ready outputs stay low in reset
  always @(posedge clk) begin
    if (!rst_n && (pready || irq || rd_req_valid || wr_req_valid || wr_beat_valid)) begin
      fail("a valid or ready output is high in reset");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB requester: drives after a rising edge, samples at the falling edge

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strobe : 4'd0;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr;

    // Released a moment after the edge, so a following access can take over the bus
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, addr, data, strobe, unused, error);
    if (error != expect_error) begin
      fail($sformatf("write %h to %h: PSLVERR %0d, expected %0d", data, addr, error, expect_error));
    end
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb_access(1'b0, addr, '0, '0, data, error);
    if (error != expect_error) begin
      fail($sformatf("read of %h: PSLVERR %0d, expected %0d", addr, error, expect_error));
    end
  endtask

  task automatic apb_check(input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("%s read %h: %h, expected %h (mask %h)", what, addr, data, expected, mask));
    end
  endtask

  task automatic poll(input logic [15:0] addr, input logic [31:0] value, input logic [31:0] mask,
                      input int max_cycles, input string what);
    logic [31:0] data;
    int start;
    start = int'(cycle);
    forever begin
      apb_read(addr, data);
      if ((data & mask) == value) break;
      if (int'(cycle) - start > max_cycles) begin
        fail($sformatf("timeout waiting for %s (%h reads %h)", what, addr, data));
        break;
      end
    end
  endtask

  // STOPPED only once no unit holds the context and nothing is outstanding
  task automatic wait_stopped(input int c, input int max_cycles, input string what);
    poll(ctx_reg(c, CTX_STATUS), 32'h3, 32'h3, max_cycles, what);
    if (unit_busy[c] || !ctx_idle[c]) begin
      fail($sformatf("ctx %0d STOPPED while a unit or the memory still holds it: %s", c, what));
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic block_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < NUM_CTX; c++) clear_model(c);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Context set-up and job submission

  task automatic setup_context(input int c, input int ring_log2 = RING_LOG2, input int lane = 0);
    ring_base[c] = addr_t'(40'h01_0000_0000) + addr_t'(c * 32'h0010_0000);
    fence_address[c] = addr_t'(40'h02_0000_0000) + addr_t'(c * 32'h100) + addr_t'(4 * lane);
    apb_write(ctx_reg(c, CTX_RING_BASE_LO), ring_base[c][31:0]);
    apb_write(ctx_reg(c, CTX_RING_BASE_HI), 32'(ring_base[c][39:32]));
    apb_write(ctx_reg(c, CTX_RING_SIZE), 32'(ring_log2));
    apb_write(ctx_reg(c, CTX_FENCE_ADDR_LO), fence_address[c][31:0]);
    apb_write(ctx_reg(c, CTX_FENCE_ADDR_HI), 32'(fence_address[c][39:32]));
    u_engine.write_word(fence_address[c], 32'hDEAD_0000);
    clear_model(c);
  endtask

  // Writes a descriptor at the model's tail; a job that should run is expected on its unit
  task automatic submit(input int c, input words_t words, input bit expect_run = 1'b1,
                        input int ring_log2 = RING_LOG2);
    job_t job;
    int   index;
    index = submitted[c] % (1 << ring_log2);
    for (int w = 0; w < DESC_WORDS; w++) begin
      u_engine.write_word(ring_base[c] + addr_t'(index * DESC_BYTES + 4 * w), words[w]);
    end
    job.words = words;
    job.ctx = c;
    job.ring_index = submitted[c];
    job.unit = unit_of(int'(words[0][3:0]));
    job.signal = words[0][5];
    job.irq = words[0][6];
    job.wait_enable = words[0][4];
    job.wait_value = int'(words[1]);
    job.segments = expected_segments(words);
    job.signal_index = -1;
    if (expect_run) begin
      if (job.signal) begin
        job.signal_index = signal_count[c];
        signal_count[c]++;
        signal_done[c].push_back(1'b0);
      end
      expected_jobs[job.unit][c].push_back(job);
    end
    submitted[c]++;
  endtask

  task automatic doorbell(input int c, input int ring_log2 = RING_LOG2);
    apb_write(ctx_reg(c, CTX_RING_TAIL), 32'(submitted[c] % (1 << ring_log2)));
  endtask

  // Room for another descriptor: at most size - 1 in the ring
  task automatic wait_ring_room(input int c, input int ring_log2 = RING_LOG2);
    logic [31:0] head;
    int size;
    size = 1 << ring_log2;
    forever begin
      apb_read(ctx_reg(c, CTX_RING_HEAD), head);
      if ((submitted[c] - int'(head)) % size < size - 1) break;
      idle(20);
    end
  endtask

  task automatic wait_jobs_done(input int c, input int max_cycles);
    int start;
    int pending;
    start = int'(cycle);
    forever begin
      pending = 0;
      for (int u = 0; u < NUM_UNITS; u++) pending += expected_jobs[u][c].size();
      if (pending == 0 && jobs_finished[c] == jobs_started[c]) break;
      if (int'(cycle) - start > max_cycles) begin
        fail($sformatf("ctx %0d: %0d jobs never started", c, pending));
        break;
      end
      idle(10);
    end
  endtask

  function automatic int random_type();
    int job_type;
    do job_type = random_range(1, 5); while (!type_present(job_type));
    return job_type;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scenarios

  `include "tb_asw_cmd_registers.svh"
  `include "tb_asw_cmd_jobs.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < NUM_CTX; c++) clear_model(c);

    rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    test_first_access();
    test_reset_values();
    test_access_types();
    test_events_and_irq();
    test_shadow_commit();
    test_parallax_counts();
    block_reset(4);
    test_jobs_and_fences();
    test_pause();
    test_abort_running();
    test_abort_in_flight();
    test_abort_and_fault();
    test_malformed();
    test_read_error();
    test_eligibility();
    test_eligibility_drops();
    test_bounce();
    test_block_reset_traffic();

    errors += u_engine.error_count;
    if (errors == 0) begin
      $display("TEST PASSED: %s", TEST_NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", TEST_NAME, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
