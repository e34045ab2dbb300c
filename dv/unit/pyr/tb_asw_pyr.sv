// Unit test of the pyramid builder against the specification's formulas
module tb_asw_pyr;

  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;

  // The models update their queues in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_LEVELS = 4;
  localparam longint unsigned SOURCE_REGION = 64'h10_0000_0000;
  localparam longint unsigned PYRAMID_REGION = 64'h20_0000_0000;
  localparam longint unsigned CTX_STRIDE = 64'h1_0000_0000;
  localparam int SCHED_START_GAP = 12;
  localparam int FULL_EYE_BUDGET = 1_560_000;

  logic clk;
  logic rst_n;

  logic start_valid;
  logic start_ready;
  seg_start_t start;
  logic preempt;
  logic give_up;
  logic release_valid;
  seg_release_t release_info;
  logic complete_valid;
  seg_complete_t complete;
  pyramid_job_t [NUM_CTX-1:0] jobs;
  logic [NUM_CTX-1:0] stop;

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

  always #5 clk = ~clk;

  asw_pyr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start_valid   (start_valid),
      .o_start_ready   (start_ready),
      .i_start         (start),
      .i_preempt       (preempt),
      .i_give_up       (give_up),
      .o_release_valid (release_valid),
      .o_release       (release_info),
      .o_complete_valid(complete_valid),
      .o_complete      (complete),
      .i_pyramid_job   (jobs),
      .i_stop          (stop),
      .o_rd_req_valid  (rd_req_valid),
      .i_rd_req_ready  (rd_req_ready),
      .o_rd_req        (rd_req),
      .i_rd_cpl_valid  (rd_cpl_valid),
      .i_rd_cpl        (rd_cpl),
      .o_wr_req_valid  (wr_req_valid),
      .i_wr_req_ready  (wr_req_ready),
      .o_wr_req        (wr_req),
      .o_wr_beat_valid (wr_beat_valid),
      .i_wr_beat_ready (wr_beat_ready),
      .o_wr_beat       (wr_beat),
      .i_wr_cpl_valid  (wr_cpl_valid),
      .i_wr_cpl        (wr_cpl)
  );

  int errors;
  longint cycle;

  function automatic void fail(string message);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference pyramid from the specification's formulas

  typedef struct {
    int width;
    int height;
    int fmt;
    int last_level;
    longint unsigned src_base;
    longint unsigned src_pitch;
    longint unsigned pyramid_base;
    int level_width[MAX_LEVELS];
    int level_height[MAX_LEVELS];
    longint unsigned level_base[MAX_LEVELS];
    longint unsigned level_pitch[MAX_LEVELS];
    int segments;
  } job_model_t;

  job_model_t model[NUM_CTX];
  byte unsigned expected[longint unsigned];
  int writes_seen[longint unsigned];

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic int luma_of(int unsigned texel, int fmt);
    int red;
    int green;
    int blue;
    if (fmt == 1) begin
      red   = texel & 'h3ff;
      green = (texel >> 10) & 'h3ff;
      blue  = (texel >> 20) & 'h3ff;
      return ((77 * red + 150 * green + 29 * blue + 512) >> 10) > 255 ? 255 :
          (77 * red + 150 * green + 29 * blue + 512) >> 10;
    end
    red   = texel & 'hff;
    green = (texel >> 8) & 'hff;
    blue  = (texel >> 16) & 'hff;
    return (77 * red + 150 * green + 29 * blue + 128) >> 8;
  endfunction

  // Memory of the port models
  byte unsigned mem[longint unsigned];
  // A full eye keeps its source frame out of the memory map and reads the address pattern instead
  bit pattern_source;

  function automatic byte unsigned mem_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'(addr * 37 + 11);
  endfunction

  // Source frame, luma and every level, with the level layout of the specification
  task automatic make_job(int ctx, int width, int height, int fmt, int last_level, int seed);
    job_model_t job;
    int kernel[5] = '{1, 4, 6, 4, 1};
    int image[];
    int next[];
    int in_width;
    int in_height;
    longint unsigned offset;
    void'($urandom(seed));
    job.width = width;
    job.height = height;
    job.fmt = fmt;
    job.last_level = last_level;
    job.src_base = SOURCE_REGION + longint'(ctx) * CTX_STRIDE +
        64'h100 * longint'($urandom_range(15));
    job.src_pitch = 64'(ceil_div(width, 8) * 256 + 256 * $urandom_range(2));
    job.pyramid_base = PYRAMID_REGION + longint'(ctx) * CTX_STRIDE + 64'h100 * longint'($urandom_range(
        15));

    // Source tiles and full-resolution luma
    image = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int unsigned texel;
        longint unsigned addr;
        addr = job.src_base + longint'(y / 8) * job.src_pitch + longint'(x / 8) * 256 +
            longint'(((y % 8) * 8 + x % 8) * 4);
        if (pattern_source) begin
          texel = 0;
          for (int b = 0; b < 4; b++) texel |= int'(mem_byte(addr + 64'(b))) << (8 * b);
        end else begin
          texel = $urandom;
          // Smooth areas beside noise, so rounding is seen on both
          if (((x / 16) + (y / 16)) % 3 == 0)
            texel = (fmt == 1) ? (x * 8 + y * 8192 + 40 * 1048576) : (x * 2 + y * 512);
          // Full-scale white, where RGB10A2 luma reaches 256 and is held at 255
          if (((x / 16) + (y / 16)) % 5 == 1) texel = 32'hffff_ffff;
          for (int b = 0; b < 4; b++) mem[addr+b] = 8'(texel >> (8 * b));
        end
        image[y*width+x] = luma_of(texel, fmt);
      end
    end

    // Levels
    in_width = width;
    in_height = height;
    offset = 0;
    job.segments = 0;
    for (int level = 0; level <= last_level; level++) begin
      int out_width;
      int out_height;
      out_width = ceil_div(in_width, 2);
      out_height = ceil_div(in_height, 2);
      job.level_width[level] = out_width;
      job.level_height[level] = out_height;
      job.level_pitch[level] = 64'(ceil_div(ceil_div(out_width, 8) * 64, 256) * 256);
      job.level_base[level] = job.pyramid_base + offset;
      offset += job.level_pitch[level] * 64'(ceil_div(out_height, 8));
      job.segments += ceil_div(out_height, 8);
      next = new[out_width * out_height];
      for (int i = 0; i < out_height; i++) begin
        for (int j = 0; j < out_width; j++) begin
          int sum;
          longint unsigned addr;
          sum = 0;
          for (int a = 0; a < 5; a++) begin
            for (int b = 0; b < 5; b++) begin
              sum += kernel[a] * kernel[b] *
                  image[clamp(2*i+a-2, 0, in_height-1)*in_width+clamp(2*j+b-2, 0, in_width-1)];
            end
          end
          next[i*out_width+j] = (sum + 128) >> 8;
          addr = job.level_base[level] + longint'(i / 8) * job.level_pitch[level] +
              longint'(j / 8) * 64 + longint'((i % 8) * 8 + j % 8);
          expected[addr] = 8'(next[i*out_width+j]);
        end
      end
      image = next;
      in_width = out_width;
      in_height = out_height;
    end
    model[ctx]             = job;

    jobs[ctx].width        = coord_t'(width);
    jobs[ctx].height       = coord_t'(height);
    jobs[ctx].format       = texel_format_e'(fmt);
    jobs[ctx].last_level   = 2'(last_level);
    jobs[ctx].src_base     = addr_t'(job.src_base);
    jobs[ctx].src_pitch    = 32'(job.src_pitch);
    jobs[ctx].pyramid_base = addr_t'(job.pyramid_base);
  endtask

  function automatic bit in_levels(int ctx, longint unsigned addr, int levels);
    job_model_t job = model[ctx];
    longint unsigned end_addr;
    end_addr = job.level_base[levels-1] +
        job.level_pitch[levels-1] * 64'(ceil_div(job.level_height[levels-1], 8));
    return addr >= job.pyramid_base && addr < end_addr;
  endfunction

  function automatic bit in_source(int ctx, longint unsigned addr);
    job_model_t job = model[ctx];
    return addr >= job.src_base && addr < job.src_base + job.src_pitch * 64'(ceil_div(
        job.height, 8
    ));
  endfunction

  // Compare every pixel of the levels built, and count the writes of each byte
  task automatic check_job(int ctx, string name, bit once);
    job_model_t job = model[ctx];
    int mismatches = 0;
    for (int level = 0; level <= job.last_level; level++) begin
      for (int i = 0; i < job.level_height[level]; i++) begin
        for (int j = 0; j < job.level_width[level]; j++) begin
          longint unsigned addr;
          addr = job.level_base[level] + longint'(i / 8) * job.level_pitch[level] +
              longint'(j / 8) * 64 + longint'((i % 8) * 8 + j % 8);
          if (mem_byte(addr) != expected[addr]) begin
            mismatches++;
            if (mismatches <= 10)
              fail($sformatf(
                   "%s: ctx %0d level %0d pixel (%0d, %0d) is %0d, expected %0d",
                   name,
                   ctx,
                   level,
                   j,
                   i,
                   mem_byte(
                       addr
                   ),
                   expected[addr]
                   ));
          end
          if (once && (!writes_seen.exists(addr) || writes_seen[addr] != 1))
            fail($sformatf(
                 "%s: level %0d pixel (%0d, %0d) written %0d times",
                 name,
                 level,
                 j,
                 i,
                 writes_seen.exists(
                     addr
                 ) ? writes_seen[addr] : 0
                 ));
        end
      end
    end
    if (mismatches > 0) fail($sformatf("%s: %0d pixels differ", name, mismatches));
    else
      $display(
          "%s: ctx %0d, %0dx%0d, %0d levels match",
          name,
          ctx,
          job.width,
          job.height,
          job.last_level + 1
      );
  endtask

  // ---------------------------------------------------------------------------------------------
  // Memory port model, in the manner of the AXI engine's ports

  int latency_low = 20;
  int latency_high = 80;
  // Write latency when not negative, and data landing with the write completion
  int write_latency = -1;
  bit raw_hazard = 1'b0;
  int backpressure = 0;
  int max_reads = MAX_READS;
  int error_after = -1;
  logic [NUM_CTX-1:0] faulted;
  // The AXI engine discards a given-up context's requests at the port heads
  int give_up_ctx;
  int discarded_reads;
  int discarded_writes;
  // Writes taken into the engine's port buffer and not issued yet. A give-up of their context
  // discards them when they reach the head, so queue_discard turns them into discards.
  bit queue_writes;
  bit queue_discard;
  bit queued_write[longint unsigned];
  int running_ctx;
  int levels_allowed;
  longint unsigned last_read_addr;

  // Reads check the job's surfaces. The read after error_after more reads fails, and its
  // context then gets every later burst discarded until the testbench clears the fault.
  class pyr_store extends asw_unit_mem_pkg::asw_unit_mem_store;
    virtual function beat_t read_beat(int port, mem_req_t req, int beat);
      beat_t data;
      longint unsigned addr;
      addr = longint'(req.addr) + 32 * longint'(beat);
      for (int b = 0; b < 32; b++) data[8*b+:8] = mem_byte(addr + 64'(b));
      return data;
    endfunction

    virtual function void write_beat(mem_req_t req, int beat, wr_beat_t data, cpl_status_e status);
      longint unsigned addr;
      if (status != CPL_OK || stop[req.ctx]) return;
      addr = longint'(req.addr) + 32 * longint'(beat);
      for (int b = 0; b < 32; b++) begin
        if (data.strobe[b]) begin
          longint unsigned byte_addr;
          byte_addr = addr + 64'(b);
          if (!expected.exists(byte_addr))
            fail($sformatf("write of byte %h, which is no pixel of a level", byte_addr));
          mem[byte_addr] = data.data[8*b+:8];
          if (!writes_seen.exists(byte_addr)) writes_seen[byte_addr] = 0;
          writes_seen[byte_addr]++;
        end
      end
    endfunction

    virtual function void error(string message);
      fail(message);
    endfunction

    virtual function cpl_status_e accept_read(int port, mem_req_t req);
      cpl_status_e status;
      longint unsigned addr;
      addr = longint'(req.addr);
      last_read_addr = addr;
      if (int'(req.ctx) != running_ctx)
        fail($sformatf("read of context %0d while %0d runs", req.ctx, running_ctx));
      else if (!in_source(running_ctx, addr) && !in_levels(running_ctx, addr, levels_allowed))
        fail($sformatf("read %h outside the job's surfaces", addr));
      status = faulted[req.ctx] ? CPL_DISCARD : error_after == 0 ? CPL_ERROR : CPL_OK;
      if (error_after >= 0) error_after--;
      if (give_up && int'(req.ctx) == give_up_ctx) begin
        discarded_reads++;
        status = CPL_DISCARD;
      end
      return status;
    endfunction

    virtual function cpl_status_e accept_write(mem_req_t req);
      longint unsigned addr;
      addr = longint'(req.addr);
      if (req.len != 3'd1 || addr[5:0] != 0)
        fail($sformatf("write %h len %0d is not one 64-byte tile", addr, req.len));
      if (int'(req.ctx) != running_ctx)
        fail($sformatf("write of context %0d while %0d runs", req.ctx, running_ctx));
      else if (!in_levels(running_ctx, addr, levels_allowed))
        fail($sformatf("write %h outside the levels of the job", addr));
      if (give_up && int'(req.ctx) == give_up_ctx) begin
        discarded_writes++;
        return CPL_DISCARD;
      end
      if (queue_writes) queued_write[addr] = 1'b1;
      return faulted[req.ctx] ? CPL_DISCARD : CPL_OK;
    endfunction

    virtual function cpl_status_e write_status(mem_req_t req, cpl_status_e status);
      longint unsigned addr;
      addr = longint'(req.addr);
      if (!queued_write.exists(addr)) return status;
      queued_write.delete(addr);
      if (!queue_discard || status != CPL_OK) return status;
      discarded_writes++;
      return CPL_DISCARD;
    endfunction

    virtual function cpl_status_e read_status(int port, mem_req_t req, int beat,
                                              cpl_status_e status);
      if (status == CPL_ERROR) faulted[req.ctx] = 1'b1;
      return (status == CPL_OK && faulted[req.ctx]) ? CPL_DISCARD : status;
    endfunction
  endclass

  asw_unit_mem #(
      .ORDER_CHECK(1'b1)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_stop          (stop),
      .i_rd_latency_min(latency_low),
      .i_rd_latency_max(latency_high),
      .i_wr_latency_min(write_latency >= 0 ? write_latency : latency_low),
      .i_wr_latency_max(write_latency >= 0 ? write_latency : latency_high),
      .i_ready_percent (100 - backpressure),
      .i_max_reads     (max_reads),
      .i_max_writes    (MAX_WRITES),
      .i_reorder       (1'b0),
      .i_raw_hazard    (raw_hazard),
      .i_rd_hold       (1'b0),
      .i_wr_hold       (1'b0),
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
    pyr_store store;
    store = new;
    u_mem.store = store;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n && cycle > 2 && (start_ready || rd_req_valid || wr_req_valid || wr_beat_valid ||
                                release_valid || complete_valid)) begin
      fail("valid or ready output high in reset");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Segment port

  seg_release_t releases[$];
  // Segments released SEG_DONE and not completed yet, in release order
  seg_complete_t owed[$];
  int running_index;
  longint release_cycle;
  longint complete_cycle;
  // Cycles from a release to the next start, as the scheduler gives them back to back
  int start_gap;
  longint completed_at[int];
  // Strips released SEG_DONE while reads made ahead for the next strip were in flight
  int released_reading;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed.delete();
    end else begin
      // A completion is checked before a release of the same cycle is counted
      if (complete_valid) begin
        complete_cycle = cycle;
        completed_at[int'(complete.index)] = cycle;
        if (owed.size() == 0) begin
          fail($sformatf(
               "completion of ctx %0d segment %0d that is not owed", complete.ctx, complete.index));
        end else begin
          automatic seg_complete_t due = owed.pop_front();
          if (complete.ctx != due.ctx || complete.index != due.index)
            fail($sformatf(
                 "completion of segment %0d, segment %0d was owed first", complete.index, due.index
                 ));
          if (complete.status != SEG_DONE && !stop[complete.ctx] && !faulted[complete.ctx])
            fail($sformatf("segment %0d completed with status %0d", complete.index, complete.status
                 ));
        end
      end
      if (release_valid) begin
        releases.push_back(release_info);
        release_cycle = cycle;
        if (release_info.status == SEG_DONE) begin
          automatic seg_complete_t due;
          if (u_mem.outstanding_reads() > 0) released_reading++;
          due.ctx = ctx_t'(running_ctx);
          due.index = seg_index_t'(running_index);
          due.status = SEG_DONE;
          owed.push_back(due);
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Offer one start and wait until it is taken
  task automatic offer(int ctx, int index, bit resume = 1'b0);
    start_valid = 1'b1;
    start.ctx = ctx_t'(ctx);
    start.index = seg_index_t'(index);
    start.resume = resume;
    start.resume_point = '0;
    running_ctx = ctx;
    running_index = index;
    do @(posedge clk); while (!start_ready);
    @(negedge clk);
    start_valid = 1'b0;
  endtask

  task automatic wait_release(string name, output seg_release_t result);
    int waited = 0;
    while (releases.size() == 0) begin
      @(negedge clk);
      waited++;
      if (waited > 200000) begin
        fail($sformatf("%s: no release", name));
        result = '0;
        return;
      end
    end
    result = releases.pop_front();
  endtask

  // Run segments first to last of a job, one after the other
  task automatic run_segments(int ctx, int first, int last, string name);
    for (int index = first; index <= last; index++) begin
      seg_release_t result;
      while (cycle < release_cycle + longint'(start_gap)) @(negedge clk);
      offer(ctx, index);
      wait_release(name, result);
      if (result.status != SEG_DONE || int'(result.ctx) != ctx)
        fail($sformatf("%s: segment %0d released with status %0d", name, index, result.status));
    end
  endtask

  // Every segment released SEG_DONE is completed once its writes are acknowledged
  task automatic wait_completions(string name);
    int waited = 0;
    while (owed.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > 100000) begin
        fail($sformatf("%s: %0d segments never completed", name, owed.size()));
        owed.delete();
        return;
      end
    end
  endtask

  task automatic run_job(int ctx, string name);
    levels_allowed = model[ctx].last_level + 1;
    run_segments(ctx, 0, model[ctx].segments - 1, name);
    wait_completions(name);
    check_job(ctx, name, 1'b1);
  endtask

  task automatic fresh(int ctx);
    writes_seen.delete();
    expected.delete();
    mem.delete();
    faulted = '0;
  endtask

  // End an injected error: the context is stopped and reset as after a fault
  task automatic clear_fault(int ctx);
    error_after = -1;
    stop[ctx]   = 1'b1;
    wait_cycles(10);
    stop[ctx] = 1'b0;
    faulted   = '0;
  endtask

  task automatic block_reset(int cycles);
    rst_n = 1'b0;
    start_valid = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic test_formats();
    latency_low  = 20;
    latency_high = 80;
    backpressure = 20;
    fresh(1);
    make_job(1, 64, 40, 0, 3, 101);
    run_job(1, "formats rgba8");
    fresh(3);
    make_job(3, 37, 29, 1, 3, 102);
    run_job(3, "formats rgb10a2");
  endtask

  task automatic test_sizes();
    int sizes[5][3] = '{'{16, 16, 3}, '{130, 72, 2}, '{200, 136, 3}, '{24, 200, 1}, '{71, 17, 0}};
    latency_low  = 1;
    latency_high = 60;
    backpressure = 30;
    for (int n = 0; n < 5; n++) begin
      fresh(n);
      make_job(n, sizes[n][0], sizes[n][1], n % 2, sizes[n][2], 200 + n);
      run_job(n, $sformatf("sizes %0dx%0d", sizes[n][0], sizes[n][1]));
    end
  endtask

  // The largest width and height, and random sizes, formats and level counts
  task automatic test_extremes();
    latency_low  = 1;
    latency_high = 100;
    backpressure = 15;
    fresh(0);
    make_job(0, 2160, 24, 0, 3, 800);
    run_job(0, "extremes 2160x24");
    fresh(1);
    make_job(1, 20, 2160, 1, 3, 801);
    run_job(1, "extremes 20x2160");
    for (int n = 0; n < 8; n++) begin
      int width;
      int height;
      void'($urandom(900 + n));
      width  = $urandom_range(16, 300);
      height = $urandom_range(16, 160);
      fresh(n);
      make_job(n, width, height, n % 2, $urandom_range(3), 900 + n);
      run_job(n, $sformatf("extremes random %0dx%0d", width, height));
    end
  endtask

  // First pass under a fixed 200-cycle latency, without backpressure
  task automatic test_perf();
    longint first;
    int strips;
    real rate;
    latency_low  = 200;
    latency_high = 200;
    backpressure = 0;
    fresh(0);
    make_job(0, 512, 256, 0, 3, 300);
    levels_allowed = 4;
    strips = (256 + 15) / 16;
    first = cycle;
    run_segments(0, 0, strips - 1, "perf level 0");
    wait_completions("perf level 0");
    rate = real'(512 * 256) / real'(complete_cycle - first);
    $display("PERF pyramid_first_pass %.2f pixels/clock (%0d cycles, 512x256 RGBA8, latency 200)",
             rate, complete_cycle - first);
    run_segments(0, strips, model[0].segments - 1, "perf levels 1-3");
    wait_completions("perf levels 1-3");
    check_job(0, "perf", 1'b1);
    if (rate < 4.0) fail($sformatf("first pass at %.2f pixels a clock, below 4", rate));
  endtask

  // Every level of a full eye, the strips started as soon as the scheduler can after each release
  task automatic test_full_eye();
    longint first;
    longint level0;
    longint total;
    int strips;
    latency_low = 200;
    latency_high = 200;
    backpressure = 0;
    start_gap = SCHED_START_GAP;
    pattern_source = 1'b1;
    released_reading = 0;
    completed_at.delete();
    fresh(0);
    make_job(0, 2160, 2160, 0, 3, 310);
    levels_allowed = 4;
    strips = (2160 + 15) / 16;
    first = cycle;
    run_segments(0, 0, model[0].segments - 1, "full eye");
    wait_completions("full eye");
    total  = complete_cycle - first;
    level0 = completed_at[strips-1] - first;
    check_job(0, "full eye", 1'b1);
    $display("PERF pyr_unit_full_eye_level0 cycles=%0d pixels=%0d pixels_per_clock=%.3f", level0,
             2160 * 2160, real'(2160 * 2160) / real'(level0));
    $display("full eye: %0d of %0d strips released with reads of the next strip in flight",
             released_reading, model[0].segments);
    $display("PERF pyr_unit_full_eye cycles=%0d pixels=%0d pixels_per_clock=%.3f", total,
             2160 * 2160, real'(2160 * 2160) / real'(total));
    if (total > FULL_EYE_BUDGET)
      fail($sformatf("full eye took %0d cycles, above %0d", total, FULL_EYE_BUDGET));
  endtask

  // Reads made ahead for the next strip: taken up by a late start, held back by preempt, and
  // dropped by a stop, by a restart of the job, by an error and by a block reset
  task automatic test_ahead();
    seg_release_t result;
    bit errored;
    longint held_reads;
    latency_low  = 100;
    latency_high = 200;
    backpressure = 10;
    fresh(3);
    make_job(3, 256, 96, 0, 3, 1000);
    levels_allowed = 4;
    released_reading = 0;

    start_gap = 700;
    run_segments(3, 0, 2, "ahead late start");
    start_gap = 0;
    if (released_reading == 0) fail("ahead: no strip released with reads of the next in flight");

    // A preempted strip does not read ahead
    preempt = 1'b1;
    released_reading = 0;
    run_segments(3, 3, 4, "ahead preempt");
    preempt = 1'b0;
    if (released_reading != 0) fail("ahead: a preempted strip read ahead");
    wait_completions("ahead preempt");

    // Preempt rising while the next strip is read ahead stops those reads, and a start of that
    // strip still takes them up. Only strip 4 of level 0 reads source tile row 9.
    run_segments(3, 0, 2, "ahead again");
    offer(3, 3);
    while (last_read_addr < model[3].src_base + 9 * model[3].src_pitch) @(negedge clk);
    preempt = 1'b1;
    held_reads = u_mem.requests[0];
    wait_release("ahead late preempt", result);
    preempt = 1'b0;
    if (u_mem.requests[0] > held_reads + 2)
      fail($sformatf("ahead: %0d reads ahead under preempt", u_mem.requests[0] - held_reads));
    run_segments(3, 4, 4, "ahead after preempt");
    run_segments(3, 0, 2, "ahead before stop");

    // Stop between the release and the next start
    stop[3] = 1'b1;
    wait_cycles(40);
    offer(3, 3);
    wait_release("ahead stop", result);
    if (result.status != SEG_STOPPED)
      fail($sformatf("ahead stop: release status %0d", result.status));
    if (u_mem.outstanding_reads() != 0) fail("ahead stop: released with reads in flight");
    wait_completions("ahead stop");
    wait_cycles(20);
    stop[3] = 1'b0;

    // Restart from strip 0 while the next strip is read ahead
    run_segments(3, 0, 1, "ahead restart");
    wait_completions("ahead restart");
    writes_seen.delete();
    run_job(3, "ahead rerun");

    // Error on a read of the strip after the first, which is made ahead
    error_after = 100;
    errored = 1'b0;
    for (int index = 0; index < model[3].segments && !errored; index++) begin
      offer(3, index);
      wait_release("ahead error", result);
      errored = result.status == SEG_ERROR;
    end
    if (!errored) fail("ahead error: no strip ended SEG_ERROR");
    if (u_mem.outstanding_reads() != 0) fail("ahead error: released with reads in flight");
    wait_completions("ahead error");
    clear_fault(3);

    // Block reset while the next strip is read ahead. A strip is released only after its write
    // responses, by which time the reads ahead may be in, so we reset before the release.
    run_segments(3, 0, 0, "ahead before reset");
    offer(3, 1);
    for (int waited = 0; waited < 20000; waited++) begin
      if (u_dut.u_ctrl.ahead_r == u_dut.u_ctrl.AHEAD_READS && u_mem.outstanding_reads() != 0) break;
      @(negedge clk);
    end
    if (u_mem.outstanding_reads() == 0) fail("ahead reset: no reads in flight at the reset");
    if (u_dut.u_ctrl.ahead_r != u_dut.u_ctrl.AHEAD_READS) fail("ahead reset: no strip read ahead");
    block_reset(3);
    releases.delete();
    writes_seen.delete();
    run_job(3, "ahead after reset");
  endtask

  // Give up the running strip as the scheduler does, the level held until the release
  task automatic give_up_running(int ctx, string name);
    seg_release_t result;
    give_up_ctx = ctx;
    give_up = 1'b1;
    wait_release(name, result);
    if (result.status != SEG_SUSPENDED || int'(result.ctx) != ctx || result.resume_point != '0)
      fail($sformatf(
           "%s: released ctx %0d status %0d resume point %0d",
           name,
           result.ctx,
           result.status,
           result.resume_point
           ));
    if (u_mem.outstanding_reads() != 0) fail($sformatf("%s: released with reads in flight", name));
    if (u_mem.writes.size() != 0) fail($sformatf("%s: released with write beats owed", name));
    if (rd_req_valid || wr_req_valid || wr_beat_valid)
      fail($sformatf("%s: request presented at the release", name));
    // The scheduler drops the level in the cycle after it sees the release
    give_up = 1'b0;
  endtask

  // Give up strip of context 3, run strip other of context 5, then redo the given-up strip
  task automatic give_up_and_redo(int strip, int other, string name);
    seg_release_t result;
    give_up_running(3, name);
    levels_allowed = 3;
    run_segments(5, other, other, {name, ", other context"});
    levels_allowed = 4;
    offer(3, strip, 1'b1);
    wait_release({name, ", redo"}, result);
    if (result.status != SEG_DONE)
      fail($sformatf("%s: redo released with status %0d", name, result.status));
  endtask

  // Give-ups in mid-strip with a write at the port head, with reads ahead in flight, and in the
  // cycle of a release; another context runs in between and the given-up strips are redone
  task automatic test_give_up();
    seg_release_t result;
    bit joined;
    latency_low = 100;
    latency_high = 200;
    backpressure = 10;
    discarded_reads = 0;
    discarded_writes = 0;
    fresh(3);
    make_job(3, 256, 96, 0, 3, 1100);
    make_job(5, 64, 40, 1, 2, 1101);

    levels_allowed = 4;
    run_segments(3, 0, 1, "give-up first strips");

    // Mid-strip, with a tile write presented
    offer(3, 2);
    wait_cycles(150);
    while (!wr_req_valid) @(negedge clk);
    give_up_and_redo(2, 0, "give-up mid-strip");

    // With reads made ahead for the next strip in flight. Only strip 4 of level 0 reads source
    // tile row 9.
    offer(3, 3);
    while (last_read_addr < model[3].src_base + 9 * model[3].src_pitch) @(negedge clk);
    wait_cycles(5);
    if (u_mem.outstanding_reads() == 0) fail("give-up ahead: no reads in flight");
    give_up_and_redo(3, 1, "give-up with reads ahead");

    // A stop during the drain of a given-up strip turns its release into SEG_STOPPED
    wait_completions("give-up before the stop");
    offer(3, 4);
    wait_cycles(100);
    give_up_ctx = 3;
    give_up = 1'b1;
    wait_cycles(2);
    stop[3] = 1'b1;
    wait_release("give-up and stop", result);
    give_up = 1'b0;
    if (result.status != SEG_STOPPED)
      fail($sformatf("give-up and stop: released with status %0d", result.status));
    wait_cycles(20);
    stop[3] = 1'b0;

    // In the cycle in which the strip ends: its release stands, and its reads ahead are
    // dropped, so the next strip of the context reads again instead of taking them up
    offer(3, 4);
    while (!(u_dut.u_ctrl.state_r == u_dut.u_ctrl.CTRL_RUN && u_dut.u_ctrl.i_strip_done &&
             !u_dut.u_ctrl.strip_start_r && !u_dut.u_ctrl.pending_r &&
             u_dut.u_ctrl.i_slot_idle[u_dut.u_ctrl.slot_r])) begin
      @(negedge clk);
    end
    give_up_ctx = 3;
    give_up = 1'b1;
    wait_release("give-up at the strip end", result);
    give_up = 1'b0;
    if (result.status != SEG_DONE)
      fail($sformatf("give-up at the strip end: released with status %0d", result.status));
    if (u_mem.outstanding_reads() == 0) fail("give-up at the strip end: no reads ahead in flight");
    joined = 1'b0;
    fork
      begin
        repeat (100) begin
          @(negedge clk);
          if (u_dut.u_ctrl.state_r == u_dut.u_ctrl.CTRL_JOIN) joined = 1'b1;
        end
      end
    join_none
    wait_cycles(12);
    run_segments(3, 5, model[3].segments - 1, "give-up rest");
    if (joined) fail("give-up at the strip end: reads ahead taken up");

    levels_allowed = 3;
    run_segments(5, 2, model[5].segments - 1, "give-up other context rest");
    wait_completions("give-up");
    // Words written before a give-up are written again by the redo
    check_job(3, "give-up", 1'b0);
    check_job(5, "give-up other context", 1'b0);
    $display("give-up: %0d reads and %0d writes discarded", discarded_reads, discarded_writes);
    if (discarded_reads == 0 || discarded_writes == 0)
      fail("give-up: no read or no write was discarded");
  endtask

  // A strip's last tile writes still wait in the engine's port buffer, unissued, when the
  // context's next strip is given up. The engine discards them at the head, so the strip must
  // not have been released SEG_DONE by then.
  task automatic test_give_up_queued();
    seg_release_t result;
    int redo;
    latency_low = 100;
    latency_high = 200;
    backpressure = 0;
    discarded_reads = 0;
    discarded_writes = 0;
    fresh(3);
    make_job(3, 64, 128, 0, 3, 1200);
    levels_allowed = 4;
    run_segments(3, 0, 0, "queued first strip");
    wait_completions("queued first strip");

    // Strip 1 writes into the queue, whose writes the engine holds for want of tokens
    raw_hazard = 1'b1;
    write_latency = 3000;
    queue_writes = 1'b1;
    offer(3, 1);
    redo = 1;
    for (int waited = 0; waited < 2500 && releases.size() == 0; waited++) @(negedge clk);
    if (releases.size() != 0) begin
      result = releases.pop_front();
      if (result.status != SEG_DONE)
        fail($sformatf("queued: strip 1 released with status %0d", result.status));
      // Strip 2 runs into the same tokens and is given up
      queue_writes = 1'b0;
      wait_cycles(12);
      offer(3, 2);
      wait_cycles(200);
      redo = 2;
    end
    queue_discard = 1'b1;
    give_up_running(3, "queued give-up");
    queue_writes  = 1'b0;
    write_latency = -1;
    wait_cycles(3500);
    queue_discard = 1'b0;
    queued_write.delete();
    raw_hazard = 1'b0;

    offer(3, redo, 1'b1);
    wait_release("queued redo", result);
    if (result.status != SEG_DONE)
      fail($sformatf("queued: redo of strip %0d released with status %0d", redo, result.status));
    run_segments(3, redo + 1, model[3].segments - 1, "queued rest");
    wait_completions("queued");
    check_job(3, "queued", 1'b0);
    $display("queued: %0d writes discarded from the queue, redo of strip %0d", discarded_writes,
             redo);
    if (discarded_writes == 0) fail("queued: no queued write was discarded");
  endtask

  // Two contexts take turns strip by strip
  task automatic test_contexts();
    int next[2] = '{0, 0};
    int ctxs[2] = '{2, 5};
    latency_low  = 10;
    latency_high = 120;
    backpressure = 10;
    fresh(0);
    make_job(2, 96, 64, 0, 3, 400);
    make_job(5, 50, 90, 1, 2, 401);
    while (next[0] < model[2].segments || next[1] < model[5].segments) begin
      for (int n = 0; n < 2; n++) begin
        if (next[n] < model[ctxs[n]].segments) begin
          levels_allowed = model[ctxs[n]].last_level + 1;
          run_segments(ctxs[n], next[n], next[n], "contexts");
          next[n]++;
        end
      end
    end
    wait_completions("contexts");
    check_job(2, "contexts", 1'b1);
    check_job(5, "contexts", 1'b1);
  endtask

  // Stop in mid-strip and at the start, then the whole job again
  task automatic test_abort();
    seg_release_t result;
    latency_low  = 100;
    latency_high = 200;
    backpressure = 10;
    fresh(4);
    make_job(4, 128, 96, 0, 3, 500);
    levels_allowed = 4;
    run_segments(4, 0, 1, "abort first strips");
    for (int delay = 0; delay < 3; delay++) begin
      offer(4, 2);
      wait_cycles(delay * 150 + 1);
      stop[4] = 1'b1;
      wait_release("abort", result);
      if (result.status != SEG_STOPPED) fail($sformatf("abort: release status %0d", result.status));
      wait_cycles(3);
      // Write responses of the strip released before may still be on their way
      if (u_mem.outstanding_reads() != 0 || u_mem.writes.size() != 0)
        fail("abort: released with reads or write beats outstanding");
      if (rd_req_valid || wr_req_valid || wr_beat_valid) fail("abort: requests after the release");
      wait_cycles(20);
      stop[4] = 1'b0;
    end
    writes_seen.delete();
    run_job(4, "abort rerun");
  endtask

  // A stop a few cycles after a start that takes up the reads made ahead for it. The read quota
  // of 4 keeps reads ahead in flight and a request waiting at the port, and the sweep of delays
  // puts the stop on the first cycle in which the planner goes on with the strip. Writes are
  // acknowledged quickly, so a strip ends while a read made ahead still waits at the port.
  task automatic test_stop_after_join();
    seg_release_t result;
    int presented;
    int planned_at_stop;
    bit was_presented;
    latency_low  = 250;
    latency_high = 250;
    write_latency = 4;
    backpressure = 0;
    max_reads    = 4;
    start_gap    = SCHED_START_GAP;
    presented    = 0;
    planned_at_stop = 0;
    fresh(2);
    make_job(2, 64, 128, 0, 2, 1300);
    levels_allowed = 3;
    for (int delay = 0; delay < 8; delay++) begin
      string name;
      name = $sformatf("stop %0d cycles after a join", delay);
      run_segments(2, 0, 0, name);
      while (cycle < release_cycle + longint'(start_gap)) @(negedge clk);
      offer(2, 1);
      if (u_dut.u_ctrl.state_r != u_dut.u_ctrl.CTRL_JOIN)
        fail($sformatf("%s: the start did not take up the reads ahead", name));
      wait_cycles(delay);
      if (u_mem.outstanding_reads() == 0) fail($sformatf("%s: no reads in flight", name));
      was_presented = rd_req_valid;
      if (was_presented) presented++;
      stop[2] = 1'b1;
      // A request that rises at the edge that first sees the stop was planned as it arrived
      @(negedge clk);
      if (rd_req_valid && !was_presented) planned_at_stop++;
      wait_release(name, result);
      if (result.status != SEG_STOPPED)
        fail($sformatf("%s: release status %0d", name, result.status));
      if (u_mem.outstanding_reads() != 0 || rd_req_valid)
        fail($sformatf("%s: released with a read presented or in flight", name));
      wait_completions(name);
      wait_cycles(20);
      if (rd_req_valid) fail($sformatf("%s: read request after the release", name));
      stop[2] = 1'b0;
    end
    $display("stop after join: %0d stops with a read presented, %0d with one planned as it came",
             presented, planned_at_stop);
    if (presented == 0) fail("stop after join: no stop came with a read request presented");

    writes_seen.delete();
    run_job(2, "stop after join rerun");
    write_latency = -1;
    max_reads = MAX_READS;
    start_gap = 0;
  endtask

  // A read error ends the strip with SEG_ERROR once everything has drained
  task automatic test_error();
    seg_release_t result;
    latency_low  = 30;
    latency_high = 90;
    backpressure = 0;
    fresh(6);
    make_job(6, 64, 64, 1, 2, 600);
    levels_allowed = 3;
    error_after = 12;
    offer(6, 0);
    wait_release("error", result);
    if (result.status != SEG_ERROR) fail($sformatf("error: release status %0d", result.status));
    if (!u_mem.idle()) fail("error: released with requests outstanding");
    wait_completions("error");
    wait_cycles(3);
    clear_fault(6);
    writes_seen.delete();
    run_job(6, "error rerun");
  endtask

  // Block reset with reads in flight, and a start in the first cycle after it
  task automatic test_reset();
    latency_low  = 50;
    latency_high = 150;
    backpressure = 0;
    fresh(7);
    make_job(7, 80, 48, 0, 3, 700);
    levels_allowed = 4;
    run_segments(7, 0, 0, "reset first strip");
    offer(7, 1);
    wait_cycles(120);
    if (u_mem.outstanding_reads() == 0) fail("reset: no reads in flight at the reset");
    block_reset(3);
    releases.delete();
    writes_seen.delete();
    run_job(7, "reset rerun");
  endtask

  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: pyramid");
      $fatal(1, "watchdog");
    end
  end

  initial begin
    string test;
    clk = 1'b0;
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    start_valid = 1'b0;
    start = '0;
    preempt = 1'b0;
    give_up = 1'b0;
    stop = '0;
    jobs = '0;
    faulted = '0;
    give_up_ctx = 0;
    queue_writes = 1'b0;
    queue_discard = 1'b0;
    running_ctx = 0;
    levels_allowed = 0;
    start_gap = 0;
    pattern_source = 1'b0;
    released_reading = 0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (test == "all" || test == "formats") test_formats();
    if (test == "all" || test == "sizes") test_sizes();
    if (test == "all" || test == "contexts") test_contexts();
    if (test == "all" || test == "abort") test_abort();
    if (test == "all" || test == "stop_after_join") test_stop_after_join();
    if (test == "all" || test == "error") test_error();
    if (test == "all" || test == "reset") test_reset();
    if (test == "all" || test == "extremes") test_extremes();
    if (test == "all" || test == "perf") test_perf();
    if (test == "all" || test == "ahead") test_ahead();
    if (test == "all" || test == "give_up") test_give_up();
    if (test == "all" || test == "give_up_queued") test_give_up_queued();
    // Outside the list of all tests, because it runs for minutes
    if (test == "full_eye") test_full_eye();

    wait_cycles(10);
    if (errors == 0) begin
      $display("TEST PASSED: pyramid %s", test);
      $finish;
    end else begin
      $display("TEST FAILED: pyramid %s (%0d errors)", test, errors);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
