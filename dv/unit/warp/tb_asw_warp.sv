// Unit testbench of the warp pipeline
module tb_asw_warp;

  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;

  localparam string TEST_NAME = "tb_asw_warp";
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int DEFAULT_SEED = 1;
  localparam int FILL_BEATS = 8;
  localparam int WORDS_PER_BEAT = 8;
  localparam int QUIET_CYCLES = 300;
  // Vector latency that stands for reads stalled behind their context's
  // tokens, and the bound on a give-up that must not wait for them
  localparam int STALL_CYCLES = 20_000;
  localparam int RESUME_RELEASE_CYCLES = 2_000;

  // Clock, reset, cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  int     checked_beats;
  int     checked_pixels;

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

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED: %s", TEST_NAME);
      $fatal(1, "too many errors");
    end
  endtask

  // Device under test
  logic                         start_valid;
  logic                         start_ready;
  seg_start_t                   start;
  logic                         preempt;
  logic                         release_valid;
  seg_release_t                 release_info;
  logic         [  NUM_CTX-1:0] ctx_busy;
  warp_job_t    [  NUM_CTX-1:0] warp_job;
  ctx_cfg_t     [  NUM_CTX-1:0] ctx_cfg;
  logic         [  NUM_CTX-1:0] stop;
  logic                         tc_invalidate_valid;
  ctx_t                         tc_invalidate_ctx;
  logic                         tc_req_valid;
  logic                         tc_req_ready;
  tc_req_t                      tc_req;
  logic         [TC_USER_W-1:0] tc_req_user;
  logic                         tc_rsp_valid;
  logic                         tc_rsp_ready;
  tc_texels_t                   tc_rsp_texels;
  logic         [TC_USER_W-1:0] tc_rsp_user;
  logic                         rd_req_valid;
  logic                         rd_req_ready;
  mem_req_t                     rd_req;
  logic                         rd_cpl_valid;
  rd_cpl_t                      rd_cpl;
  logic                         pix_valid;
  logic                         pix_ready;
  pixel_beat_t                  pix;
  logic                         give_up;
  logic                         give_up_valid;
  ctx_t                         give_up_ctx;
  seg_index_t                   give_up_strip;
  logic                         restart_valid;
  seg_index_t                   restart_point;
  logic         [  NUM_CTX-1:0] input_held;
  logic         [  NUM_CTX-1:0] discard_ready;
  logic         [  NUM_CTX-1:0] given_up_ctx;

  asw_warp u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start_valid        (start_valid),
      .o_start_ready        (start_ready),
      .i_start              (start),
      .i_preempt            (preempt),
      .i_give_up            (give_up),
      .o_release_valid      (release_valid),
      .o_release            (release_info),
      .o_ctx_busy           (ctx_busy),
      .o_discard_ready      (discard_ready),
      .i_warp_job           (warp_job),
      .i_ctx_cfg            (ctx_cfg),
      .i_stop               (stop),
      .o_tc_invalidate_valid(tc_invalidate_valid),
      .o_tc_invalidate_ctx  (tc_invalidate_ctx),
      .o_tc_req_valid       (tc_req_valid),
      .i_tc_req_ready       (tc_req_ready),
      .o_tc_req             (tc_req),
      .o_tc_req_user        (tc_req_user),
      .i_tc_rsp_valid       (tc_rsp_valid),
      .o_tc_rsp_ready       (tc_rsp_ready),
      .i_tc_rsp_texels      (tc_rsp_texels),
      .i_tc_rsp_user        (tc_rsp_user),
      .o_rd_req_valid       (rd_req_valid),
      .i_rd_req_ready       (rd_req_ready),
      .o_rd_req             (rd_req),
      .i_rd_cpl_valid       (rd_cpl_valid),
      .i_rd_cpl             (rd_cpl),
      .o_pix_valid          (pix_valid),
      .i_pix_ready          (pix_ready),
      .o_pix                (pix),
      .o_give_up_valid      (give_up_valid),
      .o_give_up_ctx        (give_up_ctx),
      .o_give_up_strip      (give_up_strip),
      .i_restart_valid      (restart_valid),
      .i_restart_point      (restart_point),
      .i_input_held         (input_held),
      .o_suspended          (),
      .o_suspended_strip    (),
      .i_redo_valid         ('0),
      .i_redo_busy          ('0),
      .i_redo_strip         ('0),
      .i_redo_point         ('0)
  );

  // Traffic settings, changed between phases
  int pix_ready_percent = 100;
  int tc_ready_percent = 100;
  int tc_rsp_percent = 100;
  int tc_latency_min = 4;
  int tc_latency_max = 4;
  int rd_ready_percent = 100;
  int rd_latency_min = 20;
  int rd_latency_max = 20;

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // Source texels, a hash of the surface base and the texel position stands in for the image
  function automatic texel_t texel_value(addr_t base, longint x, longint y);
    logic [63:0] h;
    h = (64'(base) << 20) ^ (64'(x) << 16) ^ 64'(y);
    h = h * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  // Vector field memory image, one 32-bit word per block
  logic [31:0] field_memory[longint];

  function automatic logic [31:0] field_word(longint address);
    if (field_memory.exists(address)) return field_memory[address];
    return 32'hDEAD_0000 ^ 32'(address);
  endfunction

  // Reference model of the warp arithmetic, in 64-bit integers
  typedef struct {
    int     ctx;
    int     strip;
    int     width;
    int     height;
    int     strip_rows;
    int     rows;
    int     top;
    int     format;
    bit     zero_field;
    longint src_base;
    longint field_base;
    longint field_pitch;
    int     coeff[9];
  } job_view_t;

  longint seed_table[256];

  function automatic longint clamp_long(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint sign12(logic [11:0] value);
    return longint'(signed'(value));
  endfunction

  function automatic longint channel_of(texel_t texel, int format, int index);
    if (format == 0) return longint'(8'(texel >> (8 * index)));
    if (index == 3) return longint'(texel[31:30]);
    return longint'(10'(texel >> (10 * index)));
  endfunction

  function automatic texel_t reference_pixel(job_view_t job, int x, int y);
    longint u, v, cx, cy, cd, m, s, e1, r1, e2, r, a, b, px, py, vx, vy;
    longint sx, sy, x0, x1, y0, y1, ax, ay;
    longint h[9];
    texel_t t00, t10, t01, t11;
    texel_t result;
    int k;
    logic [7:0] seed_index;
    for (int i = 0; i < 9; i++) h[i] = longint'(job.coeff[i]);
    u  = 2 * x + 1;
    v  = 2 * y + 1;
    cx = h[0] * u + h[1] * v + h[2] * 8192;
    cy = h[3] * u + h[4] * v + h[5] * 8192;
    cd = h[6] * u + h[7] * v + h[8] * 8192;

    // Reciprocal of the clamped denominator
    cd = clamp_long(cd, 64'sd1 << 37, (64'sd1 << 47) - 1);
    k  = 46;
    while (((cd >> k) & 1) == 0) k--;
    m = cd >> (k - 23);
    seed_index = m[22:15];
    s = seed_table[seed_index];
    e1 = ((64'sd1 << 40) - m * s) >>> 16;
    r1 = (s * e1) >>> 15;
    e2 = ((64'sd1 << 48) - m * r1) >>> 23;
    r = (r1 * e2 + (64'sd1 << 23)) >>> 24;

    // Projected position
    a = clamp_long(cx >>> (k - 20), -(64'sd1 << 23), (64'sd1 << 23) - 1);
    b = clamp_long(cy >>> (k - 20), -(64'sd1 << 23), (64'sd1 << 23) - 1);
    px = (a * r + (64'sd1 << 23)) >>> 24;
    py = (b * r + (64'sd1 << 23)) >>> 24;

    // Vector lookup
    vx = 0;
    vy = 0;
    if (!job.zero_field) begin
      longint fx_full, fy_full, bx, by, fx, fy, bw, bh;
      longint col[2], row[2], weight[4];
      logic [31:0] word[4];
      bw        = (longint'(job.width) + 7) / 8;
      bh        = (longint'(job.height) + 7) / 8;
      fx_full   = px - 1024;
      fy_full   = py - 1024;
      bx        = fx_full >>> 11;
      by        = fy_full >>> 11;
      fx        = (fx_full >>> 7) & 15;
      fy        = (fy_full >>> 7) & 15;
      col[0]    = clamp_long(bx, 0, bw - 1);
      col[1]    = clamp_long(bx + 1, 0, bw - 1);
      row[0]    = clamp_long(by, 0, bh - 1);
      row[1]    = clamp_long(by + 1, 0, bh - 1);
      word[0]   = field_word(job.field_base + row[0] * job.field_pitch + col[0] * 4);
      word[1]   = field_word(job.field_base + row[0] * job.field_pitch + col[1] * 4);
      word[2]   = field_word(job.field_base + row[1] * job.field_pitch + col[0] * 4);
      word[3]   = field_word(job.field_base + row[1] * job.field_pitch + col[1] * 4);
      weight[0] = (16 - fx) * (16 - fy);
      weight[1] = fx * (16 - fy);
      weight[2] = (16 - fx) * fy;
      weight[3] = fx * fy;
      for (int i = 0; i < 4; i++) begin
        vx += weight[i] * sign12(word[i][11:0]);
        vy += weight[i] * sign12(word[i][23:12]);
      end
      vx = (vx + 8) >>> 4;
      vy = (vy + 8) >>> 4;
    end

    // Sample position and edge clamp
    sx = clamp_long(px - vx - 128, 0, 256 * (longint'(job.width) - 1));
    sy = clamp_long(py - vy - 128, 0, 256 * (longint'(job.height) - 1));
    x0 = sx >> 8;
    y0 = sy >> 8;
    x1 = (x0 + 1 < longint'(job.width)) ? x0 + 1 : x0;
    y1 = (y0 + 1 < longint'(job.height)) ? y0 + 1 : y0;
    ax = sx & 255;
    ay = sy & 255;

    // Texel filter
    t00 = texel_value(addr_t'(job.src_base), x0, y0);
    t10 = texel_value(addr_t'(job.src_base), x1, y0);
    t01 = texel_value(addr_t'(job.src_base), x0, y1);
    t11 = texel_value(addr_t'(job.src_base), x1, y1);
    result = '0;
    for (int c = 0; c < 4; c++) begin
      longint top, bottom;
      texel_t value;
      top    = channel_of(t00, job.format, c) * (256 - ax) + channel_of(t10, job.format, c) * ax;
      bottom = channel_of(t01, job.format, c) * (256 - ax) + channel_of(t11, job.format, c) * ax;
      value  = texel_t'((top * (256 - ay) + bottom * ay + 32768) >> 16);
      if (job.format == 0) result |= value << (8 * c);
      else if (c == 3) result |= value << 30;
      else result |= value << (10 * c);
    end
    return result;
  endfunction

  // +test=give_up_drain adds a give-up while the context's previous strip
  // still waits for its vector reads, and +test=give_up_resume one of a strip
  // resumed at once after its suspension while its earlier run's reads stall.
  // Both are read in one block, so that the random sequence of the other
  // processes stays as it was.
  bit check_drain;
  bit check_resume;

  initial begin
    check_drain  = $test$plusargs("test=give_up_drain");
    check_resume = $test$plusargs("test=give_up_resume");
  end

  // Runs in start order, each checked against the walk order
  typedef struct {
    job_view_t job;
    int        segments;
    int        next_segment;
    int        next_beat;
    int        end_segment;
    bit        released;
    bit        stopped;
    bit        given_up;
    bit        unchecked;
    bit        discarded;
  } run_t;

  run_t runs[$];

  function automatic bit same_strip(run_t a, run_t b);
    return a.job.ctx == b.job.ctx && a.job.strip == b.job.strip && a.job.src_base == b.job.src_base;
  endfunction

  // AXI engine discard of the given-up context. The engine sees the unit's
  // give-up only while the unit's discard_ready bit of the context is high.
  int give_up_discards;
  int discard_waits;
  int earlier_discards;

  function automatic bit give_up_discard(int ctx);
    return give_up && given_up_ctx[ctx] && discard_ready[ctx] && !stop[ctx];
  endfunction

  // A discarded read or tile fill of a context must not meet a beat of an
  // earlier strip of it that is still on its way to the pixel port. A run not
  // yet released is marked, and fails at its release unless it was given up.
  // An earlier run of the given-up strip is part of the give-up, so it is
  // marked and its pixels are checked for position only.
  task automatic note_discard(int ctx, string what);
    give_up_discards++;
    foreach (runs[i]) begin
      bit in_flight;
      bit given_up_strip;
      in_flight = !run_finished(runs[i]) && !runs[i].stopped &&
          !(runs[i].given_up && runs[i].released);
      given_up_strip = i < runs.size() - 1 && same_strip(runs[i], runs[runs.size()-1]);
      if (runs[i].job.ctx == ctx && in_flight) begin
        if (runs[i].released && !runs[i].given_up && given_up_strip) earlier_discards++;
        if (runs[i].released && !runs[i].given_up && !given_up_strip) begin
          fail($sformatf(
               "%s of context %0d discarded while its released strip %0d still had beats in flight",
               what,
               ctx,
               runs[i].job.strip
               ));
        end
        runs[i].discarded = 1'b1;
      end
    end
  endtask

  function automatic int blocks_of(job_view_t job);
    return (job.width + 63) / 64;
  endfunction

  function automatic int segment_beats(job_view_t job, int segment);
    int block;
    block = segment / job.rows;
    if (block == blocks_of(job) - 1) return ((((job.width - 1) % 64) + 1) + 3) / 4;
    return 16;
  endfunction

  function automatic bit run_finished(run_t run);
    return run.released && !run.stopped && run.next_segment >= run.end_segment;
  endfunction

  // A stopped run also ends where a beat of another context or strip arrives
  function automatic bit run_passed(run_t run);
    if (run_finished(run)) return 1'b1;
    if (run.given_up && run.released && !run.stopped) return 1'b1;
    return run.stopped && run.released && (int'(pix.ctx) != run.job.ctx
        || int'(pix.strip) != run.job.strip);
  endfunction

  // Pixel port checker
  initial
    forever begin
      @(posedge clk);
      if (rst_n && pix_valid && pix_ready) begin
        while (runs.size() > 0 && run_passed(runs[0])) void'(runs.pop_front());
        if (runs.size() == 0) begin
          fail($sformatf("unexpected beat x=%0d y=%0d", pix.x, pix.y));
        end else begin
          run_t             run;
          int               block;
          int               row;
          int               beats;
          int               x;
          int               y;
          logic [LANES-1:0] lanes;
          bit               seg_last;
          bit               strip_last;
          run   = runs[0];
          block = run.next_segment / run.job.rows;
          row   = run.next_segment % run.job.rows;
          beats = segment_beats(run.job, run.next_segment);
          x     = 64 * block + 4 * run.next_beat;
          y     = run.job.top + row;
          for (int l = 0; l < LANES; l++) lanes[l] = x + l < run.job.width;
          seg_last   = run.next_beat == beats - 1;
          strip_last = seg_last && run.next_segment == run.segments - 1;
          if (run.next_segment >= run.segments) begin
            fail("beat past the end of the strip");
          end else if (int'(pix.ctx) != run.job.ctx || int'(pix.strip) != run.job.strip
                     || int'(pix.x) != x || int'(pix.y) != y || pix.lane_valid != lanes
                     || pix.segment_last != seg_last || pix.strip_last != strip_last) begin
            fail($sformatf(
                 {
                   "beat ctx %0d strip %0d x %0d y %0d lanes %b marks %b%b, ",
                   "expected ctx %0d strip %0d x %0d y %0d lanes %b marks %b%b"
                 },
                 pix.ctx,
                 pix.strip,
                 pix.x,
                 pix.y,
                 pix.lane_valid,
                 pix.segment_last,
                 pix.strip_last,
                 run.job.ctx,
                 run.job.strip,
                 x,
                 y,
                 lanes,
                 seg_last,
                 strip_last
                 ));
          end else if (!run.stopped && !run.given_up && !run.discarded) begin
            for (int l = 0; l < LANES; l++) begin
              if (lanes[l]) begin
                texel_t expected;
                expected = reference_pixel(run.job, x + l, y);
                checked_pixels++;
                if (pix.pixels[l] !== expected) begin
                  fail($sformatf(
                       "pixel (%0d,%0d) ctx %0d is %08h, expected %08h",
                       x + l,
                       y,
                       run.job.ctx,
                       pix.pixels[l],
                       expected
                       ));
                end
              end
            end
          end
          checked_beats++;
          if (seg_last) begin
            runs[0].next_segment = run.next_segment + 1;
            runs[0].next_beat    = 0;
          end else begin
            runs[0].next_beat = run.next_beat + 1;
          end
        end
      end
    end

  // Tile cache model with in-order responses after a latency
  typedef struct {
    tc_texels_t           texels;
    logic [TC_USER_W-1:0] user;
    longint               due;
    int                   ctx;
    bit                   failed;
  } tc_item_t;

  tc_item_t               tc_queue            [$];
  logic     [NUM_CTX-1:0] invalidate_expected;
  logic     [NUM_CTX-1:0] first_strip_pending;
  int                     tc_requests;

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        tc_queue.delete();
        tc_req_ready <= 1'b0;
        tc_rsp_valid <= 1'b0;
      end else begin
        if (tc_rsp_valid && tc_rsp_ready) void'(tc_queue.pop_front());

        if (tc_req_valid && tc_req_ready) begin
          tc_item_t item;
          tc_requests++;
          if (tc_req.src_base != warp_job[tc_req.ctx].src_base
            || tc_req.src_pitch != warp_job[tc_req.ctx].src_pitch) begin
            fail($sformatf("tile request of context %0d names another surface", tc_req.ctx));
          end
          if (first_strip_pending[tc_req.ctx]) begin
            fail($sformatf("tile request of context %0d before its invalidate", tc_req.ctx));
          end
          for (int l = 0; l < LANES; l++) begin
            item.texels[4*l+0] = texel_value(tc_req.src_base, longint'(tc_req.quads[l].x0),
                                             longint'(tc_req.quads[l].y0));
            item.texels[4*l+1] = texel_value(tc_req.src_base, longint'(tc_req.quads[l].x1),
                                             longint'(tc_req.quads[l].y0));
            item.texels[4*l+2] = texel_value(tc_req.src_base, longint'(tc_req.quads[l].x0),
                                             longint'(tc_req.quads[l].y1));
            item.texels[4*l+3] = texel_value(tc_req.src_base, longint'(tc_req.quads[l].x1),
                                             longint'(tc_req.quads[l].y1));
          end
          item.user   = tc_req_user;
          item.due    = cycle + longint'($urandom_range(tc_latency_max, tc_latency_min));
          item.ctx    = int'(tc_req.ctx);
          item.failed = 1'b0;
          tc_queue.push_back(item);
        end

        // A request waiting while its context's fills are discarded is
        // answered with what a failed fill leaves
        foreach (tc_queue[i]) begin
          if (!tc_queue[i].failed && give_up_discard(tc_queue[i].ctx)) begin
            tc_queue[i].failed = 1'b1;
            note_discard(tc_queue[i].ctx, "tile fill");
          end
        end

        tc_req_ready <= chance(tc_ready_percent);

        if (!(tc_rsp_valid && !tc_rsp_ready)) begin
          tc_rsp_valid <= 1'b0;
          if (tc_queue.size() > 0) begin
            if (tc_queue[0].due <= cycle && chance(tc_rsp_percent)) begin
              tc_rsp_valid  <= 1'b1;
              tc_rsp_texels <= tc_queue[0].failed ? ~tc_queue[0].texels : tc_queue[0].texels;
              tc_rsp_user   <= tc_queue[0].user;
            end
          end
        end
      end
    end

  // Vector port responder, in order per context, contexts interleaved, reads of
  // stopped and given-up contexts discarded
  typedef struct {
    mem_req_t request;
    longint   due;
    int       beat;
  } vec_item_t;

  vec_item_t vec_queue       [NUM_CTX] [$];
  job_view_t field_job       [NUM_CTX];
  int        vec_requests;
  int        vec_outstanding;

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        for (int c = 0; c < NUM_CTX; c++) vec_queue[c].delete();
        vec_outstanding = 0;
        rd_req_ready <= 1'b0;
        rd_cpl_valid <= 1'b0;
      end else begin
        int first;
        bit sent;
        if (rd_req_valid && rd_req_ready) begin
          vec_item_t item;
          job_view_t job;
          longint offset;
          longint row;
          vec_requests++;
          vec_outstanding++;
          job    = field_job[rd_req.ctx];
          offset = longint'(rd_req.addr) - job.field_base;
          row    = offset / job.field_pitch;
          if (job.zero_field) fail("vector read for a job with a zero field");
          if (rd_req.len != 3'd7 || rd_req.addr[7:0] != 8'h00)
            fail("vector read is not one aligned segment");
          if (offset < 0 || row >= (longint'(job.height) + 7) / 8
            || (offset % job.field_pitch) >= ((longint'(job.width) + 7) / 8 * 4 + 255) / 256 * 256) begin
            fail($sformatf(
                 "vector read at %h outside the field of context %0d", rd_req.addr, rd_req.ctx));
          end
          item.request = rd_req;
          item.due     = cycle + longint'($urandom_range(rd_latency_max, rd_latency_min));
          item.beat    = 0;
          vec_queue[rd_req.ctx].push_back(item);
        end

        rd_req_ready <= chance(rd_ready_percent);
        rd_cpl_valid <= 1'b0;
        first = int'($urandom_range(NUM_CTX - 1));
        sent  = 1'b0;
        for (int i = 0; i < NUM_CTX; i++) begin
          ctx_t c;
          c = ctx_t'(first + i);
          if (!sent && vec_queue[c].size() > 0 && (vec_queue[c][0].due <= cycle || stop[c]
              || (give_up_discard(
                  c
              ) && vec_queue[c][0].beat == 0))) begin
            vec_item_t item;
            rd_cpl_t   completion;
            bit        discard;
            item = vec_queue[c][0];
            discard = stop[c] || (give_up_discard(c) && item.beat == 0);
            if (discard && !stop[c]) note_discard(c, "vector read");
            completion.ctx = c;
            completion.tag = item.request.tag;
            completion.status = discard ? CPL_DISCARD : CPL_OK;
            completion.last = item.beat == FILL_BEATS - 1 || (discard && item.beat == 0);
            for (int w = 0; w < WORDS_PER_BEAT; w++) begin
              completion.data[32*w+:32] =
                  field_word(longint'(item.request.addr) + 32 * item.beat + 4 * w);
            end
            rd_cpl_valid <= 1'b1;
            rd_cpl       <= completion;
            sent = 1'b1;
            if (completion.last) begin
              void'(vec_queue[c].pop_front());
              vec_outstanding--;
            end else begin
              vec_queue[c][0].beat = item.beat + 1;
            end
          end
        end
      end
    end

  // Strip writer side of a give-up. At the first cycle of the warp's give-up
  // we take as requested a random number of the segments that have fully
  // left the pixel port, at most two fewer than all of them, and answer that
  // count as the restart point after a random delay. While an earlier run of
  // the strip still has beats to deliver, we count that run's segments
  // instead. Beats of the context seen at the port hold the release off for a
  // few cycles, as the writer's input buffer would.
  int     restart_expected;
  int     restart_delay;
  int     hold_tail;
  longint give_up_cycle;
  longint crossed_cycle;
  bit     give_up_taken;
  int     give_ups_taken;
  int     give_up_beats;
  int     give_up_stands;
  bit     held_1;
  bit     held_2;

  initial
    forever begin
      @(posedge clk);
      held_2 = held_1;
      held_1 = input_held[give_up_ctx];
      if (!rst_n) begin
        given_up_ctx  = '0;
        give_up_taken = 1'b0;
      end else begin
        if (release_valid && give_up_taken && held_2) begin
          fail("given-up strip released while the writer held its beats");
        end
        if (start_valid && start_ready) give_up_taken = 1'b0;
        if (pix_valid && pix_ready) begin
          crossed_cycle = cycle;
          if (give_up_taken) give_up_beats++;
        end
        if (give_up_valid && !discard_ready[give_up_ctx]) discard_waits++;
        if (give_up_valid && !give_up_taken) begin
          int completed;
          give_up_taken = 1'b1;
          give_up_cycle = cycle;
          give_ups_taken++;
          completed = runs.size() > 0 ? runs[runs.size()-1].next_segment : 0;
          for (int i = runs.size() - 2; i >= 0; i--) begin
            bit earlier_run;
            earlier_run = same_strip(runs[i], runs[runs.size()-1]) && !runs[i].stopped;
            if (earlier_run && !run_finished(runs[i])) completed = runs[i].next_segment;
          end
          restart_expected = completed - int'($urandom_range(2));
          if (restart_expected < 0) restart_expected = 0;
          restart_delay = int'($urandom_range(8, 1));
          hold_tail = int'($urandom_range(3));
          if (runs.size() > 0) runs[runs.size()-1].given_up = 1'b1;
          if (int'(give_up_ctx) != start_ctx || int'(give_up_strip) != start_strip) begin
            fail("give-up names another strip");
          end
        end
      end
    end

  always @(negedge clk) begin
    restart_valid <= give_up_taken && cycle - give_up_cycle >= longint'(restart_delay);
    restart_point <= seg_index_t'(restart_expected);
    input_held    <= '0;
    if (give_up_taken && cycle - crossed_cycle < longint'(hold_tail))
      input_held[give_up_ctx] <= 1'b1;
  end

  // Pixel port backpressure
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) pix_ready <= 1'b0;
      else pix_ready <= chance(pix_ready_percent);
    end

  // Invalidates and releases
  seg_release_t release_queue[$];

  initial
    forever begin
      @(posedge clk);
      if (rst_n && tc_invalidate_valid) begin
        if (!invalidate_expected[tc_invalidate_ctx]) begin
          fail($sformatf("unexpected invalidate of context %0d", tc_invalidate_ctx));
        end
        invalidate_expected[tc_invalidate_ctx] = 1'b0;
        first_strip_pending[tc_invalidate_ctx] = 1'b0;
      end
      if (rst_n && release_valid) release_queue.push_back(release_info);
    end

  // Context busy flags against our own count of beats in flight. A run's beat
  // count is known once it is released done or suspended. A stopped run has
  // drained once its flag is low after the release, and no beat of it may follow.
  typedef struct {
    int width;
    int height;
    int strip_rows;
    int strip;
    int first;
    int total;
    int delivered;
    bit released;
    bit stopped;
  } busy_run_t;

  busy_run_t busy_runs      [NUM_CTX] [$];
  int        busy_active    [NUM_CTX];
  longint    busy_tc_seen   [NUM_CTX];
  longint    busy_delivered [NUM_CTX];
  int        busy_reads     [NUM_CTX];
  longint    drain_cycles;
  int        drained_runs;
  int        stopped_drains;

  function automatic int run_beats(busy_run_t run, int last);
    int top;
    int rows;
    int beats;
    top   = run.strip * run.strip_rows;
    rows  = (run.height - top < run.strip_rows) ? run.height - top : run.strip_rows;
    beats = 0;
    for (int segment = run.first; segment < last; segment++) begin
      if (segment / rows == (run.width + 63) / 64 - 1) beats += (((run.width - 1) % 64) + 4) / 4;
      else beats += 16;
    end
    return beats;
  endfunction

  function automatic int run_segments(busy_run_t run);
    int top;
    top = run.strip * run.strip_rows;
    return ((run.width + 63) / 64) * ((run.height - top < run.strip_rows) ? run.height - top
        : run.strip_rows);
  endfunction

  function automatic bit busy_run_open(busy_run_t run);
    return !run.released || run.total < 0 || run.delivered < run.total;
  endfunction

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          busy_runs[c].delete();
          busy_active[c]    = 0;
          busy_tc_seen[c]   = 0;
          busy_delivered[c] = 0;
          busy_reads[c]     = 0;
        end
      end else begin
        // Checks of the flags as they stand after the previous edge
        for (int c = 0; c < NUM_CTX; c++) begin
          bit must;
          bit may;
          must = busy_tc_seen[c] > busy_delivered[c] || busy_reads[c] != 0;
          may  = busy_active[c] != 0;
          foreach (busy_runs[c][i]) begin
            if (busy_runs[c][i].released && busy_runs[c][i].total > busy_runs[c][i].delivered) begin
              must = 1'b1;
            end
            if (busy_run_open(busy_runs[c][i])) may = 1'b1;
          end
          if (must && !ctx_busy[c]) begin
            fail($sformatf("busy flag of context %0d low with beats in flight", c));
          end
          if (ctx_busy[c] && !may) begin
            fail($sformatf("busy flag of context %0d high with nothing in flight", c));
          end
          if (ctx_busy[c] && busy_active[c] == 0) drain_cycles++;
          if (!ctx_busy[c] && busy_active[c] == 0) begin
            foreach (busy_runs[c][i]) begin
              if (busy_runs[c][i].stopped && busy_runs[c][i].total < 0) begin
                busy_runs[c][i].total = busy_runs[c][i].delivered;
                if (busy_runs[c][i].delivered != 0) stopped_drains++;
              end
            end
          end
        end

        // Events of this edge
        if (start_valid && start_ready) begin
          busy_run_t run;
          run.width      = int'(warp_job[start.ctx].width);
          run.height     = int'(warp_job[start.ctx].height);
          run.strip_rows = int'(warp_job[start.ctx].strip_rows);
          run.strip      = int'(start.index);
          run.first      = start.resume ? int'(start.resume_point) : 0;
          run.total      = -1;
          run.delivered  = 0;
          run.released   = 1'b0;
          run.stopped    = 1'b0;
          busy_runs[start.ctx].push_back(run);
          busy_active[start.ctx]++;
        end
        if (release_valid) begin
          ctx_t c;
          c = release_info.ctx;
          for (int i = busy_runs[c].size() - 1; i >= 0; i--) begin
            if (!busy_runs[c][i].released) begin
              busy_runs[c][i].released = 1'b1;
              if (release_info.status == SEG_DONE) begin
                busy_runs[c][i].total = run_beats(busy_runs[c][i], run_segments(busy_runs[c][i]));
              end else if (release_info.status == SEG_SUSPENDED && give_up_taken) begin
                busy_runs[c][i].total = busy_runs[c][i].delivered;
                if (ctx_busy[c]) fail("given-up strip released with beats in flight");
              end else if (release_info.status == SEG_SUSPENDED) begin
                busy_runs[c][i].total = run_beats(busy_runs[c][i], int'(release_info.resume_point));
              end else begin
                busy_runs[c][i].stopped = 1'b1;
              end
              busy_active[c]--;
              break;
            end
          end
        end
        if (tc_req_valid && tc_req_ready) busy_tc_seen[tc_req.ctx]++;
        if (rd_req_valid && rd_req_ready) busy_reads[rd_req.ctx]++;
        if (rd_cpl_valid && rd_cpl.last) busy_reads[rd_cpl.ctx]--;
        if (pix_valid && pix_ready) begin
          int c;
          bit taken;
          c     = int'(pix.ctx);
          taken = 1'b0;
          busy_delivered[c]++;
          foreach (busy_runs[c][i]) begin
            if (!taken && busy_run_open(busy_runs[c][i])) begin
              busy_runs[c][i].delivered++;
              taken = 1'b1;
            end
          end
          if (!taken) fail($sformatf("beat of context %0d after its busy flag fell", c));
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          while (busy_runs[c].size() > 0) begin
            if (busy_run_open(busy_runs[c][0])) break;
            void'(busy_runs[c].pop_front());
            drained_runs++;
          end
        end
      end
    end

  // Jobs
  function automatic job_view_t make_job(int ctx, int width, int height, int strip_rows, int format,
                                         bit zero_field, int coeff[9], int vector_range);
    job_view_t job;
    longint    blocks_wide;
    longint    blocks_high;
    job.ctx         = ctx;
    job.strip       = 0;
    job.width       = width;
    job.height      = height;
    job.strip_rows  = strip_rows;
    job.format      = format;
    job.zero_field  = zero_field;
    job.src_base    = ((longint'(ctx) + 1) << 32) | (longint'($urandom_range(255)) << 16);
    job.field_base  = ((longint'(ctx) + 1) << 28) | (longint'($urandom_range(255)) << 12);
    blocks_wide     = (longint'(width) + 7) / 8;
    blocks_high     = (longint'(height) + 7) / 8;
    job.field_pitch = (blocks_wide * 4 + 255) / 256 * 256 + 256 * longint'($urandom_range(1));
    for (int i = 0; i < 9; i++) job.coeff[i] = coeff[i];
    if (!zero_field) begin
      for (longint by = 0; by < blocks_high; by++) begin
        for (longint bx = 0; bx < blocks_wide; bx++) begin
          logic [11:0] vx;
          logic [11:0] vy;
          vx = 12'($urandom_range(2 * vector_range) - vector_range);
          vy = 12'($urandom_range(2 * vector_range) - vector_range);
          field_memory[job.field_base+by*job.field_pitch+bx*4] = {8'($urandom), vy, vx};
        end
      end
    end
    return job;
  endfunction

  // Present the job and homography of a context, as the command processor and registers would
  task automatic present_job(job_view_t job);
    warp_job[job.ctx]             <= '0;
    warp_job[job.ctx].width       <= coord_t'(job.width);
    warp_job[job.ctx].height      <= coord_t'(job.height);
    warp_job[job.ctx].format      <= texel_format_e'(job.format);
    warp_job[job.ctx].zero_field  <= job.zero_field;
    warp_job[job.ctx].strip_rows  <= 7'(job.strip_rows);
    warp_job[job.ctx].src_base    <= addr_t'(job.src_base);
    warp_job[job.ctx].src_pitch   <= 32'(((job.width + 7) / 8) * 256);
    warp_job[job.ctx].field_base  <= addr_t'(job.field_base);
    warp_job[job.ctx].field_pitch <= 32'(job.field_pitch);
    for (int i = 0; i < 9; i++) ctx_cfg[job.ctx].homography[i] <= h_coeff_t'(job.coeff[i]);
    field_job[job.ctx] = job;
  endtask

  // Start a strip-run and wait for its release, with a preempt or stop after a delay
  seg_status_e strip_status;
  int          strip_point;

  int          start_ctx;
  int          start_strip;
  bit          strip_given_up;

  task automatic run_strip(job_view_t job, int strip, bit resume, int point, int preempt_after,
                           int stop_after, int give_up_after = -1);
    seg_status_e status;
    int          end_point;
    run_t        run;
    longint      started;
    int          strips;
    run.job = job;
    run.job.strip = strip;
    run.job.top = strip * job.strip_rows;
    run.job.rows    = (job.height - run.job.top < job.strip_rows) ? job.height - run.job.top
        : job.strip_rows;
    run.segments = blocks_of(job) * run.job.rows;
    run.next_segment = resume ? point : 0;
    run.next_beat = 0;
    run.end_segment = run.segments;
    run.released = 1'b0;
    run.stopped = 1'b0;
    run.given_up = 1'b0;
    run.unchecked = 1'b0;
    run.discarded = 1'b0;
    strips = (job.height + job.strip_rows - 1) / job.strip_rows;
    if (strip >= strips) fail("test asks for a strip past the frame");

    start_valid        <= 1'b1;
    start.ctx          <= ctx_t'(job.ctx);
    start.index        <= seg_index_t'(strip);
    start.resume       <= resume;
    start.resume_point <= seg_index_t'(resume ? point : 0);
    start_ctx   = job.ctx;
    start_strip = strip;
    do @(posedge clk); while (!start_ready);
    if (strip == 0 && !resume) begin
      invalidate_expected[job.ctx] = 1'b1;
      first_strip_pending[job.ctx] = 1'b1;
    end
    runs.push_back(run);
    start_valid <= 1'b0;
    started = cycle;

    while (release_queue.size() == 0) begin
      @(posedge clk);
      if (preempt_after >= 0 && cycle - started == longint'(preempt_after)) preempt <= 1'b1;
      if (stop_after >= 0 && cycle - started == longint'(stop_after)) begin
        stop[job.ctx] <= 1'b1;
        invalidate_expected[job.ctx] = 1'b1;
      end
      // -2 raises the give-up at the strip's last beat, -3 together with a
      // preempt as the walk reaches a preemption point
      if ((give_up_after >= 0 && cycle - started == longint'(give_up_after))
          || (give_up_after == -2 && !give_up && u_dut.u_walk.running_r
          && u_dut.u_walk.strip_last)
          || (give_up_after == -3 && !give_up && u_dut.u_walk.running_r
          && u_dut.u_walk.issue && u_dut.u_walk.segment_last
          && !u_dut.u_walk.strip_last)) begin
        give_up <= 1'b1;
        if (give_up_after == -3) preempt <= 1'b1;
        given_up_ctx[job.ctx] = 1'b1;
        runs[runs.size()-1].unchecked = 1'b1;
      end
    end
    preempt <= 1'b0;
    give_up <= 1'b0;
    given_up_ctx   = '0;
    strip_given_up = runs[runs.size()-1].given_up;
    if (runs[runs.size()-1].unchecked && !strip_given_up) give_up_stands++;
    begin
      seg_release_t released;
      released  = release_queue.pop_front();
      status    = released.status;
      end_point = int'(released.resume_point);
      if (int'(released.ctx) != job.ctx) fail("release names another context");
      for (int i = runs.size() - 1; i >= 0; i--) begin
        if (!runs[i].released) begin
          runs[i].released = 1'b1;
          if (runs[i].discarded && status != SEG_STOPPED
              && !(status == SEG_SUSPENDED && runs[i].given_up)) begin
            fail($sformatf(
                 "a read of context %0d was discarded while strip %0d ran, released %s",
                 job.ctx,
                 strip,
                 status.name()
                 ));
          end
          if (status == SEG_SUSPENDED && runs[i].given_up) begin
            if (end_point != restart_expected) begin
              fail($sformatf(
                   "given up with restart point %0d, expected %0d", end_point, restart_expected));
            end
          end else if (status == SEG_SUSPENDED) begin
            runs[i].end_segment = end_point;
            if (end_point <= run.next_segment || end_point >= run.segments) begin
              fail($sformatf(
                   "suspended at %0d, run started at %0d of %0d",
                   end_point,
                   run.next_segment,
                   run.segments
                   ));
            end
            if (preempt_after < 0 && give_up_after != -3) fail("suspended without preempt");
          end else if (status == SEG_STOPPED) begin
            runs[i].stopped = 1'b1;
            if (stop_after < 0) fail("stopped without stop");
          end else if (status == SEG_DONE && runs[i].given_up) begin
            fail("given-up strip released done");
          end else if (status != SEG_DONE) begin
            fail("release with an error status");
          end
          break;
        end
      end
    end
    strip_status = status;
    strip_point  = end_point;
  endtask

  // Run every strip of a job in order
  function automatic bit context_busy(int ctx);
    foreach (runs[i]) begin
      if (runs[i].job.ctx == ctx && !run_finished(runs[i])) return 1'b1;
    end
    return vec_queue[ctx].size() != 0;
  endfunction

  task automatic run_job(job_view_t job);
    int strips;
    while (context_busy(job.ctx)) @(posedge clk);
    present_job(job);
    @(posedge clk);
    strips = (job.height + job.strip_rows - 1) / job.strip_rows;
    for (int s = 0; s < strips; s++) begin
      run_strip(job, s, 1'b0, 0, -1, -1);
      if (strip_status != SEG_DONE) fail("strip not done");
    end
  endtask

  // Wait until every beat has left and no read is outstanding
  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      @(posedge clk);
      if (pix_valid || tc_queue.size() != 0 || vec_outstanding != 0) quiet = 0;
      else quiet++;
    end
    while (runs.size() > 0 && (run_finished(
        runs[0]
    ) || runs[0].stopped || (runs[0].given_up && runs[0].released))) begin
      void'(runs.pop_front());
    end
    if (runs.size() != 0) begin
      fail($sformatf(
           "%0d runs left with beats missing, first at segment %0d of %0d",
           runs.size(),
           runs[0].next_segment,
           runs[0].end_segment
           ));
      runs.delete();
    end
    if (invalidate_expected != '0) begin
      fail($sformatf("invalidates missing for contexts %b", invalidate_expected));
      invalidate_expected = '0;
    end
    if (ctx_busy != '0) fail($sformatf("busy flags %b left high after the drain", ctx_busy));
  endtask

  // Homographies
  localparam real PI = 3.14159265358979;

  function automatic int to_fixed(real value, int fraction);
    real scaled;
    scaled = value * (2.0 ** fraction);
    if (scaled > 2147483647.0) scaled = 2147483647.0;
    if (scaled < -2147483648.0) scaled = -2147483648.0;
    return int'($rtoi(scaled));
  endfunction

  function automatic real random_real(real low, real high);
    return low + (high - low) * real'($urandom_range(1_000_000)) / 1_000_000.0;
  endfunction

  task automatic identity_coeff(output int coeff[9]);
    coeff = '{32'h1000_0000, 0, 0, 0, 32'h1000_0000, 0, 0, 0, 32'h1000_0000};
  endtask

  // Camera rotation K R K^-1 about the frame centre, with a small shift
  task automatic rotation_coeff(int width, int height, real max_degrees, real shift,
                                output int coeff[9]);
    real yaw, pitch, roll, focal, cx, cy;
    real r[3][3], g[3][3], k[3][3], kinv[3][3], t[3][3];
    real cyaw, syaw, cpitch, spitch, croll, sroll;
    yaw   = random_real(-max_degrees, max_degrees) * PI / 180.0;
    pitch = random_real(-max_degrees, max_degrees) * PI / 180.0;
    roll  = random_real(-max_degrees, max_degrees) * PI / 180.0;
    focal = random_real(1.0, 2.0) * real'(width > height ? width : height);
    if (focal < 260.0) focal = 260.0;
    cx = real'(width) / 2.0 + random_real(-shift, shift);
    cy = real'(height) / 2.0 + random_real(-shift, shift);
    cyaw = $cos(yaw);
    syaw = $sin(yaw);
    cpitch = $cos(pitch);
    spitch = $sin(pitch);
    croll = $cos(roll);
    sroll = $sin(roll);
    r = '{
        '{cyaw * croll, -cyaw * sroll, syaw},
        '{
            cpitch * sroll + spitch * syaw * croll,
            cpitch * croll - spitch * syaw * sroll,
            -spitch * cyaw
        },
        '{
            spitch * sroll - cpitch * syaw * croll,
            spitch * croll + cpitch * syaw * sroll,
            cpitch * cyaw
        }
    };
    k = '{'{focal, 0.0, cx}, '{0.0, focal, cy}, '{0.0, 0.0, 1.0}};
    kinv = '{'{1.0 / focal, 0.0, -cx / focal}, '{0.0, 1.0 / focal, -cy / focal}, '{0.0, 0.0, 1.0}};
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        t[i][j] = 0.0;
        for (int n = 0; n < 3; n++) t[i][j] += r[i][n] * kinv[n][j];
      end
    end
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        g[i][j] = 0.0;
        for (int n = 0; n < 3; n++) g[i][j] += k[i][n] * t[n][j];
      end
    end
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) g[i][j] = g[i][j] / g[2][2];
    end
    coeff[0] = to_fixed(g[0][0], 28);
    coeff[1] = to_fixed(g[0][1], 28);
    coeff[2] = to_fixed(g[0][2], 16);
    coeff[3] = to_fixed(g[1][0], 28);
    coeff[4] = to_fixed(g[1][1], 28);
    coeff[5] = to_fixed(g[1][2], 16);
    coeff[6] = to_fixed(g[2][0], 40);
    coeff[7] = to_fixed(g[2][1], 40);
    coeff[8] = to_fixed(g[2][2], 28);
  endtask

  // Arbitrary coefficients with zoom, strong perspective and planes behind the eye
  task automatic wild_coeff(output int coeff[9]);
    coeff[0] = int'($urandom_range(32'h6000_0000)) - 32'h3000_0000;
    coeff[1] = int'($urandom_range(32'h4000_0000)) - 32'h2000_0000;
    coeff[2] = int'($urandom_range(32'h0100_0000)) - 32'h0080_0000;
    coeff[3] = int'($urandom_range(32'h4000_0000)) - 32'h2000_0000;
    coeff[4] = int'($urandom_range(32'h6000_0000)) - 32'h3000_0000;
    coeff[5] = int'($urandom_range(32'h0100_0000)) - 32'h0080_0000;
    coeff[6] = int'($urandom);
    coeff[7] = int'($urandom);
    coeff[8] = int'($urandom_range(32'h2000_0000)) - 32'h0800_0000;
  endtask

  // Zoom out about the frame centre, so that a beat's lanes span more than two blocks
  task automatic zoom_coeff(int width, int height, real scale, output int coeff[9]);
    real cx;
    real cy;
    cx = real'(width) / 2.0;
    cy = real'(height) / 2.0;
    coeff    = '{0, 0, 0, 0, 0, 0, 0, 0, 32'h1000_0000};
    coeff[0] = to_fixed(scale, 28);
    coeff[1] = to_fixed(random_real(-0.05, 0.05), 28);
    coeff[2] = to_fixed(cx - scale * cx, 16);
    coeff[4] = to_fixed(scale, 28);
    coeff[5] = to_fixed(cy - scale * cy, 16);
    coeff[6] = to_fixed(random_real(-0.0005, 0.0005), 40);
  endtask

  // Pixel count at the pixel port, and the first pixel after each new measurement
  longint last_pixel_cycle;
  longint pixel_count;
  int     measure;
  int     measure_seen;
  longint measure_cycle;
  longint measure_pixels;

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        pixel_count  <= 0;
        measure_seen <= 0;
      end else if (pix_valid && pix_ready) begin
        last_pixel_cycle <= cycle;
        pixel_count      <= pixel_count + longint'($countones(pix.lane_valid));
        if (measure_seen != measure) begin
          measure_seen   <= measure;
          measure_cycle  <= cycle;
          measure_pixels <= pixel_count;
        end
      end
    end

  // Activity of the vector cache, to show that the phases reach it
  int split_passes;
  int line_fills;
  int miss_waits;
  int evictions;
  int no_free_line;

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (u_dut.u_vec_tag.push && !u_dut.u_vec_tag.keys_r.last) split_passes <= split_passes + 1;
        if (u_dut.u_vec_tag.alloc) line_fills <= line_fills + 1;
        if (u_dut.u_vec_tag.any_miss && !u_dut.u_vec_tag.victim_found[u_dut.u_vec_tag.alloc_group]) begin
          no_free_line <= no_free_line + 1;
        end
        if (u_dut.u_vec_tag.alloc
          && u_dut.u_vec_tag.tag_valid_r[u_dut.u_vec_tag.alloc_group][u_dut.u_vec_tag.victim[u_dut.u_vec_tag.alloc_group]]) begin
          evictions <= evictions + 1;
        end
        if (u_dut.u_vec_data.head_valid && !u_dut.u_vec_data.head_ready)
          miss_waits <= miss_waits + 1;
      end
    end

  // Phases
  task automatic phase_identity();
    int coeff[9];
    job_view_t job;
    $display("phase identity");
    identity_coeff(coeff);
    job = make_job(0, 72, 20, 16, 0, 1'b1, coeff, 0);
    run_job(job);
    drain();
  endtask

  task automatic phase_random(int jobs, int max_width, int max_height, bit wild);
    $display("phase %s, %0d jobs", wild ? "wild" : "rotation", jobs);
    for (int j = 0; j < jobs; j++) begin
      int        coeff  [9];
      int        width;
      int        height;
      job_view_t job;
      width  = int'($urandom_range(max_width, 8));
      height = int'($urandom_range(max_height, 8));
      // Zoom jobs take the largest frame, so that some beats are split into lane passes
      if (wild && j % 2 == 1) begin
        width  = max_width;
        height = max_height;
        zoom_coeff(width, height, random_real(2.5, 4.0), coeff);
      end else if (wild) wild_coeff(coeff);
      else rotation_coeff(width, height, 5.0, 20.0, coeff);
      job = make_job(
          int'($urandom_range(
              NUM_CTX - 1
          )),
          width,
          height,
          8 * int'($urandom_range(
              8, 1
          )),
          int'($urandom_range(
              1
          )),
          !wild && $urandom_range(
              5
          ) == 0,
          coeff,
          wild ? 2047 : 512
      );
      run_job(job);
    end
    drain();
  endtask

  // A narrow, tall frame uses more block rows than the vector cache holds
  task automatic phase_tall();
    int coeff[9];
    job_view_t job;
    $display("phase tall field");
    rotation_coeff(24, 640, 5.0, 4.0, coeff);
    job = make_job(6, 24, 640, 64, 1, 1'b0, coeff, 512);
    run_job(job);
    drain();
  endtask

  // A vertical zoom on a two-beat-wide frame walks down the field faster than the
  // read latency, so every line of a group is held by waiting passes
  task automatic phase_pinned();
    int coeff[9];
    job_view_t job;
    $display("phase pinned lines");
    rd_latency_min = 230;
    rd_latency_max = 250;
    coeff    = '{32'h1000_0000, 0, 0, 0, 32'h7000_0000, 0, 0, 0, 32'h1000_0000};
    coeff[5] = to_fixed(-1.5, 16);
    job = make_job(7, 8, 1024, 64, 0, 1'b0, coeff, 512);
    run_job(job);
    drain();
  endtask

  // Two contexts share the unit, one is preempted and resumed between the other's strips
  task automatic phase_suspend();
    int          coeff          [9];
    job_view_t   best_effort;
    job_view_t   deadline;
    seg_status_e status;
    int          point;
    int          strips;
    int          deadline_strip;
    $display("phase suspend and resume");
    rotation_coeff(150, 40, 5.0, 10.0, coeff);
    best_effort = make_job(5, 150, 40, 24, 1, 1'b0, coeff, 512);
    rotation_coeff(100, 48, 5.0, 10.0, coeff);
    deadline = make_job(2, 100, 48, 16, 0, 1'b0, coeff, 512);
    present_job(best_effort);
    present_job(deadline);
    @(posedge clk);
    strips = (best_effort.height + best_effort.strip_rows - 1) / best_effort.strip_rows;
    deadline_strip = 0;
    for (int s = 0; s < strips; s++) begin
      bit resume;
      bit suspended;
      resume    = 1'b0;
      point     = 0;
      suspended = 1'b1;
      while (suspended) begin
        run_strip(best_effort, s, resume, point, int'($urandom_range(400, 40)), -1);
        status    = strip_status;
        point     = strip_point;
        suspended = status == SEG_SUSPENDED;
        if (suspended) begin
          // The resumed strip must keep its snapshot, so the register changes meanwhile
          ctx_cfg[best_effort.ctx].homography[0] <= h_coeff_t'($urandom);
          if (deadline_strip < 3) begin
            run_strip(deadline, deadline_strip, 1'b0, 0, -1, -1);
            if (strip_status != SEG_DONE) fail("deadline strip not done");
            deadline_strip++;
          end
          resume = 1'b1;
        end
      end
      if (status != SEG_DONE) fail("best-effort strip did not finish");
      ctx_cfg[best_effort.ctx].homography[0] <= h_coeff_t'(best_effort.coeff[0]);
    end
    drain();
  endtask

  // Give-ups of a best-effort strip at random points, with the vector reads of
  // the context discarded while the give-up is high. Each strip is redone from
  // its restart point after a strip of another context, and the redone pixels
  // are checked against the reference like any others. Some give-ups meet a
  // preemption point, the strip's last beat, the setup or a stop.
  task automatic phase_give_up();
    int        coeff       [9];
    job_view_t best_effort;
    job_view_t other;
    int        strips;
    int        other_strip;
    int        given_up;
    int        boundaries;
    $display("phase give-up");
    rd_latency_min = 60;
    rd_latency_max = 250;
    rotation_coeff(150, 48, 5.0, 10.0, coeff);
    best_effort = make_job(6, 150, 48, 16, 1, 1'b0, coeff, 512);
    rotation_coeff(100, 48, 5.0, 10.0, coeff);
    other = make_job(1, 100, 48, 8, 0, 1'b0, coeff, 512);
    while (context_busy(best_effort.ctx) || context_busy(other.ctx)) @(posedge clk);
    present_job(best_effort);
    present_job(other);
    @(posedge clk);
    strips = (best_effort.height + best_effort.strip_rows - 1) / best_effort.strip_rows;
    other_strip = 0;
    given_up = 0;
    boundaries = 0;
    for (int s = 0; s < strips; s++) begin
      bit resume;
      int point;
      int attempt;
      resume  = 1'b0;
      point   = 0;
      attempt = 0;
      do begin
        int after;
        int preempt_after;
        preempt_after = -1;
        case (attempt % 5)
          0: after = int'($urandom_range(400, 50));
          1: after = int'($urandom_range(12));
          2: begin
            after = int'($urandom_range(300, 60));
            preempt_after = after;
          end
          3: after = attempt < 8 ? -3 : -1;
          default: after = attempt < 8 ? -2 : -1;
        endcase
        run_strip(best_effort, s, resume, point, preempt_after, -1, after);
        if (strip_status == SEG_SUSPENDED) begin
          if (strip_given_up) given_up++;
          else boundaries++;
          resume = 1'b1;
          point  = strip_point;
          drain();
          if (other_strip < 6) begin
            run_strip(other, other_strip, 1'b0, 0, -1, -1);
            if (strip_status != SEG_DONE) fail("strip of the other context not done");
            other_strip++;
          end
          strip_status = SEG_SUSPENDED;
        end
        attempt++;
      end while (strip_status == SEG_SUSPENDED);
      if (strip_status != SEG_DONE) fail("best-effort strip did not finish");
    end
    drain();

    // With +test=give_up_drain: a strip released done with its vector reads
    // still queued, then the context's next strip given up at once. The
    // discard must wait until the first strip's beats have left, and every
    // pixel of that strip is checked.
    if (check_drain) begin
      int waits_before;
      waits_before = discard_waits;
      rotation_coeff(64, 32, 5.0, 10.0, coeff);
      best_effort = make_job(6, 64, 32, 8, 0, 1'b0, coeff, 512);
      present_job(best_effort);
      @(posedge clk);
      rd_latency_min = 240;
      rd_latency_max = 250;
      run_strip(best_effort, 0, 1'b0, 0, -1, -1);
      if (strip_status != SEG_DONE) fail("first strip not done");
      run_strip(best_effort, 1, 1'b0, 0, -1, -1, 45);
      if (strip_status == SEG_SUSPENDED) begin
        drain();
        run_strip(best_effort, 1, 1'b1, strip_point, -1, -1);
      end
      drain();
      if (discard_waits == waits_before) fail("the give-up never waited for the earlier strip");
    end

    // With +test=give_up_resume: a strip suspended at a turn end while its
    // vector reads wait far longer than a give-up, resumed at once and given
    // up. Its earlier run belongs to the given-up strip, so the reads of both
    // runs are discarded and the release does not wait for them. The redo
    // from the restart point is checked against the reference.
    if (check_resume) begin
      longint resumed;
      int     discards_before;
      rotation_coeff(128, 32, 5.0, 10.0, coeff);
      best_effort = make_job(6, 128, 32, 16, 0, 1'b0, coeff, 512);
      present_job(best_effort);
      @(posedge clk);
      rd_latency_min = STALL_CYCLES;
      rd_latency_max = STALL_CYCLES;
      run_strip(best_effort, 0, 1'b0, 0, 150, -1);
      if (strip_status != SEG_SUSPENDED) fail("first run of the strip not suspended");
      if (vec_queue[best_effort.ctx].size() == 0) fail("no vector read of the first run waiting");
      resumed = cycle;
      discards_before = earlier_discards;
      run_strip(best_effort, 0, 1'b1, strip_point, -1, -1, 20);
      if (earlier_discards == discards_before) fail("no read of the earlier run discarded");
      $display("give-up of a resumed strip released after %0d cycles", cycle - resumed);
      if (strip_status != SEG_SUSPENDED || !strip_given_up) begin
        fail("resumed strip not given up");
      end else if (cycle - resumed > longint'(RESUME_RELEASE_CYCLES)) begin
        fail($sformatf(
             "give-up of the resumed strip released after %0d cycles, waiting for its earlier run",
             cycle - resumed
             ));
      end
      rd_latency_min = 60;
      rd_latency_max = 250;
      drain();
      run_strip(best_effort, 0, 1'b1, strip_point, -1, -1);
      if (strip_status != SEG_DONE) fail("redone strip not done");
      run_strip(best_effort, 1, 1'b0, 0, -1, -1);
      if (strip_status != SEG_DONE) fail("strip after the redo not done");
      drain();
    end

    // A stop while the strip is given up wins
    rotation_coeff(200, 32, 5.0, 10.0, coeff);
    best_effort = make_job(6, 200, 32, 32, 0, 1'b0, coeff, 512);
    present_job(best_effort);
    @(posedge clk);
    rd_latency_min = 200;
    rd_latency_max = 250;
    run_strip(best_effort, 0, 1'b0, 0, -1, 160, 150);
    if (strip_status != SEG_STOPPED) fail("stop during a give-up not released stopped");
    drain();
    stop <= '0;
    @(posedge clk);
    $display("give-ups: %0d strips given up, %0d suspended at their own point", given_up,
             boundaries);
    $display("give-ups: %0d releases standing at a give-up, %0d beats dropped", give_up_stands,
             give_up_beats);
    $display("give-ups: %0d reads and fills discarded, %0d cycles waiting for an earlier strip",
             give_up_discards, discard_waits);
    if (give_up_discards == 0) fail("no read discarded for a give-up");
    if (give_up_stands == 0) fail("no release met a give-up in the same cycle");
    if (given_up < 3) fail("too few strips given up");
    rd_latency_min = 20;
    rd_latency_max = 250;
  endtask

  // Stop a context with reads in flight, then run a new job on it
  task automatic phase_stop();
    int        coeff[9];
    job_view_t job;
    $display("phase stop");
    for (int i = 0; i < 3; i++) begin
      rotation_coeff(200, 32, 5.0, 10.0, coeff);
      job = make_job(3, 200, 32, 32, 0, 1'b0, coeff, 512);
      present_job(job);
      @(posedge clk);
      rd_latency_min = 150;
      rd_latency_max = 220;
      run_strip(job, 0, 1'b0, 0, -1, int'($urandom_range(300, 20)));
      if (strip_status != SEG_STOPPED && strip_status != SEG_DONE)
        fail("stopped strip released badly");
      drain();
      stop <= '0;
      @(posedge clk);
      rotation_coeff(120, 24, 5.0, 10.0, coeff);
      job = make_job(3, 120, 24, 8, 1, 1'b0, coeff, 512);
      run_job(job);
      drain();
    end
  endtask

  // Reset in mid-traffic, then a start right after reset
  task automatic phase_reset();
    int        coeff[9];
    job_view_t job;
    $display("phase reset");
    rotation_coeff(128, 32, 5.0, 10.0, coeff);
    job = make_job(1, 128, 32, 32, 0, 1'b0, coeff, 512);
    present_job(job);
    @(posedge clk);
    start_valid        <= 1'b1;
    start.ctx          <= ctx_t'(job.ctx);
    start.index        <= '0;
    start.resume       <= 1'b0;
    start.resume_point <= '0;
    do @(posedge clk); while (!start_ready);
    invalidate_expected[job.ctx] = 1'b1;
    first_strip_pending[job.ctx] = 1'b1;
    begin
      // Beats of the run cut by the reset are checked as a prefix of the strip
      run_t run;
      run.job          = job;
      run.job.top      = 0;
      run.job.rows     = job.strip_rows;
      run.segments     = blocks_of(job) * job.strip_rows;
      run.next_segment = 0;
      run.next_beat    = 0;
      run.end_segment  = run.segments;
      run.released     = 1'b1;
      run.stopped      = 1'b1;
      run.given_up     = 1'b0;
      run.unchecked    = 1'b0;
      runs.push_back(run);
    end
    start_valid <= 1'b0;
    repeat (int'($urandom_range(400, 100))) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (start_ready || pix_valid || tc_req_valid || rd_req_valid || tc_rsp_ready) begin
      fail("valid or ready output high in reset");
    end
    if (ctx_busy != '0) fail("busy flags high in reset");
    runs.delete();
    release_queue.delete();
    invalidate_expected = '0;
    first_strip_pending = '0;
    rst_n <= 1'b1;
    run_strip(job, 0, 1'b0, 0, -1, -1);
    if (strip_status != SEG_DONE) fail("strip after reset not done");
    drain();
  endtask

  // Beats left in the pipeline by a suspend, a finished strip and a stop. The
  // slow tile cache keeps the released beats in flight while the next strip runs.
  task automatic phase_drain();
    int        coeff    [9];
    job_view_t overlay;
    job_view_t eye;
    job_view_t finished;
    $display("phase drain");
    tc_latency_min = 150;
    tc_latency_max = 250;
    rotation_coeff(192, 32, 5.0, 10.0, coeff);
    overlay = make_job(5, 192, 32, 32, 0, 1'b1, coeff, 0);
    rotation_coeff(128, 32, 5.0, 10.0, coeff);
    eye = make_job(2, 128, 32, 16, 1, 1'b0, coeff, 512);
    identity_coeff(coeff);
    finished = make_job(3, 136, 16, 16, 0, 1'b1, coeff, 0);
    present_job(overlay);
    present_job(eye);
    present_job(finished);
    @(posedge clk);

    // Suspend with beats in flight, another context's strip behind them, then the resume
    run_strip(overlay, 0, 1'b0, 0, int'($urandom_range(200, 80)), -1);
    if (strip_status != SEG_SUSPENDED) fail("overlay strip not suspended");
    if (!ctx_busy[overlay.ctx]) fail("no beats in flight at the suspend");
    run_strip(eye, 0, 1'b0, 0, -1, -1);
    if (!ctx_busy[overlay.ctx] && !ctx_busy[eye.ctx]) fail("pipeline empty behind the suspend");
    run_strip(overlay, 0, 1'b1, strip_point, -1, -1);
    if (strip_status != SEG_DONE) fail("resumed overlay strip not done");

    // A context stopped while its finished strip drains, and another stopped while it runs
    run_strip(finished, 0, 1'b0, 0, -1, -1);
    if (strip_status != SEG_DONE) fail("strip before the stop not done");
    if (!ctx_busy[finished.ctx]) fail("finished strip drained before the stop");
    stop[finished.ctx] <= 1'b1;
    invalidate_expected[finished.ctx] = 1'b1;
    run_strip(eye, 1, 1'b0, 0, -1, int'($urandom_range(150, 60)));
    drain();
    stop <= '0;
    tc_latency_min = 2;
    tc_latency_max = 40;
    @(posedge clk);
  endtask

  // Throughput with nothing stalling but the read latency
  task automatic phase_throughput();
    int        coeff[9];
    job_view_t job;
    real       rate;
    $display("phase throughput");
    pix_ready_percent = 100;
    tc_ready_percent  = 100;
    tc_rsp_percent    = 100;
    tc_latency_min    = 4;
    tc_latency_max    = 4;
    rd_ready_percent  = 100;
    rd_latency_min    = 200;
    rd_latency_max    = 200;
    rotation_coeff(640, 64, 5.0, 10.0, coeff);
    job = make_job(4, 640, 64, 32, 0, 1'b0, coeff, 512);
    present_job(job);
    measure++;
    @(posedge clk);
    run_strip(job, 0, 1'b0, 0, -1, -1);
    run_strip(job, 1, 1'b0, 0, -1, -1);
    drain();
    rate = real'(pixel_count - measure_pixels) / real'(last_pixel_cycle - measure_cycle + 1);
    $display("PERF warp_unit cycles=%0d pixels=%0d pixels_per_clock=%.3f",
             last_pixel_cycle - measure_cycle + 1, pixel_count - measure_pixels, rate);
    if (rate < 3.6) fail($sformatf("%.3f pixels a clock with nothing stalling", rate));
  endtask

  task automatic set_backpressure();
    pix_ready_percent = 80;
    tc_ready_percent  = 80;
    tc_rsp_percent    = 80;
    tc_latency_min    = 2;
    tc_latency_max    = 40;
    rd_ready_percent  = 80;
    rd_latency_min    = 20;
    rd_latency_max    = 250;
  endtask

  // Sequence
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    void'($urandom(seed));
    for (int i = 0; i < 256; i++)
    seed_table[i] = (((64'sd1 << 26) / longint'(513 + 2 * i)) + 1) >> 1;

    cycle               = 0;
    errors              = 0;
    give_up             = 1'b0;
    given_up_ctx        = '0;
    give_ups_taken      = 0;
    give_up_stands      = 0;
    give_up_beats       = 0;
    give_up_discards    = 0;
    discard_waits       = 0;
    earlier_discards    = 0;
    checked_beats       = 0;
    checked_pixels      = 0;
    tc_requests         = 0;
    vec_requests        = 0;
    vec_outstanding     = 0;
    split_passes        = 0;
    line_fills          = 0;
    miss_waits          = 0;
    evictions           = 0;
    no_free_line        = 0;
    drain_cycles        = 0;
    drained_runs        = 0;
    stopped_drains      = 0;
    rst_n               = 1'b0;
    start_valid         = 1'b0;
    start               = '0;
    preempt             = 1'b0;
    stop                = '0;
    warp_job            = '0;
    ctx_cfg             = '0;
    invalidate_expected = '0;
    first_strip_pending = '0;
    measure             = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    phase_identity();
    phase_tall();
    phase_pinned();
    phase_random(6, 160, 72, 1'b0);
    set_backpressure();
    phase_random(6, 160, 72, 1'b0);
    phase_random(4, 96, 40, 1'b1);
    phase_suspend();
    phase_stop();
    phase_drain();
    phase_give_up();
    phase_reset();
    phase_throughput();

    $display("checked %0d beats, %0d pixels, %0d tile requests, %0d vector reads", checked_beats,
             checked_pixels, tc_requests, vec_requests);
    $display("vector cache: %0d line fills, %0d evictions, %0d split passes", line_fills,
             evictions, split_passes);
    $display("vector cache: %0d cycles waiting for a fill, %0d cycles without a free line",
             miss_waits, no_free_line);
    $display("busy flags: %0d runs drained, %0d cycles draining after a release", drained_runs,
             drain_cycles);
    $display("busy flags: %0d stopped runs drained with beats", stopped_drains);
    if (split_passes == 0 || miss_waits == 0 || evictions == 0 || no_free_line == 0) begin
      fail("vector cache paths not reached");
    end
    if (drain_cycles == 0 || stopped_drains == 0) fail("busy flag drain paths not reached");
    if (errors == 0 && checked_pixels > 0) begin
      $display("TEST PASSED: %s", TEST_NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s", TEST_NAME);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
