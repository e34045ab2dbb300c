// Unit test of the depth unit against the specification's depth arithmetic
module tb_asw_dep;

  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;

  // The models update their queues in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */

  localparam int WATCHDOG_CYCLES = 6_000_000;
  localparam longint unsigned SOURCE_REGION = 64'h10_0000_0000;
  localparam longint unsigned BLOCK_REGION = 64'h20_0000_0000;
  localparam longint unsigned CTX_STRIDE = 64'h1_0000_0000;
  localparam int SCHED_START_GAP = 12;
  localparam int FULL_EYE_D16_BUDGET = 360_000;
  localparam int FULL_EYE_D32F_BUDGET = 720_000;
  localparam int unsigned FLOAT_ONE = 32'h3F80_0000;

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
  depth_job_t [NUM_CTX-1:0] jobs;
  logic [NUM_CTX-1:0] stop;
  logic [NUM_CTX-1:0] ctx_pending;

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

  asw_dep u_dut (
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
      .i_depth_job     (jobs),
      .i_stop          (stop),
      .o_ctx_pending   (ctx_pending),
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
  // Depth surfaces. Every sample is a function of the job's seed and its position, so the memory
  // model and the reference compute the same frame without storing it.

  typedef struct {
    int width;
    int height;
    int fmt;
    bit reversed;
    int seed;
    longint unsigned a;
    longint unsigned b;
    bit negative;
    longint unsigned src_base;
    longint unsigned src_pitch;
    longint unsigned dst_base;
    longint unsigned dst_pitch;
    int blocks;
    int rows;
  } job_model_t;

  job_model_t model[NUM_CTX];
  bit [15:0] expected_code[int];
  int writes_seen[longint unsigned];
  byte unsigned written[longint unsigned];

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int unsigned mix(int unsigned value);
    value ^= value >> 16;
    value *= 32'h7feb_352d;
    value ^= value >> 15;
    value *= 32'h846c_a68b;
    value ^= value >> 16;
    return value;
  endfunction

  function automatic int unsigned hash3(int seed, int x, int y);
    return mix(mix(mix(32'(seed) ^ 32'h9e37_79b9) ^ 32'(x)) ^ (32'(y) * 32'h85eb_ca6b));
  endfunction

  // D32F values that the cleaning must handle, and a normal value in [2^-24, 1)
  function automatic int unsigned special_float(int unsigned pick);
    case (pick % 14)
      0: return 32'h7FC0_0000;
      1: return 32'hFFC0_0001;
      2: return 32'h7F80_0000;
      3: return 32'hFF80_0000;
      4: return 32'h8000_0000;
      5: return 32'hBFC0_0000;
      6: return 32'h0000_0001;
      7: return 32'h007F_FFFF;
      8: return 32'h3FC0_0000;
      9: return 32'h7F7F_FFFF;
      10: return 32'h3080_0000;
      11: return FLOAT_ONE;
      12: return 32'h0000_0000;
      default: return 32'h3F80_0001;
    endcase
  endfunction

  function automatic int unsigned normal_float(int unsigned random, int low_exponent);
    int exponent;
    exponent = low_exponent + int'(random % 32'(127 - low_exponent));
    return (32'(exponent) << 23) | (mix(random) & 32'h007F_FFFF);
  endfunction

  // Sample at (x, y), also outside the frame. Each block has a class: far, specials, a narrow
  // range, or random values.
  function automatic int unsigned sample_at(job_model_t job, int x, int y);
    int unsigned block_class;
    int unsigned random;
    block_class = hash3(job.seed + 7, x / 8, y / 8) % 8;
    random = hash3(job.seed, x, y);
    // Outside the frame anything goes, and it would often win a reduction
    if (x >= job.width || y >= job.height) begin
      if (random % 3 == 0)
        return job.fmt == 0 ? (job.reversed ? 32'hFFFF : 32'h0) :
          (job.reversed ? FLOAT_ONE : 32'h3000_0000);
      return job.fmt == 0 ? (random & 32'hFFFF) : random;
    end
    if (job.fmt == 0) begin
      case (block_class)
        0: return 32'h0000;
        1: return 32'hFFFF;
        2: return 32'h8000 + (random % 64);
        3: return (random % 4 == 0) ? (job.reversed ? 32'h0 : 32'hFFFF) : (random & 32'hFFFF);
        default: return random & 32'hFFFF;
      endcase
    end
    case (block_class)
      0: return 32'h0000_0000;
      1: return FLOAT_ONE;
      2: return (random % 2 == 0) ? 32'h7FC0_0000 : 32'hFF80_0000;
      3: return special_float(random >> 8);
      4: return (random % 3 == 0) ? special_float(random >> 8) : normal_float(random, 100);
      5: return normal_float(random, 120);
      default: return normal_float(random, 96);
    endcase
  endfunction

  // Sample stored at a sample-aligned address, garbage outside the tiles of the frame
  function automatic int unsigned surface_sample(job_model_t job, longint unsigned addr);
    longint unsigned offset;
    longint unsigned in_row;
    int tile_bytes;
    int sample_bytes;
    int tile_x;
    int tile_y;
    int index;
    tile_bytes   = job.fmt == 0 ? 128 : 256;
    sample_bytes = job.fmt == 0 ? 2 : 4;
    if (addr < job.src_base) return mix(32'(addr));
    offset = addr - job.src_base;
    tile_y = int'(offset / job.src_pitch);
    in_row = offset % job.src_pitch;
    tile_x = int'(in_row / 64'(tile_bytes));
    if (tile_y >= job.rows || tile_x >= job.blocks) return mix(32'(addr));
    index = int'(in_row % 64'(tile_bytes)) / sample_bytes;
    return sample_at(job, tile_x * 8 + index % 8, tile_y * 8 + index / 8);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference arithmetic, from the specification's sample cleaning, reduction and conversion

  function automatic int unsigned clean_float(int unsigned value, bit reversed);
    if (value[30:23] == 8'hFF) return reversed ? 32'h0 : FLOAT_ONE;
    if (value[31]) return 32'h0;
    if (value[30:23] == 8'h00) return 32'h0;
    if (value > FLOAT_ONE) return FLOAT_ONE;
    return value;
  endfunction

  function automatic longint fraction_of(int unsigned sample, int fmt, bit reversed);
    int unsigned clean;
    longint m;
    int h;
    if (fmt == 0) return (longint'(sample & 32'hFFFF) << 8) + (longint'(sample & 32'hFFFF) >> 8);
    clean = clean_float(sample, reversed);
    if (clean == 0) return 0;
    if (clean == FLOAT_ONE) return longint'(1) << 24;
    m = (longint'(1) << 23) + longint'(clean & 32'h007F_FFFF);
    h = 126 - int'(clean[30:23]);
    if (h == 0) return m;
    if (h > 24) return 0;
    return (m + (longint'(1) << (h - 1))) >> h;
  endfunction

  function automatic int leading_one(longint unsigned value);
    int position = -1;
    for (int bit_index = 0; bit_index < 64; bit_index++) if (value[bit_index]) position = bit_index;
    return position;
  endfunction

  function automatic int code_of(longint unsigned a, longint unsigned b, bit negative, longint d);
    longint n;
    int ka;
    int kn;
    int kr;
    int j;
    int e;
    longint unsigned ma;
    longint unsigned mn;
    longint unsigned r;
    longint unsigned mr;
    longint unsigned p;
    longint unsigned t;
    n = negative ? longint'(b) - d : longint'(b) + d;
    if (n <= 0) return 16'hFFFF;
    if (a == 0) return 0;
    ka = leading_one(a);
    ma = (ka >= 15) ? a >> (ka - 15) : a << (15 - ka);
    kn = leading_one(longint'(n));
    mn = (kn >= 23) ? longint'(n) >> (kn - 23) : longint'(n) << (23 - kn);
    r  = 64'(asw_recip_model_pkg::reciprocal(128'(mn)));
    if (r == (64'd1 << 24)) begin
      mr = 64'd1 << 15;
      kr = 24;
    end else begin
      mr = r >> 8;
      kr = 23;
    end
    p = ma * mr;
    j = p[31] ? 31 : 30;
    e = j + ka + kr - kn - 33;
    if (e >= 1) begin
      longint code;
      t = (p + (64'd1 << (j - 12))) >> (j - 11);
      if (t == 4096) begin
        t = 2048;
        e++;
      end
      code = longint'(e) * 2048 + longint'(t) - 2048;
      return code >= 'hFFFF ? 'hFFFE : int'(code);
    end else begin
      int g;
      g = j - e - 10;
      return int'((p + (64'd1 << (g - 1))) >> g);
    end
  endfunction

  function automatic int block_code(job_model_t job, int bx, int by);
    longint nearest;
    bit found;
    longint full;
    found   = 1'b0;
    nearest = 0;
    for (int y = by * 8; y < by * 8 + 8; y++) begin
      for (int x = bx * 8; x < bx * 8 + 8; x++) begin
        if (x < job.width && y < job.height) begin
          longint d;
          d = fraction_of(sample_at(job, x, y), job.fmt, job.reversed);
          if (!found || (job.reversed ? d > nearest : d < nearest)) nearest = d;
          found = 1'b1;
        end
      end
    end
    full = (job.fmt == 0) ? 64'hFF_FFFF : (64'd1 << 24);
    if (job.reversed ? nearest == 0 : nearest == full) return 16'hFFFF;
    return code_of(job.a, job.b, job.negative, nearest);
  endfunction

  // The worked examples of the specification
  task automatic check_examples();
    int code;
    code = code_of(64_000, 0, 1'b0, 64'd1 << 20);
    if (code != 16'h87A0) fail($sformatf("reference example 250 mm gives %h", code));
    code = code_of(2_560, 0, 1'b0, fraction_of(32'h2000, 0, 1'b1));
    if (code != 16'h5A00) fail($sformatf("reference example 10 mm gives %h", code));
    if (fraction_of(32'h3E80_0000, 1, 1'b1) != 64'h40_0000) fail("reference fraction of 0.25");
    if (fraction_of(32'h3080_0000, 1, 1'b1) != 0) fail("reference fraction of 2^-30");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Jobs

  task automatic make_job(int ctx, int width, int height, int fmt, bit reversed, int seed,
                          longint unsigned a, longint unsigned b, bit negative);
    job_model_t job;
    void'($urandom(seed));
    job.width = width;
    job.height = height;
    job.fmt = fmt;
    job.reversed = reversed;
    job.seed = seed;
    job.a = a;
    job.b = b;
    job.negative = negative;
    job.blocks = ceil_div(width, 8);
    job.rows = ceil_div(height, 8);
    job.src_base = SOURCE_REGION + longint'(ctx) * CTX_STRIDE +
        64'h100 * longint'($urandom_range(15));
    job.src_pitch =
        64'(ceil_div(job.blocks * (fmt == 0 ? 128 : 256), 256) * 256 + 256 * $urandom_range(2));
    job.dst_base = BLOCK_REGION + longint'(ctx) * CTX_STRIDE +
        64'h100 * longint'($urandom_range(15));
    job.dst_pitch = 64'(ceil_div(job.blocks * 2, 256) * 256 + 256 * $urandom_range(1));
    model[ctx] = job;

    jobs[ctx].width = coord_t'(width);
    jobs[ctx].height = coord_t'(height);
    jobs[ctx].format = depth_format_e'(fmt);
    jobs[ctx].reversed = reversed;
    jobs[ctx].src_base = addr_t'(job.src_base);
    jobs[ctx].src_pitch = 32'(job.src_pitch);
    jobs[ctx].dst_base = addr_t'(job.dst_base);
    jobs[ctx].dst_pitch = 32'(job.dst_pitch);
    jobs[ctx].proj_a = 32'(a);
    jobs[ctx].proj_b = 32'(b);
    jobs[ctx].proj_negative = negative;
  endtask

  function automatic bit in_source(int ctx, longint unsigned addr);
    job_model_t job = model[ctx];
    return addr >= job.src_base && addr < job.src_base + job.src_pitch * 64'(job.rows);
  endfunction

  function automatic bit in_blocks(int ctx, longint unsigned addr);
    job_model_t job = model[ctx];
    return addr >= job.dst_base && addr < job.dst_base + job.dst_pitch * 64'(job.rows);
  endfunction

  // Compare every block code of the job, and count the writes of each block
  task automatic check_job(int ctx, string name, bit once);
    job_model_t job = model[ctx];
    int mismatches = 0;
    int far_blocks = 0;
    for (int by = 0; by < job.rows; by++) begin
      for (int bx = 0; bx < job.blocks; bx++) begin
        longint unsigned addr;
        int expected;
        int seen;
        addr = job.dst_base + 64'(by) * job.dst_pitch + 64'(bx) * 2;
        expected = block_code(job, bx, by);
        if (expected == 16'hFFFF) far_blocks++;
        seen = (written.exists(addr) ? int'(written[addr]) : -1000) +
            (written.exists(addr + 1) ? 256 * int'(written[addr+1]) : -1000);
        if (seen != expected) begin
          mismatches++;
          if (mismatches <= 10)
            fail(
                $sformatf(
                "%s: ctx %0d block (%0d, %0d) is %h, expected %h", name, ctx, bx, by, seen, expected
                ));
        end
        if (once && (!writes_seen.exists(addr) || writes_seen[addr] != 1))
          fail($sformatf(
               "%s: block (%0d, %0d) written %0d times",
               name,
               bx,
               by,
               writes_seen.exists(
                   addr
               ) ? writes_seen[addr] : 0
               ));
      end
    end
    if (mismatches > 0) fail($sformatf("%s: %0d blocks differ", name, mismatches));
    else
      $display(
          "%s: ctx %0d, %0dx%0d %s %s, %0d blocks match (%0d far)",
          name,
          ctx,
          job.width,
          job.height,
          job.fmt == 0 ? "D16" : "D32F",
          job.reversed ? "reversed" : "forward",
          job.blocks * job.rows,
          far_blocks
      );
  endtask

  // ---------------------------------------------------------------------------------------------
  // Memory port model, in the manner of the AXI engine's ports

  int latency_low = 20;
  int latency_high = 80;
  int write_latency = -1;
  int backpressure = 0;
  int max_reads = MAX_READS;
  int error_after = -1;
  int write_error_after = -1;
  logic [NUM_CTX-1:0] faulted;
  int give_up_ctx;
  int discarded_reads;
  int running_ctx;
  longint reads_accepted;
  longint writes_after_stop;

  class dep_store extends asw_unit_mem_pkg::asw_unit_mem_store;
    virtual function beat_t read_beat(int port, mem_req_t req, int beat);
      beat_t data;
      longint unsigned addr;
      job_model_t job;
      int sample_bytes;
      job = model[req.ctx];
      addr = longint'(req.addr) + 32 * longint'(beat);
      sample_bytes = job.fmt == 0 ? 2 : 4;
      for (int b = 0; b < 32; b += sample_bytes) begin
        int unsigned value;
        value = surface_sample(job, addr + 64'(b));
        for (int k = 0; k < sample_bytes; k++) data[8*(b+k)+:8] = 8'(value >> (8 * k));
      end
      return data;
    endfunction

    virtual function void write_beat(mem_req_t req, int beat, wr_beat_t data, cpl_status_e status);
      longint unsigned addr;
      job_model_t job;
      if (status != CPL_OK || stop[req.ctx]) return;
      job  = model[req.ctx];
      addr = longint'(req.addr) + 32 * longint'(beat);
      for (int b = 0; b < 32; b++) begin
        if (data.strobe[b]) begin
          longint unsigned byte_addr;
          longint unsigned offset;
          byte_addr = addr + 64'(b);
          offset = byte_addr - job.dst_base;
          if (byte_addr < job.dst_base || offset / job.dst_pitch >= 64'(job.rows) ||
              offset % job.dst_pitch >= 64'(2 * job.blocks))
            fail($sformatf("write of byte %h, which is no block of the job", byte_addr));
          written[byte_addr] = data.data[8*b+:8];
          if (byte_addr[0] == 1'b0) begin
            if (!data.strobe[b+1]) fail($sformatf("half a block code written at %h", byte_addr));
            if (!writes_seen.exists(byte_addr)) writes_seen[byte_addr] = 0;
            writes_seen[byte_addr]++;
          end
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
      reads_accepted++;
      if (int'(req.ctx) != running_ctx)
        fail($sformatf("read of context %0d while %0d runs", req.ctx, running_ctx));
      else if (!in_source(
              running_ctx, addr
          ) || !in_source(
              running_ctx, addr + 32 * longint'(req.len) + 31
          ))
        fail($sformatf("read %h len %0d outside the depth surface", addr, req.len));
      if (model[req.ctx].fmt == 0 && req.len != 3'd7 && !(req.len == 3'd3 &&
          model[req.ctx].blocks % 2 == 1))
        fail($sformatf("D16 read %h of %0d beats", addr, req.len + 1));
      if (model[req.ctx].fmt == 1 && req.len != 3'd7)
        fail($sformatf("D32F read %h of %0d beats", addr, req.len + 1));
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
      if (stop[req.ctx]) writes_after_stop++;
      if (int'(req.ctx) != running_ctx)
        fail($sformatf("write of context %0d while %0d runs", req.ctx, running_ctx));
      else if (!in_blocks(running_ctx, addr))
        fail($sformatf("write %h outside the block depth surface", addr));
      if (addr[7:0] != 0) fail($sformatf("write %h not 256-byte aligned", addr));
      if (write_error_after == 0) begin
        write_error_after = -1;
        return CPL_ERROR;
      end
      if (write_error_after > 0) write_error_after--;
      if (give_up && int'(req.ctx) == give_up_ctx) return CPL_DISCARD;
      return faulted[req.ctx] ? CPL_DISCARD : CPL_OK;
    endfunction

    virtual function cpl_status_e read_status(int port, mem_req_t req, int beat,
                                              cpl_status_e status);
      if (status == CPL_ERROR) faulted[req.ctx] = 1'b1;
      // The engine discards the beats of a given-up context that it has not issued yet, which
      // the model stands in for by discarding every beat while the give-up is high
      if (status == CPL_OK && give_up && int'(req.ctx) == give_up_ctx) begin
        discarded_reads++;
        return CPL_DISCARD;
      end
      return (status == CPL_OK && faulted[req.ctx]) ? CPL_DISCARD : status;
    endfunction
  endclass

  asw_unit_mem u_mem (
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
      .i_raw_hazard    (1'b0),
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
    dep_store store;
    store = new;
    u_mem.store = store;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n && cycle > 2 && (start_ready || rd_req_valid || wr_req_valid || wr_beat_valid ||
                                release_valid || complete_valid)) begin
      fail("valid or ready output high in reset");
    end
    // Every request is covered by its context's pending bit
    if (rst_n && rd_req_valid && !ctx_pending[rd_req.ctx]) fail("read without its pending bit");
    if (rst_n && wr_req_valid && !ctx_pending[wr_req.ctx]) fail("write without its pending bit");
    if (rst_n && u_mem.outstanding_reads() > 0 && ctx_pending == '0)
      fail("reads in flight with no pending bit");
  end

  // ---------------------------------------------------------------------------------------------
  // Segment port

  seg_release_t releases[$];
  seg_complete_t owed[$];
  int running_index;
  // Row whose write error the completion must carry
  int error_row;
  // The AXI engine's fault stops the context a few cycles after the error response
  bit stop_on_write_error;
  longint release_cycle;
  longint complete_cycle;
  int start_gap;
  int released_reading;

  always @(posedge clk) begin
    if (rst_n && stop_on_write_error && wr_cpl_valid && wr_cpl.status == CPL_ERROR) begin
      stop[wr_cpl.ctx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed.delete();
    end else begin
      if (complete_valid) begin
        complete_cycle = cycle;
        if (owed.size() == 0) begin
          fail($sformatf(
               "completion of ctx %0d segment %0d that is not owed", complete.ctx, complete.index));
        end else begin
          automatic seg_complete_t due = owed.pop_front();
          if (complete.ctx != due.ctx || complete.index != due.index)
            fail($sformatf(
                 "completion of segment %0d, segment %0d was owed first", complete.index, due.index
                 ));
          if (int'(complete.index) == error_row) begin
            if (complete.status != SEG_ERROR)
              fail($sformatf(
                   "segment %0d with a write error completed with status %0d",
                   complete.index,
                   complete.status
                   ));
            error_row = -1;
          end else if (complete.status != SEG_DONE) begin
            fail($sformatf("segment %0d completed with status %0d", complete.index, complete.status
                 ));
          end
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

  task automatic offer(int ctx, int index);
    start_valid = 1'b1;
    start.ctx = ctx_t'(ctx);
    start.index = seg_index_t'(index);
    start.resume = 1'b0;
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

  task automatic wait_quiet(string name);
    int waited = 0;
    while (!u_mem.idle() || ctx_pending != '0) begin
      @(negedge clk);
      waited++;
      if (waited > 100000) begin
        fail($sformatf("%s: the unit never went quiet", name));
        return;
      end
    end
  endtask

  // Every owed completion, then nothing left in the unit or the memory model
  task automatic settle(string name);
    wait_completions(name);
    wait_quiet(name);
  endtask

  task automatic run_job(int ctx, string name);
    run_segments(ctx, 0, model[ctx].rows - 1, name);
    settle(name);
    check_job(ctx, name, 1'b1);
  endtask

  task automatic memory(int low, int high, int pressure);
    latency_low  = low;
    latency_high = high;
    backpressure = pressure;
  endtask

  task automatic fresh();
    writes_seen.delete();
    written.delete();
    faulted = '0;
  endtask

  // End an injected error: the context is stopped and reset as after a fault
  task automatic clear_fault(int ctx);
    error_after = -1;
    write_error_after = -1;
    stop[ctx] = 1'b1;
    wait_quiet("clear fault");
    wait_cycles(10);
    stop[ctx] = 1'b0;
    faulted   = '0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  // Both formats, both directions, on frames that are not multiples of 8 or 16
  task automatic test_formats();
    int sizes[6][2] = '{'{37, 29}, '{130, 72}, '{8, 8}, '{200, 17}, '{72, 40}, '{9, 130}};
    memory(1, 80, 20);
    for (int n = 0; n < 8; n++) begin
      int fmt;
      bit reversed;
      fmt = n % 2;
      reversed = (n / 2) % 2 == 0;
      fresh();
      make_job(n, sizes[n%6][0], sizes[n%6][1], fmt, reversed, 100 + n, 64'(25_600 + 1000 * n),
               reversed ? 64'(0) : 64'h0100_0000 + 64'(n), !reversed);
      run_job(n, $sformatf("formats %0d", n));
    end
  endtask

  // Projections at the ends of the code range and of N
  task automatic test_specials();
    longint unsigned a_values[7] = '{0, 1, 64'hFFFF_FFFF, 64_000, 2_560, 64'h7000_0000, 300};
    longint unsigned b_values[7] = '{0, 64'hFFFF_FFFF, 1, 64'h0080_0000, 0, 3, 64'h00FF_FFFF};
    bit negative_values[7] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1};
    memory(5, 40, 10);
    for (int n = 0; n < 14; n++) begin
      fresh();
      make_job(n % NUM_CTX, 40 + 3 * n, 24 + n, n % 2, (n / 7) == 0, 300 + n, a_values[n%7],
               b_values[n%7], negative_values[n%7]);
      run_job(n % NUM_CTX, $sformatf("specials %0d", n));
    end
  endtask

  // The largest width and height, and random sizes, formats, directions and projections
  task automatic test_extremes();
    memory(1, 100, 15);
    fresh();
    make_job(0, 2152, 24, 0, 1'b0, 1100, 64'd90_000, 64'h0100_0000, 1'b1);
    run_job(0, "extremes 2152x24");
    fresh();
    make_job(1, 2160, 16, 1, 1'b1, 1101, 64'd25_600, 64'd0, 1'b0);
    run_job(1, "extremes 2160x16");
    fresh();
    make_job(2, 20, 2160, 0, 1'b1, 1102, 64'd25_600, 64'd0, 1'b0);
    run_job(2, "extremes 20x2160");
    for (int n = 0; n < 10; n++) begin
      int width;
      int height;
      longint unsigned a;
      longint unsigned b;
      void'($urandom(1200 + n));
      width = $urandom_range(8, 400);
      height = $urandom_range(8, 120);
      a = 64'($urandom) >> $urandom_range(31);
      b = (n % 3 == 0) ? 64'd0 : 64'($urandom) >> $urandom_range(31);
      fresh();
      make_job(n % NUM_CTX, width, height, n % 2, (n / 2) % 2 == 0, 1200 + n, a, b, n % 3 == 2);
      run_job(n % NUM_CTX, $sformatf("extremes random %0d", n));
    end
  endtask

  // Random give-ups and stops at random points of random jobs. A given-up row is redone, and a
  // stopped job is run again from its first row once the context has drained.
  task automatic test_soak();
    int events = 0;
    give_up_ctx = 3;
    for (int n = 0; n < 10; n++) begin
      int row;
      void'($urandom(1300 + n));
      memory($urandom_range(1, 60), $urandom_range(60, 250), $urandom_range(0, 30));
      fresh();
      make_job(3, $urandom_range(8, 700), $urandom_range(8, 64), n % 2, (n / 2) % 2 == 0, 1300 + n,
               64'($urandom) >> $urandom_range(20), 64'($urandom) >> $urandom_range(8, 31),
               n % 3 == 1);
      row = 0;
      while (row < model[3].rows) begin
        seg_release_t result;
        int delay;
        int kind;
        delay = $urandom_range(0, 400);
        kind  = $urandom_range(0, 2);
        offer(3, row);
        while (releases.size() == 0 && delay > 0) begin
          @(negedge clk);
          delay--;
        end
        if (releases.size() == 0 && kind == 0) begin
          give_up = 1'b1;
          events++;
        end else if (releases.size() == 0 && kind == 1) begin
          stop[3] = 1'b1;
          events++;
        end
        wait_release("soak", result);
        give_up = 1'b0;
        if (stop[3]) begin
          if (!(result.status inside {SEG_DONE, SEG_STOPPED}))
            fail($sformatf("soak: stopped row released with status %0d", result.status));
          settle("soak stop");
          stop[3] = 1'b0;
          fresh();
          row = 0;
        end else if (result.status == SEG_DONE) begin
          row++;
        end else if (result.status != SEG_SUSPENDED) begin
          fail($sformatf("soak: row %0d released with status %0d", row, result.status));
          row++;
        end
      end
      settle("soak");
      check_job(3, $sformatf("soak %0d", n), 1'b0);
    end
    $display("soak: %0d give-ups and stops", events);
  endtask

  // Jobs of two contexts row by row, so that every start drops the reads made ahead
  task automatic test_contexts();
    memory(20, 120, 10);
    fresh();
    make_job(2, 300, 47, 1, 1'b1, 400, 64'd51_200, 64'd0, 1'b0);
    make_job(5, 90, 48, 0, 1'b0, 401, 64'd900_000, 64'h0200_0000, 1'b1);
    for (int row = 0; row < 6; row++) begin
      run_segments(2, row, row, "contexts 2");
      run_segments(5, row, row, "contexts 5");
    end
    settle("contexts");
    check_job(2, "contexts 2", 1'b1);
    check_job(5, "contexts 5", 1'b1);
  endtask

  // Preempt holds the reads ahead, and a start of another context follows
  task automatic test_preempt();
    seg_release_t result;
    memory(100, 100, 0);
    fresh();
    make_job(1, 512, 32, 0, 1'b1, 500, 64'd40_000, 64'd0, 1'b0);
    make_job(3, 64, 16, 1, 1'b1, 501, 64'd40_000, 64'd0, 1'b0);
    preempt = 1'b1;
    offer(1, 0);
    wait_release("preempt", result);
    preempt = 1'b0;
    if (u_mem.outstanding_reads() != 0) fail("preempt: reads ahead in flight after the release");
    run_segments(3, 0, 1, "preempt other");
    run_segments(1, 1, 1, "preempt rest");

    // Preempt rising while the next row is read ahead holds those reads, and a start of that
    // row still takes them up
    offer(1, 2);
    wait_cycles(160);
    preempt = 1'b1;
    begin
      longint reads_before;
      reads_before = reads_accepted;
      wait_release("preempt ahead", result);
      if (reads_accepted - reads_before > 1)
        fail($sformatf(
             "preempt ahead: %0d reads accepted after the preempt", reads_accepted - reads_before));
    end
    preempt = 1'b0;
    if (u_mem.outstanding_reads() == 0) fail("preempt ahead: no reads ahead in flight");
    run_segments(1, 3, 3, "preempt rest");
    settle("preempt");
    check_job(1, "preempt 1", 1'b1);
    check_job(3, "preempt 3", 1'b1);
  endtask

  // A stop in mid-row: the row ends at once, its issued requests drain, and nothing of the
  // context is written after the stop
  task automatic test_stop();
    seg_release_t result;
    memory(60, 120, 0);
    fresh();
    make_job(4, 1000, 24, 1, 1'b0, 600, 64'd123_456, 64'h0180_0000, 1'b1);
    run_segments(4, 0, 0, "stop first row");
    offer(4, 1);
    wait_cycles(300);
    writes_after_stop = 0;
    stop[4] = 1'b1;
    wait_release("stop", result);
    if (result.status != SEG_STOPPED)
      fail($sformatf("stop: released with status %0d", result.status));
    wait_quiet("stop");
    if (writes_after_stop != 0)
      fail($sformatf("stop: %0d writes after the stop", writes_after_stop));
    wait_cycles(20);
    stop[4] = 1'b0;
    owed.delete();
    fresh();
    run_job(4, "stop rerun");

    // A stop during the set-up of a row
    fresh();
    offer(4, 1);
    wait_cycles(3);
    stop[4] = 1'b1;
    wait_release("stop in set-up", result);
    if (result.status != SEG_STOPPED)
      fail($sformatf("stop in set-up: released with status %0d", result.status));
    wait_quiet("stop in set-up");

    // A start of a stopped context is taken and released at once
    begin
      longint offered;
      offered = cycle;
      offer(4, 2);
      wait_release("start while stopped", result);
      if (result.status != SEG_STOPPED)
        fail($sformatf("start while stopped: released with status %0d", result.status));
      if (cycle - offered > 10)
        fail($sformatf("start while stopped: released after %0d cycles", cycle - offered));
    end
    stop[4] = 1'b0;

    // A stop at every cycle from a row's start to its first write request, so that stops meet
    // read and write requests in the cycle in which they would first be presented
    begin
      longint started;
      int first_write;
      memory(30, 30, 0);
      write_latency = 30;
      preempt = 1'b1;
      fresh();
      make_job(5, 64, 16, 0, 1'b1, 610, 64'd40_000, 64'd0, 1'b0);
      started = cycle;
      offer(5, 0);
      while (!wr_req_valid) @(negedge clk);
      first_write = int'(cycle - started);
      wait_release("stop sweep", result);
      settle("stop sweep");
      for (int delay = 1; delay <= first_write + 1; delay++) begin
        started = cycle;
        offer(5, 0);
        while (cycle < started + longint'(delay)) @(negedge clk);
        stop[5] = 1'b1;
        wait_release("stop sweep", result);
        if (!(result.status inside {SEG_DONE, SEG_STOPPED}))
          fail($sformatf("stop sweep: released with status %0d", result.status));
        settle("stop sweep");
        stop[5] = 1'b0;
      end
      preempt = 1'b0;
      write_latency = -1;
      memory(60, 120, 0);
    end

    // A stop between rows discards the reads made ahead, and the next row must read again
    fresh();
    run_segments(4, 0, 0, "stop between rows");
    if (u_mem.outstanding_reads() == 0) fail("stop between rows: no reads ahead in flight");
    stop[4] = 1'b1;
    wait_quiet("stop between rows");
    wait_completions("stop between rows");
    stop[4] = 1'b0;
    run_segments(4, 1, model[4].rows - 1, "stop between rows");
    settle("stop between rows");
    check_job(4, "stop between rows", 1'b1);
  endtask

  // A give-up in mid-row drops unissued reads, drains and is redone from the row's start
  task automatic test_give_up();
    seg_release_t result;
    memory(40, 160, 15);
    fresh();
    make_job(6, 600, 40, 0, 1'b1, 700, 64'd77_777, 64'd1000, 1'b0);
    give_up_ctx = 6;
    run_segments(6, 0, 1, "give up rows");
    for (int attempt = 0; attempt < 3; attempt++) begin
      offer(6, 2);
      wait_cycles(100 + 150 * attempt);
      give_up = 1'b1;
      wait_release("give up", result);
      give_up = 1'b0;
      if (result.status != SEG_SUSPENDED)
        fail($sformatf("give up: released with status %0d", result.status));
      if (u_mem.outstanding_reads() != 0) fail("give up: reads in flight at the release");
    end
    // A stop during the drain of a given-up row turns the release into SEG_STOPPED
    offer(6, 2);
    wait_cycles(120);
    give_up = 1'b1;
    wait_cycles(4);
    if (releases.size() != 0) fail("give up then stop: released before the stop");
    stop[6] = 1'b1;
    wait_release("give up then stop", result);
    give_up = 1'b0;
    if (result.status != SEG_STOPPED)
      fail($sformatf("give up then stop: released with status %0d", result.status));
    settle("give up then stop");
    stop[6] = 1'b0;

    // A give-up during the set-up of the redo
    offer(6, 2);
    wait_cycles(2);
    give_up = 1'b1;
    wait_release("give up in set-up", result);
    give_up = 1'b0;
    if (result.status != SEG_SUSPENDED)
      fail($sformatf("give up in set-up: released with status %0d", result.status));
    run_segments(6, 2, 2, "give up redo");

    // A give-up that rises in the cycle of the release: the release stands, and the next row
    // reads again instead of taking up the reads made ahead
    offer(6, 3);
    while (!release_valid) @(negedge clk);
    give_up = 1'b1;
    wait_release("give up at release", result);
    wait_cycles(3);
    give_up = 1'b0;
    if (result.status != SEG_DONE)
      fail($sformatf("give up at release: released with status %0d", result.status));
    run_segments(6, 4, model[6].rows - 1, "give up rest");
    settle("give up");
    check_job(6, "give up", 1'b0);
    $display("give up: %0d read beats and bursts discarded", discarded_reads);
  endtask

  // Error completions of a read and of a write end the row with an error
  task automatic test_error();
    seg_release_t result;
    memory(20, 60, 0);
    fresh();
    make_job(0, 256, 32, 1, 1'b1, 800, 64'd40_000, 64'd0, 1'b0);
    error_after = 30;
    offer(0, 0);
    wait_release("read error", result);
    if (result.status != SEG_ERROR)
      fail($sformatf("read error: released with status %0d", result.status));
    clear_fault(0);
    owed.delete();

    fresh();
    make_job(0, 520, 16, 0, 1'b0, 801, 64'd40_000, 64'h0100_0000, 1'b1);
    write_error_after = 1;
    offer(0, 0);
    wait_release("write error", result);
    if (result.status != SEG_DONE) begin
      fail($sformatf("write error: first row released with status %0d", result.status));
    end
    wait_completions("write error");
    error_row = 1;
    offer(0, 1);
    wait_release("write error", result);
    if (result.status != SEG_DONE)
      fail($sformatf("write error: released with status %0d", result.status));
    wait_completions("write error");
    if (error_row != -1) fail("write error: the row was not completed with its error");
    clear_fault(0);
    fresh();
    run_job(0, "error rerun");

    // The stop of the fault comes before the row's last write response
    fresh();
    make_job(0, 2160, 16, 0, 1'b1, 802, 64'd40_000, 64'd0, 1'b0);
    write_latency = 150;
    write_error_after = 0;
    stop_on_write_error = 1'b1;
    offer(0, 0);
    wait_release("write error and stop", result);
    if (result.status != SEG_STOPPED)
      fail($sformatf("write error and stop: released with status %0d", result.status));
    stop_on_write_error = 1'b0;
    write_latency = -1;
    clear_fault(0);
    owed.delete();
    fresh();
    run_job(0, "error rerun after stop");
  endtask

  // Block reset with reads in flight, and a start in the first cycle after it
  task automatic test_reset();
    memory(50, 150, 0);
    fresh();
    make_job(7, 400, 48, 1, 1'b1, 900, 64'd30_000, 64'd0, 1'b0);
    run_segments(7, 0, 0, "reset first row");
    offer(7, 1);
    wait_cycles(120);
    if (u_mem.outstanding_reads() == 0) fail("reset: no reads in flight at the reset");
    rst_n = 1'b0;
    start_valid = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    releases.delete();
    fresh();
    #1;
    if (!start_ready) fail("reset: not ready in the first cycle after reset");
    offer(7, 0);
    begin
      seg_release_t result;
      wait_release("reset", result);
    end
    run_segments(7, 1, model[7].rows - 1, "reset rerun");
    settle("reset");
    check_job(7, "reset rerun", 1'b1);
  endtask

  // A full eye of each format at 200 cycles of latency, the rows started as soon as the
  // scheduler can after each release
  task automatic full_eye(int fmt, int budget, string label);
    longint first;
    longint total;
    latency_low = 200;
    latency_high = 200;
    write_latency = 200;
    backpressure = 0;
    start_gap = SCHED_START_GAP;
    released_reading = 0;
    fresh();
    make_job(0, 2160, 2160, fmt, 1'b1, 1000 + fmt, 64'd25_600, 64'd0, 1'b0);
    first = cycle;
    run_segments(0, 0, model[0].rows - 1, label);
    wait_completions(label);
    total = complete_cycle - first;
    check_job(0, label, 1'b1);
    $display("%s: %0d of %0d rows released with reads of the next row in flight", label,
             released_reading, model[0].rows);
    $display("PERF dep_unit_full_eye_%s cycles=%0d budget=%0d bytes_per_clock=%.2f", label, total,
             budget, real'(2160 * 2160 * (fmt == 0 ? 2 : 4)) / real'(total));
    if (total > budget)
      fail($sformatf("%s: %0d cycles, over the budget of %0d", label, total, budget));
  endtask

  task automatic test_full_eye();
    full_eye(0, FULL_EYE_D16_BUDGET, "d16");
    full_eye(1, FULL_EYE_D32F_BUDGET, "d32f");
  endtask

  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: depth");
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
    discarded_reads = 0;
    running_ctx = 0;
    start_gap = 0;
    released_reading = 0;
    reads_accepted = 0;
    writes_after_stop = 0;
    error_row = -1;
    stop_on_write_error = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check_examples();
    if (test == "all" || test == "formats") test_formats();
    if (test == "all" || test == "specials") test_specials();
    if (test == "all" || test == "contexts") test_contexts();
    if (test == "all" || test == "preempt") test_preempt();
    if (test == "all" || test == "stop") test_stop();
    if (test == "all" || test == "give_up") test_give_up();
    if (test == "all" || test == "error") test_error();
    if (test == "all" || test == "reset") test_reset();
    if (test == "all" || test == "extremes") test_extremes();
    if (test == "all" || test == "soak") test_soak();
    // Outside the list of all tests, because it runs for minutes
    if (test == "full_eye") test_full_eye();

    wait_cycles(10);
    if (errors == 0) begin
      $display("TEST PASSED: depth %s", test);
      $finish;
    end else begin
      $display("TEST FAILED: depth %s (%0d errors)", test, errors);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
