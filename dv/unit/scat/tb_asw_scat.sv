// Unit testbench of the vector scatter
module tb_asw_scat;

  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;

  localparam string TEST_NAME = "tb_asw_scat";
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int DEFAULT_SEED = 1;
  localparam longint FULL_EYE_BUDGET = 200_000;
  localparam int SCRUB_CYCLES = 10_000;
  // Blocking term of a scatter row at the testbench's 20-cycle latency, with room to spare
  localparam longint STARVED_BOUND = 5_000;
  localparam logic [31:0] UNWRITTEN = 32'hDEAD_BEEF;

  // Clock, reset, cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  int     checked_words;
  string  test;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR: cycle watchdog expired at cycle %0d", cycle);
        $display("TEST FAILED: %s", TEST_NAME);
        $fatal(1, "watchdog");
      end
    end

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED: %s", TEST_NAME);
      $fatal(1, "too many errors");
    end
  endfunction

  // Device under test
  logic                        start_valid;
  logic                        start_ready;
  seg_start_t                  start;
  logic                        release_valid;
  seg_release_t                release_info;
  logic                        complete_valid;
  seg_complete_t               complete;
  scatter_job_t  [NUM_CTX-1:0] scatter_job;
  logic          [NUM_CTX-1:0] stop;
  logic                        rd_req_valid;
  logic                        rd_req_ready;
  mem_req_t                    rd_req;
  logic                        rd_cpl_valid;
  rd_cpl_t                     rd_cpl;
  logic                        wr_req_valid;
  logic                        wr_req_ready;
  mem_req_t                    wr_req;
  logic                        wr_beat_valid;
  logic                        wr_beat_ready;
  wr_beat_t                    wr_beat;
  logic                        wr_cpl_valid;
  wr_cpl_t                     wr_cpl;
  logic          [NUM_CTX-1:0] ctx_pending;
  logic                        count_valid;
  ctx_t                        count_ctx;
  logic          [       31:0] count_saturated;
  logic          [       31:0] count_near;
  logic                        give_up;
  logic          [NUM_CTX-1:0] discard_ready;

  asw_scat u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start_valid   (start_valid),
      .o_start_ready   (start_ready),
      .i_start         (start),
      .i_preempt       (1'b0),
      .i_give_up       (give_up),
      .o_discard_ready (discard_ready),
      .o_release_valid (release_valid),
      .o_release       (release_info),
      .o_complete_valid(complete_valid),
      .o_complete      (complete),
      .o_count_valid   (count_valid),
      .o_count_ctx     (count_ctx),
      .o_count_saturated(count_saturated),
      .o_count_near    (count_near),
      .i_scatter_job   (scatter_job),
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
      .i_wr_cpl        (wr_cpl),
      .o_ctx_pending   (ctx_pending)
  );

  // Memory settings, changed between phases
  int rd_latency_min = 20;
  int rd_latency_max = 20;
  int wr_latency = 30;
  int ready_percent = 100;

  // Bursts starting inside the error range complete with an error
  longint error_low = 0;
  longint error_high = 0;

  function automatic bit in_error(addr_t address);
    return longint'(address) >= error_low && longint'(address) < error_high;
  endfunction

  // Memory image in 32-bit words
  logic [31:0] memory[longint];

  function automatic logic [31:0] read_word(longint address);
    if (memory.exists(address >> 2)) return memory[address>>2];
    return UNWRITTEN;
  endfunction

  function automatic logic [15:0] read_half(longint address);
    logic [31:0] word;
    word = read_word(address);
    return address[1] ? word[31:16] : word[15:0];
  endfunction

  // Destination surfaces of each context's job and of the job before it, for the write check,
  // because the last rows of a job can still be written after the next job has started
  longint dst_low     [2][NUM_CTX];
  longint dst_pitch_of[2][NUM_CTX];
  int     dst_rows    [2][NUM_CTX];
  int     dst_cols    [2][NUM_CTX];

  function automatic bit in_destination(int which, ctx_t ctx, longint address);
    longint offset;
    longint row;
    longint column;
    if (dst_pitch_of[which][ctx] == 0) return 1'b0;
    offset = address - dst_low[which][ctx];
    row = offset / dst_pitch_of[which][ctx];
    column = (offset % dst_pitch_of[which][ctx]) / 4;
    return offset >= 0 && row < dst_rows[which][ctx] && column < dst_cols[which][ctx];
  endfunction

  function automatic void check_write_address(ctx_t ctx, longint address);
    if (!in_destination(0, ctx, address) && !in_destination(1, ctx, address)) begin
      fail($sformatf("write of context %0d at %h outside its destination field", ctx, address));
    end
  endfunction

  // A starved context stands for one without tokens: the AXI engine's port
  // then holds its request, and the requests behind it, in order. A boost lifts
  // the starvation. We model the scheduler's drain boost, which a best-effort
  // context gets while deadline work waits for the unit and keeps while the
  // unit reports pending work of it, until it starts again.
  longint starve_until[NUM_CTX];
  bit deadline_waits;
  logic [NUM_CTX-1:0] best_effort;
  logic [NUM_CTX-1:0] drain_boost;
  logic [NUM_CTX-1:0] starved;

  // The scheduler's give-up stays high until the release. The core passes it to
  // the AXI engine while the unit's discard gate of the context is open, and the
  // engine then discards the context's requests at the port heads, tokens or not.
  int give_up_ctx;
  logic engine_discard;
  int discarded_reads;
  int discarded_writes;
  // Writes taken into the engine's port buffer and not issued for want of tokens. At most two
  // of them are left there when the engine starts to discard for a give-up of their context,
  // and it discards those at the buffer head.
  bit queue_writes;
  bit raw_hazard;
  longint queued_writes[$];
  bit queued_discard[longint];
  int queued_discards;

  assign engine_discard = give_up && discard_ready[give_up_ctx];

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      drain_boost[c] <= rst_n && best_effort[c] && ctx_pending[c] &&
          (deadline_waits || drain_boost[c]) && !(start_valid && start_ready && start.ctx == ctx_t'(c));
      starved[c] <= cycle < starve_until[c] && !drain_boost[c] &&
          !(engine_discard && c == give_up_ctx);
    end
  end

  // The buffered writes are discarded once the engine starts to discard
  logic engine_discard_r;

  always @(posedge clk) begin
    engine_discard_r <= engine_discard;
    if (queue_writes && engine_discard && !engine_discard_r) begin
      for (int k = queued_writes.size() - 1; k >= 0 && k >= queued_writes.size() - 2; k--)
      queued_discard[queued_writes[k]] = 1'b1;
    end
  end

  // The gate opens only for the given-up context
  always @(posedge clk) begin
    if (rst_n && discard_ready != '0 && !(give_up && discard_ready == NUM_CTX'(1) << give_up_ctx))
      fail($sformatf("discard gate %b open without a give-up of that context", discard_ready));
  end

  // Every request presented must be reported as pending work of its context
  always @(posedge clk) begin
    if (rst_n && rd_req_valid && !ctx_pending[rd_req.ctx])
      fail("read request without pending work");
    if (rst_n && wr_req_valid && !ctx_pending[wr_req.ctx])
      fail("write request without pending work");
  end

  // Memory port model
  class scat_store extends asw_unit_mem_pkg::asw_unit_mem_store;
    virtual function beat_t read_beat(int port, mem_req_t req, int beat);
      beat_t  data;
      longint address;
      address = longint'(req.addr) + 32 * beat;
      for (int w = 0; w < 8; w++) data[32*w+:32] = read_word(address + 4 * w);
      return data;
    endfunction

    // Words land as their beats arrive, unless the write was dropped by a stop
    virtual function void write_beat(mem_req_t req, int beat, wr_beat_t data, cpl_status_e status);
      longint address;
      address = longint'(req.addr) + 32 * beat;
      for (int w = 0; w < 8; w++) begin
        if (data.strobe[4*w+:4] == 4'hF) begin
          check_write_address(req.ctx, address + 4 * w);
          if (status != CPL_DISCARD) memory[(address+4*w)>>2] = data.data[32*w+:32];
        end else if (data.strobe[4*w+:4] != 4'h0) begin
          fail("partial word strobe");
        end
      end
    endfunction

    virtual function void error(string message);
      fail(message);
    endfunction

    virtual function cpl_status_e accept_read(int port, mem_req_t req);
      if (engine_discard && int'(req.ctx) == give_up_ctx) begin
        discarded_reads++;
        return CPL_DISCARD;
      end
      return CPL_OK;
    endfunction

    virtual function cpl_status_e accept_write(mem_req_t req);
      if (req.addr[7:0] != '0) fail($sformatf("write burst at %h not on 256 bytes", req.addr));
      if (engine_discard && int'(req.ctx) == give_up_ctx) begin
        discarded_writes++;
        return CPL_DISCARD;
      end
      if (queue_writes) queued_writes.push_back(longint'(req.addr));
      return CPL_OK;
    endfunction

    virtual function cpl_status_e read_status(int port, mem_req_t req, int beat,
                                              cpl_status_e status);
      return (status == CPL_OK && in_error(req.addr)) ? CPL_ERROR : status;
    endfunction

    virtual function cpl_status_e write_status(mem_req_t req, cpl_status_e status);
      longint address;
      address = longint'(req.addr);
      foreach (queued_writes[k]) begin
        if (queued_writes[k] == address) begin
          queued_writes.delete(k);
          break;
        end
      end
      if (queued_discard.exists(address)) begin
        queued_discard.delete(address);
        queued_discards++;
        return CPL_DISCARD;
      end
      return (status == CPL_OK && in_error(req.addr)) ? CPL_ERROR : status;
    endfunction
  endclass

  asw_unit_mem u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_stop          (stop),
      .i_rd_latency_min(rd_latency_min),
      .i_rd_latency_max(rd_latency_max),
      .i_wr_latency_min(wr_latency),
      .i_wr_latency_max(wr_latency),
      .i_ready_percent (ready_percent),
      .i_max_reads     (0),
      .i_max_writes    (0),
      .i_reorder       (1'b0),
      .i_raw_hazard    (raw_hazard),
      .i_rd_hold       (starved[rd_req.ctx]),
      .i_wr_hold       (starved[wr_req.ctx]),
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
    scat_store store;
    store = new;
    u_mem.store = store;
  end

  // Paths reached, read from the design only to count them
  int forwards;
  int stopped_segments;
  int stale_waits;
  int abandoned_bursts;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_splat.compare_valid_r && u_dut.u_splat.compare_match_r != '0) forwards++;
    if (rst_n && u_dut.u_ctrl.state_r == u_dut.u_ctrl.ST_WAIT && u_dut.u_ctrl.row_r == '0
        && u_dut.u_ctrl.tag_stale[u_dut.u_ctrl.tag_r]) begin
      stale_waits++;
    end
    if (rst_n && release_valid && release_info.status == SEG_STOPPED) stopped_segments++;
    if (rst_n && u_dut.u_write.drop_burst && !u_dut.u_write.drop_stopped) abandoned_bursts++;
  end

  // Segment events
  seg_release_t releases[$];
  seg_complete_t completions[$];

  typedef struct {
    int ctx;
    longint saturated;
    longint near_blocks;
  } counts_t;
  counts_t counts[$];

  always @(posedge clk) begin
    if (rst_n && release_valid) releases.push_back(release_info);
    if (rst_n && complete_valid) completions.push_back(complete);
    if (rst_n && count_valid) begin
      counts.push_back('{int'(count_ctx), longint'(count_saturated), longint'(count_near)});
      if (!complete_valid || complete.status != SEG_DONE || complete.ctx != count_ctx) begin
        fail("count pulse outside the completion of a segment done");
      end
    end
  end

  // Job description as the testbench sees it
  typedef struct {
    int     ctx;
    int     width;
    int     height;
    int     phase;
    bit     depth_enable;
    longint src;
    longint src_pitch;
    longint depth;
    longint depth_pitch;
    longint dst;
    longint dst_pitch;
    bit     parallax;
    bit     motion;
    int     tx;
    int     ty;
    int     tz;
    int     focal;
    int     cx;
    int     cy;
  } job_t;

  function automatic longint pitch_for(int bytes);
    return longint'((bytes + 255) / 256 * 256 + 256 * $urandom_range(1));
  endfunction

  function automatic job_t make_job(int ctx, int width, int height, int phase, bit depth_enable,
                                    longint region);
    job_t job;
    job.ctx = ctx;
    job.width = width;
    job.height = height;
    job.phase = phase;
    job.depth_enable = depth_enable;
    job.src_pitch = pitch_for(4 * width);
    job.depth_pitch = pitch_for(2 * width);
    job.dst_pitch = pitch_for(4 * width);
    job.src = region;
    job.depth = job.src + job.src_pitch * height + 256;
    job.dst = job.depth + job.depth_pitch * height + 256;
    job.parallax = 1'b0;
    job.motion = 1'b1;
    job.tx = 0;
    job.ty = 0;
    job.tz = 0;
    job.focal = 0;
    job.cx = 0;
    job.cy = 0;
    return job;
  endfunction

  function automatic void load_job(job_t job);
    scatter_job_t fields;
    fields = '0;
    fields.blocks_wide = 9'(job.width);
    fields.blocks_high = 9'(job.height);
    fields.phase = 10'(job.phase);
    fields.depth_enable = job.depth_enable;
    fields.src_base = addr_t'(job.src);
    fields.src_pitch = 32'(job.src_pitch);
    fields.depth_base = addr_t'(job.depth);
    fields.depth_pitch = 32'(job.depth_pitch);
    fields.dst_base = addr_t'(job.dst);
    fields.dst_pitch = 32'(job.dst_pitch);
    fields.parallax_enable = job.parallax;
    fields.motion_enable = job.motion;
    fields.tx = 16'(job.tx);
    fields.ty = 16'(job.ty);
    fields.tz = 16'(job.tz);
    fields.focal = 16'(job.focal);
    fields.cx = 16'(job.cx);
    fields.cy = 16'(job.cy);
    scatter_job[job.ctx] = fields;
    if (dst_low[0][job.ctx] != job.dst) begin
      dst_low[1][job.ctx]      = dst_low[0][job.ctx];
      dst_pitch_of[1][job.ctx] = dst_pitch_of[0][job.ctx];
      dst_rows[1][job.ctx]     = dst_rows[0][job.ctx];
      dst_cols[1][job.ctx]     = dst_cols[0][job.ctx];
    end
    dst_low[0][job.ctx]      = job.dst;
    dst_pitch_of[0][job.ctx] = job.dst_pitch;
    dst_rows[0][job.ctx]     = job.height;
    dst_cols[0][job.ctx]     = job.width;
  endfunction

  function automatic void clear_destination(job_t job);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) memory[(job.dst+y*job.dst_pitch+4*x)>>2] = UNWRITTEN;
    end
  endfunction

  // Depth code of one block
  function automatic void set_code(job_t job, int x, int y, logic [15:0] code);
    longint address;
    logic [31:0] old;
    address = job.depth + y * job.depth_pitch + 2 * x;
    old = read_word(address);
    if (address[1]) old[31:16] = code;
    else old[15:0] = code;
    memory[address>>2] = old;
  endfunction

  // Source fields. Kinds: 0 random, 1 small motion, 2 all onto one entry, 3 equal splats
  function automatic int random_vector(int kind);
    if (kind == 1) return $urandom_range(128) - 64;
    if ($urandom_range(3) == 0) return $urandom_range(4095) - 2048;
    return $urandom_range(1023) - 512;
  endfunction

  function automatic void fill_source(job_t job, int kind, int depth_range);
    int target_x;
    int target_y;
    target_x = job.width / 2;
    target_y = job.height / 2;
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        int vx;
        int vy;
        logic [15:0] depth;
        logic [31:0] word;
        if (kind == 2) begin
          vx = (target_x - x) * 128;
          vy = (target_y - y) * 128;
        end else if (kind == 3) begin
          vx = 0;
          vy = 0;
        end else begin
          vx = random_vector(kind);
          vy = random_vector(kind);
        end
        word = {8'($urandom), 12'(vy), 12'(vx)};
        memory[(job.src+y*job.src_pitch+4*x)>>2] = word;
        depth = 16'($urandom_range(depth_range));
        set_code(job, x, y, depth);
      end
    end
  endfunction

  // Parallax of one block in 1/16 pixel, from the depth code and the job's camera
  function automatic int leading(longint value);
    for (int b = 62; b >= 0; b--) if (value[b]) return b;
    return -1;
  endfunction

  function automatic longint parallax_part(longint numerator, int lead_s, longint mantissa_r,
                                           int lead_r, output bit held);
    longint magnitude;
    longint mantissa;
    longint q;
    int lead_n;
    int h;
    held = 1'b0;
    if (numerator == 0) return 0;
    magnitude = numerator < 0 ? -numerator : numerator;
    lead_n = leading(magnitude);
    mantissa = lead_n >= 15 ? magnitude >> (lead_n - 15) : magnitude << (15 - lead_n);
    h = lead_s + 50 - lead_n - lead_r;
    q = (mantissa * mantissa_r + (longint'(1) << (h - 1))) >> h;
    if (q > 4095) begin
      q = 4095;
      held = 1'b1;
    end
    return numerator < 0 ? -q : q;
  endfunction

  function automatic void parallax_of(job_t job, int bx, int by, logic [15:0] code,
                                      output longint du, output longint dv, output bit near_block,
                                      output bit held);
    longint depth_fixed;
    longint sum;
    longint mantissa_s;
    longint recip;
    longint mantissa_r;
    longint numerator_x;
    longint numerator_y;
    int exponent;
    int lead_s;
    int lead_r;
    bit held_x;
    bit held_y;
    du = 0;
    dv = 0;
    near_block = 1'b0;
    held = 1'b0;
    if (code == 16'hFFFF) return;
    exponent = int'(code[15:11]);
    if (exponent >= 8) depth_fixed = longint'(2048 + code[10:0]) << (exponent - 8);
    else if (exponent >= 1) depth_fixed = longint'(2048 + code[10:0]) >> (8 - exponent);
    else depth_fixed = longint'(code[10:0]) >> 7;
    sum = depth_fixed + 16 * longint'(job.tz);
    if (sum < 25600) begin
      near_block = 1'b1;
      return;
    end
    lead_s = leading(sum);
    mantissa_s = lead_s >= 23 ? sum >> (lead_s - 23) : sum << (23 - lead_s);
    recip = longint'(asw_recip_model_pkg::reciprocal(asw_recip_model_pkg::wide_t'(mantissa_s)));
    if (recip == (longint'(1) << 24)) begin
      mantissa_r = 32768;
      lead_r = 24;
    end else begin
      mantissa_r = recip >> 8;
      lead_r = 23;
    end
    numerator_x = longint'(job.focal) * job.tx - (128 * bx + 64 - longint'(job.cx)) * job.tz;
    numerator_y = longint'(job.focal) * job.ty - (128 * by + 64 - longint'(job.cy)) * job.tz;
    du = parallax_part(numerator_x, lead_s, mantissa_r, lead_r, held_x);
    dv = parallax_part(numerator_y, lead_s, mantissa_r, lead_r, held_y);
    held = held_x || held_y;
  endfunction

  function automatic longint clamp_vector(longint value, ref bit clamped);
    if (value < -2048) begin
      clamped = 1'b1;
      return -2048;
    end
    if (value > 2047) begin
      clamped = 1'b1;
      return 2047;
    end
    return value;
  endfunction

  longint expected_saturated;
  longint expected_near;

  // Reference of the scatter rules, computed row by row over the whole field
  function automatic void reference(job_t job, ref logic [31:0] expected[]);
    bit     valid [];
    longint depth [];
    longint metric[];
    longint sx_of [];
    longint sy_of [];
    longint key   [];
    logic   [31:0] row_filled[];
    int     count;
    count = job.width * job.height;
    valid = new[count];
    depth = new[count];
    metric = new[count];
    sx_of = new[count];
    sy_of = new[count];
    key = new[count];
    expected = new[count];
    expected_saturated = 0;
    expected_near = 0;
    for (int i = 0; i < count; i++) valid[i] = 0;

    for (int by = 0; by < job.height; by++) begin
      for (int bx = 0; bx < job.width; bx++) begin
        logic [31:0] word;
        longint vx, vy, sx, sy, d, m, dx, dy;
        int i;
        bit wins;
        word = read_word(job.src + by * job.src_pitch + 4 * bx);
        vx = longint'(signed'(word[11:0]));
        vy = longint'(signed'(word[23:12]));
        if (job.parallax && !job.motion) begin
          vx = 0;
          vy = 0;
        end
        d = job.depth_enable ? longint'(read_half(job.depth + by * job.depth_pitch + 2 * bx)) : 0;
        sx = (vx * job.phase + 128) >>> 8;
        sy = (vy * job.phase + 128) >>> 8;
        // A scaled component of 2048 is held at 2047
        if (sx > 2047) sx = 2047;
        if (sy > 2047) sy = 2047;
        if (job.parallax) begin
          longint du;
          longint dv;
          bit near_block;
          bit saturated;
          parallax_of(job, bx, by, 16'(d), du, dv, near_block, saturated);
          if (near_block) begin
            expected_near++;
            continue;
          end
          sx = clamp_vector(sx + du, saturated);
          sy = clamp_vector(sy + dv, saturated);
          if (saturated) expected_saturated++;
        end
        dx = (128 * bx + 64 + sx) >>> 7;
        dy = (128 * by + 64 + sy) >>> 7;
        m  = (sx < 0 ? -sx : sx) + (sy < 0 ? -sy : sy);
        if (dx < 0 || dx >= job.width || dy < 0 || dy >= job.height) continue;
        i = int'(dy) * job.width + int'(dx);
        if (!valid[i]) wins = 1;
        else if (job.depth_enable && d != depth[i]) wins = d < depth[i];
        else wins = m > metric[i];
        if (wins) begin
          valid[i]  = 1;
          depth[i]  = d;
          metric[i] = m;
          sx_of[i]  = sx;
          sy_of[i]  = sy;
        end
      end
    end

    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        int i;
        int left;
        int right;
        int run;
        int pick;
        i = y * job.width + x;
        if (valid[i]) begin
          expected[i] = {8'h00, 12'(sy_of[i]), 12'(sx_of[i])};
          key[i] = job.depth_enable ? depth[i] : metric[i];
          continue;
        end
        left = x - 1;
        while (left >= 0 && !valid[y*job.width+left]) left--;
        right = x + 1;
        while (right < job.width && !valid[y*job.width+right]) right++;
        run  = right - left - 1;
        pick = -1;
        if (run <= 4) begin
          if (left >= 0 && right < job.width) begin
            int l, r;
            bit take_right;
            l = y * job.width + left;
            r = y * job.width + right;
            take_right = job.depth_enable ? depth[r] > depth[l] : metric[r] < metric[l];
            pick = take_right ? r : l;
          end else if (left >= 0) begin
            pick = y * job.width + left;
          end else if (right < job.width) begin
            pick = y * job.width + right;
          end
        end
        if (pick >= 0) begin
          expected[i] = {8'h40, 12'(sy_of[pick]), 12'(sx_of[pick])};
          key[i] = job.depth_enable ? depth[pick] : metric[pick];
        end else begin
          expected[i] = {8'h80, 24'h0};
        end
      end
    end

    // Fill between rows from the row-filled rows above and below, the upper one on a tie
    row_filled = expected;
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        int  i;
        int  up;
        int  down;
        bit  have_up;
        bit  have_down;
        int  pick;
        i = y * job.width + x;
        if (row_filled[i][31:24] != 8'h80) continue;
        up = i - job.width;
        down = i + job.width;
        have_up = y > 0 && row_filled[up][31:24] != 8'h80;
        have_down = y + 1 < job.height && row_filled[down][31:24] != 8'h80;
        if (have_up && have_down) begin
          if (job.depth_enable) pick = key[down] > key[up] ? down : up;
          else pick = key[down] < key[up] ? down : up;
        end else if (have_up) begin
          pick = up;
        end else if (have_down) begin
          pick = down;
        end else begin
          continue;
        end
        expected[i] = {8'h40, row_filled[pick][23:0]};
      end
    end
  endfunction

  task automatic check_destination(job_t job);
    logic [31:0] expected[];
    int mismatches;
    reference(job, expected);
    mismatches = 0;
    $display("job ctx %0d: %0dx%0d blocks, phase %0d, depth %0d", job.ctx, job.width, job.height,
             job.phase, job.depth_enable);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        logic [31:0] seen;
        seen = read_word(job.dst + y * job.dst_pitch + 4 * x);
        checked_words++;
        if (seen !== expected[y*job.width+x]) begin
          mismatches++;
          if (mismatches <= 8) begin
            fail($sformatf(
                 "ctx %0d block (%0d, %0d): expected %h, seen %h",
                 job.ctx,
                 x,
                 y,
                 expected[y*job.width+x],
                 seen
                 ));
          end
        end
      end
    end
    if (mismatches > 8) fail($sformatf("%0d mismatching words in all", mismatches));
    if (job.parallax) begin
      $display("  parallax: %0d saturated, %0d near blocks", expected_saturated, expected_near);
      if (counts.size() != 1) begin
        fail($sformatf("%0d count pulses for one parallax job", counts.size()));
      end else if (counts[0].ctx != job.ctx || counts[0].saturated != expected_saturated ||
                   counts[0].near_blocks != expected_near) begin
        fail($sformatf("counts ctx %0d saturated %0d near %0d, expected ctx %0d, %0d and %0d",
                       counts[0].ctx, counts[0].saturated, counts[0].near_blocks, job.ctx,
                       expected_saturated, expected_near));
      end
    end else if (counts.size() != 0) begin
      fail("count pulse for a job without parallax");
    end
    counts.delete();
  endtask

  // Scheduler stand-in: one segment, then a choice delay as the scheduler has
  task automatic run_segment(int ctx, int index, output seg_status_e status);
    int released;
    released = releases.size();
    start_valid <= 1'b1;
    start.ctx <= ctx_t'(ctx);
    start.index <= seg_index_t'(index);
    start.resume <= 1'b0;
    start.resume_point <= '0;
    do @(posedge clk); while (!start_ready);
    start_valid <= 1'b0;
    while (releases.size() == released) @(posedge clk);
    if (releases[released].ctx != ctx_t'(ctx)) fail("release of the wrong context");
    status = releases[released].status;
    repeat ($urandom_range(24, 12)) @(posedge clk);
  endtask

  task automatic wait_completions(int count);
    longint limit;
    limit = cycle + 20_000;
    while (completions.size() < count && cycle < limit) @(posedge clk);
    if (completions.size() != count) begin
      fail($sformatf("%0d completions, expected %0d", completions.size(), count));
    end
  endtask

  task automatic check_completions(int ctx, int first, int count);
    for (int k = 0; k < count; k++) begin
      seg_complete_t seen;
      seen = completions.pop_front();
      if (seen.ctx != ctx_t'(ctx) || seen.index != seg_index_t'(first + k) || seen.status != SEG_DONE) begin
        fail($sformatf(
             "completion ctx %0d index %0d status %0d, expected ctx %0d index %0d done",
             seen.ctx,
             seen.index,
             seen.status,
             ctx,
             first + k
             ));
      end
    end
  endtask

  task automatic run_job(job_t job, int kind, int depth_range);
    load_job(job);
    fill_source(job, kind, depth_range);
    run_loaded(job);
  endtask

  task automatic run_loaded(job_t job);
    seg_status_e status;
    load_job(job);
    clear_destination(job);
    completions.delete();
    counts.delete();
    for (int k = 0; k < job.height; k++) begin
      run_segment(job.ctx, k, status);
      if (status != SEG_DONE) fail($sformatf("segment %0d released with status %0d", k, status));
    end
    wait_completions(job.height);
    check_completions(job.ctx, 0, job.height);
    check_destination(job);
  endtask

  function automatic int random_phase();
    int phases[8] = '{0, 128, 256, -256, -128, 64, -37, 201};
    if ($urandom_range(1)) return phases[$urandom_range(7)];
    return $urandom_range(512) - 256;
  endfunction

  // One source block, vector and depth
  function automatic void set_block(job_t job, int x, int y, int vx, int vy, int depth);
    memory[(job.src+y*job.src_pitch+4*x)>>2] = {8'h00, 12'(vy), 12'(vx)};
    set_code(job, x, y, 16'(depth));
  endfunction

  // Codes between the exponents given, with some far and some near blocks
  function automatic void fill_codes(job_t job, int low, int high, int far_percent,
                                     int near_percent);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        logic [15:0] code;
        int draw;
        draw = $urandom_range(99);
        if (draw < far_percent) code = 16'hFFFF;
        else if (draw < far_percent + near_percent) code = {5'($urandom_range(11, 0)), 11'($urandom)};
        else code = {5'($urandom_range(high, low)), 11'($urandom)};
        set_code(job, x, y, code);
      end
    end
  endfunction

  // Camera of a parallax job, about the field centre
  function automatic job_t with_parallax(job_t job, bit motion, int translation, int focal_low,
                                         int focal_high);
    job.depth_enable = 1'b1;
    job.parallax = 1'b1;
    job.motion = motion;
    job.tx = $urandom_range(2 * translation) - translation;
    job.ty = $urandom_range(2 * translation) - translation;
    job.tz = $urandom_range(2 * translation) - translation;
    job.focal = $urandom_range(focal_high, focal_low);
    job.cx = 64 * job.width + $urandom_range(2048) - 1024;
    job.cy = 64 * job.height + $urandom_range(2048) - 1024;
    if (job.cx < 0) job.cx = 0;
    if (job.cy < 0) job.cy = 0;
    return job;
  endfunction

  // A job without motion must not read its source field, which is made a read error
  task automatic run_parallax(job_t job);
    if (job.parallax && !job.motion) begin
      error_low  = job.src;
      error_high = job.src + job.src_pitch * job.height;
    end
    run_loaded(job);
    error_low  = 0;
    error_high = 0;
  endtask

  // A word that the rules fix, checked on its own as well as by the reference
  function automatic void expect_word(job_t job, int x, int y, logic [31:0] expected, string what);
    logic [31:0] seen;
    seen = read_word(job.dst + y * job.dst_pitch + 4 * x);
    if (seen !== expected) begin
      fail($sformatf("%s: block (%0d, %0d) is %h, expected %h", what, x, y, seen, expected));
    end
  endfunction

  // Phases
  task automatic phase_directed();
    int phases[5] = '{0, 128, 256, -256, -77};
    foreach (phases[p]) begin
      run_job(make_job(1, 24, 20, phases[p], p[0], 40'h10_0000), 0, 40);
    end
    run_job(make_job(2, 1, 1, 256, 1'b0, 40'h20_0000), 0, 10);
    run_job(make_job(3, 5, 37, -256, 1'b1, 40'h30_0000), 0, 3);
  endtask

  task automatic phase_random(int jobs);
    for (int j = 0; j < jobs; j++) begin
      job_t job;
      job = make_job(
          $urandom_range(
              7
          ),
          $urandom_range(
              70, 1
          ),
          $urandom_range(
              40, 1
          ),
          random_phase(),
          1'($urandom),
          40'h100_0000 + 40'h10_0000 * j
      );
      ready_percent = $urandom_range(100, 50);
      rd_latency_min = $urandom_range(40, 5);
      rd_latency_max = rd_latency_min + $urandom_range(250);
      wr_latency = $urandom_range(250, 5);
      run_job(job, $urandom_range(1), $urandom_range(1) ? 4 : 60000);
    end
    for (int j = 0; j < 6; j++) begin
      job_t job;
      job = make_job($urandom_range(7), $urandom_range(70, 1), $urandom_range(40, 1),
                     random_phase(), 1'b1, 40'h200_0000 + 40'h10_0000 * j);
      job = with_parallax(job, 1'($urandom_range(3) != 0), 800, 9600, 19200);
      ready_percent = $urandom_range(100, 50);
      rd_latency_min = $urandom_range(40, 5);
      rd_latency_max = rd_latency_min + $urandom_range(250);
      wr_latency = $urandom_range(250, 5);
      load_job(job);
      fill_source(job, $urandom_range(1), 0);
      fill_codes(job, 12, 26, 5, 3);
      run_parallax(job);
    end
    ready_percent  = 100;
    rd_latency_min = 20;
    rd_latency_max = 20;
    wr_latency     = 30;
  endtask

  task automatic phase_collide();
    // Every splat of the field lands on the centre entry, one a clock
    run_job(make_job(4, 16, 16, 256, 1'b1, 40'h40_0000), 2, 3);
    run_job(make_job(4, 16, 16, 256, 1'b0, 40'h40_0000), 2, 3);
    run_job(make_job(4, 30, 9, 256, 1'b1, 40'h40_0000), 2, 0);
    // Full ties everywhere, so the first splat of each entry must stay
    run_job(make_job(5, 40, 8, 200, 1'b1, 40'h48_0000), 3, 0);
  endtask

  // The held scaled component of 2048 and the hole fill on equal depths
  task automatic phase_corners();
    job_t job;
    for (int depth_enable = 0; depth_enable < 2; depth_enable++) begin
      // At phase -256, vx = -2048 scales to 2048 and is held at 2047. Splat A (2, 10) lands on
      // (18, 10) after B (10, 2), both with |sx| + |sy| = 2047, so B stays. Unheld, A would
      // move more and win with a stored -2048.
      job = make_job(1, 24, 20, -256, 1'(depth_enable), 40'hF0_0000);
      load_job(job);
      fill_source(job, 3, 0);
      set_block(job, 10, 2, -1024, -1023, 0);
      set_block(job, 2, 10, -2048, 0, 0);
      set_block(job, 5, 0, 0, -2048, 0);
      set_block(job, 1, 1, -2048, -2048, 0);
      run_loaded(job);
      expect_word(job, 18, 10, 32'h003F_F400, "held metric");
      expect_word(job, 5, 16, 32'h007F_F000, "held sy");
      expect_word(job, 17, 17, 32'h007F_F7FF, "held sx and sy");
    end

    // A hole of two between neighbours of equal depth takes the left one, although the right
    // one moves less
    job = make_job(2, 8, 3, 256, 1'b1, 40'hF8_0000);
    load_job(job);
    fill_source(job, 3, 0);
    set_block(job, 0, 1, 5, 0, 50);
    set_block(job, 1, 1, 2047, 0, 9);
    set_block(job, 2, 1, 2047, 0, 9);
    set_block(job, 3, 1, -3, 0, 50);
    run_loaded(job);
    expect_word(job, 1, 1, 32'h4000_0005, "fill on equal depths");
    expect_word(job, 2, 1, 32'h4000_0005, "fill on equal depths");

    // The same row without depth takes the neighbour that moves less, and the left one on a tie
    job.depth_enable = 1'b0;
    run_loaded(job);
    expect_word(job, 1, 1, 32'h4000_0FFD, "fill by motion");
    set_block(job, 0, 1, 4, 0, 50);
    set_block(job, 3, 1, -4, 0, 50);
    run_loaded(job);
    expect_word(job, 2, 1, 32'h4000_0004, "fill on equal motion");

    // An expansion by 1.25 down the field leaves rows 2 and 7 empty. Their entries take the
    // farther of the rows above and below, or without depth the slower, the upper on a tie.
    job = make_job(3, 10, 12, 256, 1'b1, 40'hF4_0000);
    load_job(job);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) set_block(job, x, y, 0, 32 * y, 100 + y);
    end
    run_loaded(job);
    expect_word(job, 4, 2, 32'h4004_0000, "row fill from the farther row below");
    expect_word(job, 4, 7, 32'h400C_0000, "row fill from the farther row below");
    job.depth_enable = 1'b0;
    run_loaded(job);
    expect_word(job, 4, 2, 32'h4002_0000, "row fill from the slower row above");
    job.depth_enable = 1'b1;
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) set_block(job, x, y, 0, 32 * y, 100);
    end
    run_loaded(job);
    expect_word(job, 4, 2, 32'h4002_0000, "row fill on equal depths");

    // The first and last rows have one neighbour each, and a field that every splat leaves
    // stays empty
    job = make_job(3, 7, 5, 256, 1'b0, 40'hF4_0000);
    load_job(job);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) set_block(job, x, y, 0, 128, 0);
    end
    run_loaded(job);
    expect_word(job, 3, 0, 32'h4008_0000, "first row from below");
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) set_block(job, x, y, 0, -128, 0);
    end
    run_loaded(job);
    expect_word(job, 3, 4, 32'h40F8_0000, "last row from above");
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) set_block(job, x, y, 2047, 0, 0);
    end
    run_loaded(job);
    expect_word(job, 3, 2, 32'h8000_0000, "empty field");
    job = make_job(3, 6, 1, 256, 1'b1, 40'hF4_0000);
    load_job(job);
    fill_source(job, 0, 40);
    run_loaded(job);
    phase_parallax_corners();
  endtask

  task automatic phase_parallax_corners();
    job_t job;

    // The specification's example: code 0x87A0 at bx = 200 moves by du = 165. Its far
    // neighbours stay where they are and lose the collision.
    job = make_job(4, 210, 2, 0, 1'b1, 40'hE0_0000);
    job = with_parallax(job, 1'b1, 0, 0, 0);
    job.focal = 16000;
    job.tx = 320;
    job.ty = 0;
    job.tz = -640;
    job.cx = 17280;
    job.cy = 64;
    load_job(job);
    fill_source(job, 3, 0);
    for (int x = 0; x < job.width; x++) set_code(job, x, 0, 16'hFFFF);
    for (int x = 0; x < job.width; x++) set_code(job, x, 1, 16'hFFFF);
    set_code(job, 200, 0, 16'h87A0);
    run_parallax(job);
    expect_word(job, 201, 0, 32'h0000_00A5, "parallax of the example");

    // Saturation near 250 mm at f = 1200 and 50 mm, and near blocks after a 50 mm step
    job = make_job(5, 40, 24, 256, 1'b1, 40'hE8_0000);
    job = with_parallax(job, 1'b1, 800, 19200, 19200);
    job.tx = 800;
    job.tz = -800;
    load_job(job);
    fill_source(job, 1, 0);
    fill_codes(job, 11, 13, 10, 20);
    run_parallax(job);
    if (expected_saturated == 0 || expected_near == 0) fail("no saturated or no near block");

    // Without motion, from a source field that must not be read, at both signs of tz
    for (int k = 0; k < 4; k++) begin
      job = make_job(6, 33, 29, 200, 1'b1, 40'hF0_0000);
      job = with_parallax(job, 1'b0, 800, 9600, 19200);
      job.tz = k[0] ? -800 : 800;
      load_job(job);
      fill_source(job, 0, 0);
      fill_codes(job, 12, 26, 10, 5);
      run_parallax(job);
    end

    // A wall at 1 m with a forward step of 40 mm expands the field, and the fill between rows
    // closes the empty rows
    job = make_job(7, 40, 40, 0, 1'b1, 40'hF8_0000);
    job = with_parallax(job, 1'b0, 0, 0, 0);
    job.focal = 16000;
    job.tz = -640;
    job.cx = 64 * job.width;
    job.cy = 64 * job.height;
    load_job(job);
    fill_source(job, 0, 0);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) set_code(job, x, y, 16'h77A0);
    end
    run_parallax(job);
  endtask

  task automatic full_eye_run(job_t job, string what);
    longint begin_cycle;
    longint cycles;
    seg_status_e status;
    clear_destination(job);
    completions.delete();
    counts.delete();
    begin_cycle = cycle;
    for (int k = 0; k < job.height; k++) begin
      run_segment(job.ctx, k, status);
      if (status != SEG_DONE) fail($sformatf("segment %0d released with status %0d", k, status));
    end
    wait_completions(job.height);
    cycles = cycle - begin_cycle;
    $display("PERF scatter full eye 270x270 blocks%s, 200-cycle latency: %0d cycles (target at most %0d)",
             what, cycles, FULL_EYE_BUDGET);
    if (cycles > FULL_EYE_BUDGET) fail("full-eye scatter over its cycle budget");
    check_completions(job.ctx, 0, job.height);
    check_destination(job);
  endtask

  task automatic phase_full_eye();
    job_t job;
    rd_latency_min = 200;
    rd_latency_max = 200;
    wr_latency = 200;
    job = make_job(0, 270, 270, 128, 1'b1, 40'h1000_0000);
    load_job(job);
    fill_source(job, 0, 60000);
    full_eye_run(job, "");

    // Parallax with motion, as from a head that steps while it turns
    job = make_job(1, 270, 270, 128, 1'b1, 40'h2000_0000);
    job = with_parallax(job, 1'b1, 800, 9600, 19200);
    load_job(job);
    fill_source(job, 1, 0);
    fill_codes(job, 12, 26, 5, 1);
    full_eye_run(job, " with parallax and motion");
    rd_latency_min = 20;
    rd_latency_max = 20;
    wr_latency = 30;
  endtask

  // A request that the unit presents but the memory has not taken yet counts
  // as traffic, or a slow port could let the check pass just before it
  function automatic bit traffic_left();
    return !u_mem.idle() || rd_req_valid || wr_req_valid || wr_beat_valid;
  endfunction

  task automatic drain_memory();
    longint limit;
    limit = cycle + 20_000;
    while (traffic_left() && cycle < limit) @(posedge clk);
    repeat (50) @(posedge clk);
    if (traffic_left()) fail("memory did not drain");
  endtask

  task automatic phase_stop();
    job_t job;
    seg_status_e status;
    int done_segments;
    int stop_row;
    for (int trial = 0; trial < 4; trial++) begin
      // Slow ports in the first trials leave requests waiting when the job is dropped
      ready_percent = trial == 0 ? 30 : trial == 1 ? 5 : 100;
      job = make_job(6, trial >= 2 ? 200 : 40, 40, trial[0] ? 256 : -200, trial[1], 40'h60_0000);
      load_job(job);
      fill_source(job, 0, 100);
      clear_destination(job);
      completions.delete();
      stop_row = 17 + 4 * trial;
      done_segments = 0;
      for (int k = 0; k < job.height; k++) begin
        int released;
        released = releases.size();
        if (k == stop_row) begin
          fork
            begin
              // From trial 2 on, the stop lands while a final row is being written
              if (trial >= 2) repeat (240 + $urandom_range(60)) @(posedge clk);
              else repeat ($urandom_range(40 + 150 * trial, 1)) @(posedge clk);
              stop[job.ctx] <= 1'b1;
            end
          join_none
        end
        run_segment(job.ctx, k, status);
        if (k < stop_row && status != SEG_DONE) fail("segment before the stop not done");
        if (status == SEG_DONE) done_segments++;
        if (status != SEG_DONE) begin
          if (status != SEG_STOPPED) fail($sformatf("stopped segment released with %0d", status));
          break;
        end
      end
      if (trial >= 2) begin
        // Restart the context as soon as its finished segments have completed, as the
        // command processor may. Nothing of the stopped segment may be written after that.
        int writes_before;
        wait_completions(done_segments);
        stop[job.ctx] <= 1'b0;
        @(posedge clk);
        writes_before = u_mem.writes_accepted;
        repeat (1000) @(posedge clk);
        if (u_mem.writes_accepted != writes_before) begin
          fail("write of a stopped segment after its context was restarted");
        end
      end else begin
        // A segment that finished before the stop took effect is still completed
        drain_memory();
        if (completions.size() != done_segments) begin
          fail($sformatf(
               "%0d completions after the stop, expected %0d", completions.size(), done_segments));
        end
        // A start taken while stopped ends at once
        run_segment(job.ctx, 0, status);
        if (status != SEG_STOPPED) fail("start of a stopped context was not stopped");
        stop[job.ctx] <= 1'b0;
        @(posedge clk);
      end
      for (int k = 0; k < completions.size(); k++) begin
        if (completions[k].index != seg_index_t'(k)) fail("completion order after the stop");
      end
      run_job(make_job(6, 33, 21, 170, trial[1], 40'h68_0000), 0, 50);
    end
  endtask

  // Error completions, and a stop that comes between two segments
  task automatic phase_errors();
    job_t job;
    seg_status_e status;
    int errors_seen;

    // A read error on source row 10 ends the segment that needs it
    job = make_job(7, 30, 30, 256, 1'b1, 40'hA0_0000);
    load_job(job);
    fill_source(job, 0, 100);
    clear_destination(job);
    completions.delete();
    error_low  = job.src + 10 * job.src_pitch;
    error_high = error_low + 256;
    for (int k = 0; k < 11; k++) begin
      run_segment(job.ctx, k, status);
      if (k < 10 && status != SEG_DONE) fail("segment before the read error not done");
      if (k == 10 && status != SEG_ERROR) fail($sformatf("read error released with %0d", status));
    end
    stop[job.ctx] <= 1'b1;
    drain_memory();
    if (completions.size() != 10)
      fail($sformatf("%0d completions after a read error", completions.size()));
    stop[job.ctx] <= 1'b0;
    error_low  = 0;
    error_high = 0;
    @(posedge clk);

    // A write error on destination row 0 marks the completion of segment 17, which writes it
    job = make_job(7, 30, 20, -256, 1'b0, 40'hA8_0000);
    load_job(job);
    fill_source(job, 0, 100);
    clear_destination(job);
    completions.delete();
    error_low  = job.dst;
    error_high = error_low + 256;
    for (int k = 0; k < job.height; k++) begin
      run_segment(job.ctx, k, status);
      if (status != SEG_DONE) fail("segment with a write error not released done");
    end
    wait_completions(job.height);
    errors_seen = 0;
    foreach (completions[k]) begin
      if (completions[k].index != seg_index_t'(k)) fail("completion order with a write error");
      if (completions[k].status == SEG_ERROR) errors_seen++;
      if ((completions[k].status == SEG_ERROR) != (k == 17)) begin
        fail($sformatf("segment %0d completed with status %0d", k, completions[k].status));
      end
    end
    if (errors_seen != 1) fail("write error not reported once");
    error_low = 0;
    error_high = 0;

    // A stop between two segments, then the start that the scheduler still holds
    job = make_job(7, 40, 30, 128, 1'b1, 40'hB0_0000);
    load_job(job);
    fill_source(job, 0, 100);
    clear_destination(job);
    completions.delete();
    for (int k = 0; k < 20; k++) run_segment(job.ctx, k, status);
    stop[job.ctx] <= 1'b1;
    repeat (5) @(posedge clk);
    run_segment(job.ctx, 20, status);
    if (status != SEG_STOPPED) fail("start after a stop between segments not stopped");
    drain_memory();
    if (completions.size() != 20)
      fail($sformatf("%0d completions after the stop", completions.size()));
    stop[job.ctx] <= 1'b0;
    @(posedge clk);
    run_job(make_job(7, 21, 33, -64, 1'b1, 40'hB8_0000), 0, 30);
  endtask

  task automatic phase_displace();
    job_t low;
    job_t high;
    seg_status_e status;
    ready_percent = 100;
    low = make_job(1, 50, 30, 256, 1'b1, 40'h70_0000);
    high = make_job(2, 37, 25, -128, 1'b0, 40'h78_0000);
    load_job(low);
    fill_source(low, 0, 1000);
    clear_destination(low);
    load_job(high);
    fill_source(high, 0, 1000);
    clear_destination(high);
    completions.delete();
    for (int k = 0; k < 20; k++) begin
      run_segment(low.ctx, k, status);
      if (status != SEG_DONE) fail("displaced job segment not done");
    end
    for (int k = 0; k < high.height; k++) begin
      run_segment(high.ctx, k, status);
      if (status != SEG_DONE) fail("displacing job segment not done");
    end
    wait_completions(20 + high.height);
    check_completions(low.ctx, 0, 20);
    check_completions(high.ctx, 0, high.height);
    check_destination(high);

    // The restarted job is displaced a second time, in its first rows
    for (int k = 0; k < 6; k++) begin
      run_segment(low.ctx, k, status);
      if (status != SEG_DONE) fail("restarted job segment not done");
    end
    high = make_job(3, 20, 18, 77, 1'b1, 40'h7C_0000);
    load_job(high);
    fill_source(high, 0, 1000);
    clear_destination(high);
    for (int k = 0; k < high.height; k++) begin
      run_segment(high.ctx, k, status);
      if (status != SEG_DONE) fail("second displacing job segment not done");
    end
    wait_completions(6 + high.height);
    check_completions(low.ctx, 0, 6);
    check_completions(high.ctx, 0, high.height);
    check_destination(high);

    for (int k = 0; k < low.height; k++) begin
      run_segment(low.ctx, k, status);
      if (status != SEG_DONE) fail("restarted job segment not done");
    end
    wait_completions(low.height);
    check_completions(low.ctx, 0, low.height);
    check_destination(low);
  endtask

  // Four jobs in a row are dropped after 20 rows with no idle time between
  // them, so the fifth takes the first one's tag while its rows are still in
  // the ring. It is narrower, so an old entry that read as valid would show.
  task automatic phase_tag_wrap();
    job_t job;
    seg_status_e status;
    longint begin_cycle;
    int waits_before;
    repeat (SCRUB_CYCLES) @(posedge clk);
    for (int j = 0; j < 4; j++) begin
      job = make_job(1 + j, 70 - 8 * j, 40, j[0] ? 256 : -256, j[1], 40'hC0_0000 + 40'h4_0000 * j);
      load_job(job);
      fill_source(job, 0, 100);
      clear_destination(job);
      completions.delete();
      waits_before = stale_waits;
      for (int k = 0; k < 20; k++) begin
        run_segment(job.ctx, k, status);
        if (status != SEG_DONE) fail("segment of a dropped job not done");
      end
      if (stale_waits != waits_before) begin
        fail($sformatf("job %0d waited %0d cycles for stale rows", j, stale_waits - waits_before));
      end
      wait_completions(20);
      check_completions(job.ctx, 0, 20);
    end
    job = make_job(5, 40, 30, 128, 1'b1, 40'hD0_0000);
    load_job(job);
    fill_source(job, 0, 100);
    clear_destination(job);
    completions.delete();
    waits_before = stale_waits;
    begin_cycle  = cycle;
    run_segment(job.ctx, 0, status);
    $display("first row of the job that reuses a stale tag released after %0d cycles",
             cycle - begin_cycle);
    if (stale_waits == waits_before) fail("the job with a stale tag did not wait for the scrub");
    for (int k = 1; k < job.height; k++) run_segment(job.ctx, k, status);
    wait_completions(job.height);
    check_completions(job.ctx, 0, job.height);
    check_destination(job);
  endtask

  // Job fields, a random source field and a cleared destination
  task automatic prepare_job(job_t job);
    load_job(job);
    fill_source(job, 0, 1000);
    clear_destination(job);
  endtask

  // Offer a start and return once it is taken
  task automatic offer_segment(int ctx, int index);
    start_valid <= 1'b1;
    start.ctx <= ctx_t'(ctx);
    start.index <= seg_index_t'(index);
    start.resume <= 1'b0;
    start.resume_point <= '0;
    do @(posedge clk); while (!start_ready);
    start_valid <= 1'b0;
  endtask

  // Give the running segment up as the scheduler does, until its release
  task automatic give_up_running(int ctx, string what);
    int released;
    bit own_write;
    released = releases.size();
    give_up_ctx = ctx;
    give_up <= 1'b1;
    while (releases.size() == released) @(posedge clk);
    give_up <= 1'b0;
    if (releases[released].ctx != ctx_t'(ctx) || releases[released].status != SEG_SUSPENDED ||
        releases[released].resume_point != '0) begin
      fail($sformatf(
           "%s: released ctx %0d status %0d resume point %0d",
           what,
           releases[released].ctx,
           releases[released].status,
           releases[released].resume_point
           ));
    end
    if (rd_req_valid) fail($sformatf("%s: read presented at the release", what));
    own_write = wr_req_valid && wr_req.ctx == ctx_t'(ctx) &&
        in_destination(0, wr_req.ctx, wr_req.addr);
    if (own_write) fail($sformatf("%s: write of the given-up job presented at the release", what));
    if (u_mem.outstanding_reads() != 0) fail($sformatf("%s: reads in flight at the release", what));
    repeat ($urandom_range(24, 12)) @(posedge clk);
  endtask

  // Rows of a job, each expected to complete after its release
  task automatic run_rows(job_t job, int first, int last, ref seg_complete_t due[$]);
    seg_status_e status;
    for (int k = first; k <= last; k++) begin
      run_segment(job.ctx, k, status);
      if (status != SEG_DONE)
        fail($sformatf("ctx %0d row %0d released with %0d", job.ctx, k, status));
      expect_done(job, k, due);
    end
  endtask

  // A best-effort job whose context stalls is given up while it waits for a source row, another
  // job runs past its leftovers, the job restarts and is given up again in a final row, a third
  // job runs, and the job then runs whole. Rows released before a give-up still complete.
  task automatic phase_give_up();
    job_t low;
    job_t other;
    job_t third;
    job_t jobs[3];
    seg_complete_t due[$];
    discarded_reads = 0;
    discarded_writes = 0;
    // The job given up twice has parallax, so its counts must come once, from the full run
    low = make_job(1, 50, 30, 256, 1'b1, 40'hE0_0000);
    low = with_parallax(low, 1'b1, 800, 9600, 19200);
    other = make_job(2, 37, 25, -128, 1'b0, 40'hE8_0000);
    third = make_job(3, 20, 18, 77, 1'b1, 40'hEC_0000);
    jobs = '{low, other, third};
    foreach (jobs[j]) prepare_job(jobs[j]);
    fill_codes(low, 12, 26, 5, 3);
    completions.delete();
    counts.delete();

    // The context stalls while row 18 splats, before the read of row 20 begins. Rows 18 and 19
    // still run from the rows read ahead, their final rows wait at the write port, and row 20
    // waits for its source row.
    run_rows(low, 0, 17, due);
    run_row_then_stall(low, 18, due);
    repeat (20) @(posedge clk);
    run_rows(low, 19, 19, due);
    offer_segment(low.ctx, 20);
    repeat (1100) @(posedge clk);
    if (!rd_req_valid || !wr_req_valid) fail("give-up: the stalled context has no request waiting");
    give_up_running(low.ctx, "give-up waiting for a row");
    $display("give-up waiting for a row: released at cycle %0d", cycle);

    // The next job is not held behind the stalled context's leftovers
    run_rows(other, 0, other.height - 1, due);
    starve_until[low.ctx] = 0;

    // Restart from row 0, given up again while row 22 writes its final row
    run_rows(low, 0, 21, due);
    offer_segment(low.ctx, 22);
    while (u_dut.u_ctrl.state_r != u_dut.u_ctrl.ST_FILL) @(posedge clk);
    repeat (8) @(posedge clk);
    give_up_running(low.ctx, "give-up in a final row");
    $display("give-up in a final row: released at cycle %0d", cycle);

    run_rows(third, 0, third.height - 1, due);
    run_rows(low, 0, low.height - 1, due);

    check_due(due, "give-up");
    check_destination(low);
    check_destination(other);
    check_destination(third);
    $display("give-up: %0d reads and %0d writes discarded, %0d queued bursts dropped",
             discarded_reads, discarded_writes, abandoned_bursts);
    if (discarded_reads == 0 || discarded_writes == 0)
      fail("give-up: no read or no write discarded");
    if (abandoned_bursts == 0) fail("give-up: no queued burst of a given-up job dropped");
    drain_memory();
    repeat (10) @(posedge clk);
    if (ctx_pending != '0) fail($sformatf("pending work %b after the unit drained", ctx_pending));
    give_up_earlier_job();
    give_up_at_row_end();
    give_up_then_stop();
  endtask

  // A row ends in the cycle in which give_up rises, so its release stands and the job goes on,
  // while the bursts of its final rows still wait unissued in the engine's port buffer. Those
  // rows were released done and are not redone, so the unit must keep the engine from
  // discarding them, and their words must be written and the rows completed done.
  task automatic phase_give_up_queued();
    job_t job;
    seg_complete_t due[$];
    int released;
    job = make_job(5, 40, 24, 200, 1'b1, 40'hC0_0000);
    prepare_job(job);
    completions.delete();
    run_rows(job, 0, 16, due);

    raw_hazard = 1'b1;
    wr_latency = 5000;
    queue_writes = 1'b1;
    run_rows(job, 17, 17, due);
    released = releases.size();
    offer_segment(job.ctx, 18);
    @(negedge clk);
    while (!u_dut.u_ctrl.segment_done) @(negedge clk);
    if (queued_writes.size() == 0) fail("queued: no write waiting in the buffer");
    give_up_ctx = job.ctx;
    give_up <= 1'b1;
    while (releases.size() == released) @(posedge clk);
    if (releases[released].status != SEG_DONE)
      fail($sformatf("queued: row 18 released with %0d", releases[released].status));
    expect_done(job, 18, due);
    @(posedge clk);
    give_up <= 1'b0;
    queue_writes = 1'b0;
    wr_latency = 30;

    run_rows(job, 19, job.height - 1, due);
    check_due(due, "row end with writes queued");
    check_destination(job);
    raw_hazard = 1'b0;
    $display("queued: %0d writes discarded in the engine's buffer", queued_discards);
    if (queued_discards != 0) fail("queued: a write of a released row was discarded");
  endtask

  // A stop during the drain of a given-up row turns its release into SEG_STOPPED
  task automatic give_up_then_stop();
    job_t job;
    seg_complete_t due[$];
    int released;
    job = make_job(6, 40, 24, -90, 1'b1, 40'hC8_0000);
    prepare_job(job);
    completions.delete();
    run_rows(job, 0, 16, due);
    released = releases.size();
    offer_segment(job.ctx, 17);
    while (u_dut.u_ctrl.state_r != u_dut.u_ctrl.ST_SPLAT) @(posedge clk);
    give_up_ctx = job.ctx;
    give_up <= 1'b1;
    repeat (2) @(posedge clk);
    stop[job.ctx] <= 1'b1;
    while (releases.size() == released) @(posedge clk);
    give_up <= 1'b0;
    if (releases[released].status != SEG_STOPPED) begin
      fail($sformatf("give-up and stop: released with %0d", releases[released].status));
    end
    drain_memory();
    wait_completions(due.size());
    foreach (due[k]) begin
      if (completions.size() == 0) break;
      if (completions[0].index != due[k].index) fail("give-up and stop: completion order");
      void'(completions.pop_front());
    end
    stop[job.ctx] <= 1'b0;
    @(posedge clk);
    run_loaded(job);
  endtask

  // Completions in order, every one done
  task automatic check_due(ref seg_complete_t due[$], input string what);
    wait_completions(due.size());
    foreach (due[k]) begin
      seg_complete_t seen;
      if (completions.size() == 0) break;
      seen = completions.pop_front();
      if (seen != due[k]) begin
        fail($sformatf(
             "%s: completion %0d is ctx %0d index %0d status %0d, expected ctx %0d index %0d done",
             what,
             k,
             seen.ctx,
             seen.index,
             seen.status,
             due[k].ctx,
             due[k].index
             ));
      end
    end
    due.delete();
  endtask

  // The last rows of a job wait at the write port when the next job of the same context is
  // given up. Those rows stand, so the engine must not discard anything of the context until
  // they are written, and the give-up waits for them.
  task automatic give_up_earlier_job();
    job_t first;
    job_t second;
    seg_complete_t due[$];
    int released;
    int discards;
    first  = make_job(4, 20, 12, 256, 1'b1, 40'hD0_0000);
    second = make_job(4, 30, 20, 128, 1'b1, 40'hD8_0000);
    prepare_job(first);
    completions.delete();
    run_rows(first, 0, 10, due);
    run_row_then_stall(first, 11, due);

    prepare_job(second);
    repeat (20) @(posedge clk);
    offer_segment(second.ctx, 0);
    repeat (1100) @(posedge clk);
    if (!wr_req_valid || wr_req.ctx != ctx_t'(first.ctx)) fail("earlier job: no write waiting");
    released = releases.size();
    discards = discarded_reads + discarded_writes;
    fork
      give_up_running(second.ctx, "give-up behind an earlier job");
      begin
        repeat (2000) @(posedge clk);
        if (releases.size() != released) fail("earlier job: released while its writes waited");
        if (discarded_reads + discarded_writes != discards)
          fail("earlier job: a request discarded while the earlier rows waited");
        starve_until[first.ctx] = 0;
      end
    join
    check_due(due, "earlier job");
    check_destination(first);
    run_rows(second, 0, second.height - 1, due);
    check_due(due, "job after the earlier one");
    check_destination(second);
    $display("give-up behind an earlier job: released at cycle %0d", cycle);
  endtask

  // A row that ends in the cycle in which give_up rises keeps its release, and the job goes
  // on. The unit never took the give-up, so the engine discards none of its requests.
  task automatic give_up_at_row_end();
    job_t job;
    seg_complete_t due[$];
    int released;
    int discards;
    job = make_job(5, 40, 24, 200, 1'b1, 40'hC0_0000);
    prepare_job(job);
    completions.delete();
    run_rows(job, 0, 17, due);
    discards = discarded_reads + discarded_writes;
    released = releases.size();
    offer_segment(job.ctx, 18);
    while (u_dut.u_ctrl.state_r != u_dut.u_ctrl.ST_SPLAT) @(posedge clk);
    starve_until[job.ctx] = cycle + 1_000_000;
    give_up_ctx = job.ctx;
    @(negedge clk);
    while (!u_dut.u_ctrl.segment_done) @(negedge clk);
    give_up <= 1'b1;
    while (releases.size() == released) @(posedge clk);
    if (releases[released].status != SEG_DONE) begin
      fail($sformatf("row end: released with %0d", releases[released].status));
    end
    expect_done(job, 18, due);
    repeat (6) @(posedge clk);
    give_up <= 1'b0;
    repeat (20) @(posedge clk);
    starve_until[job.ctx] = 0;
    run_rows(job, 19, job.height - 1, due);
    check_due(due, "row end");
    check_destination(job);
    if (discarded_reads + discarded_writes != discards)
      fail("row end: a request of the running job discarded");
  endtask

  // A row released done, expected to complete
  function automatic void expect_done(job_t job, int index, ref seg_complete_t due[$]);
    seg_complete_t entry;
    entry.ctx = ctx_t'(job.ctx);
    entry.index = seg_index_t'(index);
    entry.status = SEG_DONE;
    due.push_back(entry);
  endfunction

  // The context stalls while the row splats, and the row still ends from the row read ahead
  task automatic run_row_then_stall(job_t job, int index, ref seg_complete_t due[$]);
    int released;
    released = releases.size();
    offer_segment(job.ctx, index);
    while (u_dut.u_ctrl.state_r != u_dut.u_ctrl.ST_SPLAT) @(posedge clk);
    starve_until[job.ctx] = cycle + 1_000_000;
    while (releases.size() == released) @(posedge clk);
    if (releases[released].status != SEG_DONE) begin
      fail($sformatf("row %0d before the stall not done", index));
    end
    expect_done(job, index, due);
  endtask

  // A deadline job displaces a best-effort job whose context then has no tokens
  task automatic phase_displace_starved();
    job_t low;
    job_t high;
    seg_status_e status;
    longint begin_cycle;
    longint waited;
    low  = make_job(1, 64, 40, 256, 1'b1, 40'h90_0000);
    high = make_job(2, 64, 20, 128, 1'b1, 40'h98_0000);
    load_job(low);
    fill_source(low, 0, 1000);
    clear_destination(low);
    load_job(high);
    fill_source(high, 0, 1000);
    clear_destination(high);
    completions.delete();
    best_effort[low.ctx] = 1'b1;
    for (int k = 0; k < 20; k++) begin
      if (k == 19) begin
        starve_until[low.ctx] = cycle + 50_000;
        deadline_waits = 1;
      end
      run_segment(low.ctx, k, status);
      if (status != SEG_DONE) fail("displaced job segment not done");
    end
    begin_cycle = cycle;
    fork
      begin
        do @(posedge clk); while (!(start_valid && start_ready));
        deadline_waits = 0;
      end
    join_none
    run_segment(high.ctx, 0, status);
    waited = cycle - begin_cycle;
    $display("PERF first row of the displacing job released after %0d cycles (bound %0d)", waited,
             STARVED_BOUND);
    if (waited > STARVED_BOUND) begin
      fail("the displacing job waited past the blocking bound");
    end
    for (int k = 1; k < high.height; k++) run_segment(high.ctx, k, status);
    wait_completions(20 + high.height);
    completions.delete();
    check_destination(high);
    drain_memory();
    repeat (10) @(posedge clk);
    if (ctx_pending != '0)
      fail($sformatf("pending work %b reported after the unit drained", ctx_pending));
    if (drain_boost[low.ctx]) fail("drain boost kept after the unit drained");
    starve_until[low.ctx] = 0;
    best_effort[low.ctx]  = 1'b0;
  endtask

  task automatic phase_reset();
    job_t job;
    seg_status_e status;
    job = make_job(3, 64, 40, 256, 1'b1, 40'h80_0000);
    load_job(job);
    fill_source(job, 0, 100);
    clear_destination(job);
    ready_percent = 70;
    fork
      begin
        for (int k = 0; k < job.height; k++) run_segment(job.ctx, k, status);
      end
      begin
        repeat (3000) @(posedge clk);
      end
    join_any
    disable fork;
    // Reset in mid-traffic, then a start in the first cycle after it
    rst_n <= 1'b0;
    start_valid <= 1'b0;
    repeat (3) @(posedge clk);
    if (start_ready || release_valid || complete_valid || rd_req_valid || wr_req_valid ||
        wr_beat_valid) begin
      fail("valid or ready output high in reset");
    end
    releases.delete();
    completions.delete();
    rst_n <= 1'b1;
    job = make_job(3, 45, 31, -100, 1'b1, 40'h88_0000);
    load_job(job);
    fill_source(job, 0, 100);
    clear_destination(job);
    for (int k = 0; k < job.height; k++) begin
      run_segment(job.ctx, k, status);
      if (status != SEG_DONE) fail("segment after reset not done");
    end
    wait_completions(job.height);
    check_completions(job.ctx, 0, job.height);
    check_destination(job);
    ready_percent = 100;
  endtask

  // Sequence
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    checked_words = 0;
    forwards = 0;
    stopped_segments = 0;
    abandoned_bursts = 0;
    rst_n = 1'b0;
    start_valid = 1'b0;
    start = '0;
    stop = '0;
    give_up = 1'b0;
    give_up_ctx = 0;
    queue_writes = 1'b0;
    raw_hazard = 1'b0;
    queued_discards = 0;
    scatter_job = '0;
    foreach (starve_until[c]) starve_until[c] = 0;
    deadline_waits = 0;
    best_effort = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test)
      "random": begin
        phase_directed();
        phase_random(12);
      end
      "collide": phase_collide();
      "stop": begin
        phase_stop();
        phase_displace();
        phase_tag_wrap();
        phase_errors();
      end
      "reset": phase_reset();
      "corners": phase_corners();
      "give_up": phase_give_up();
      "give_up_queued": phase_give_up_queued();
      "displace_starved": phase_displace_starved();
      "full_eye": begin
        repeat (SCRUB_CYCLES) @(posedge clk);
        phase_full_eye();
      end
      default: fail({"unknown test ", test});
    endcase

    $display("checked %0d destination words; %0d reads, %0d writes", checked_words,
             u_mem.reads_done, u_mem.writes_completed);
    $display("%0d forwarded splats, %0d stopped segments", forwards, stopped_segments);
    if (test == "collide" && forwards == 0) fail("no splat was forwarded");
    if (test == "stop" && stopped_segments == 0) fail("no segment was stopped");
    if (errors == 0 && checked_words > 0) begin
      $display("TEST PASSED: %s", TEST_NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s", TEST_NAME);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
