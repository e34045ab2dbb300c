// Unit test of the tile cache against a tiled memory image
module tb_asw_tc;

  import asw_pkg::*;
  import asw_axi_pkg::*;

  // The models are updated in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */

  localparam int DEFAULT_SEED = 11;
  localparam int IMAGE_WORDS_LOG2 = 19;
  localparam int IMAGE_WORDS = 1 << IMAGE_WORDS_LOG2;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int OLDEST_LIMIT = 20_000;
  localparam int FILL_LIMIT = 32;
  localparam int WAYS = 16;
  localparam int CLASSES = 16;
  localparam int ERROR_SLACK = 32;
  localparam real WALK_TARGET = 3.4 / 4.0;
  localparam real PI = 3.141592653589793;

  // Footprint kinds
  localparam int KIND_WINDOW = 0;
  localparam int KIND_SPREAD = 1;
  localparam int KIND_MINIFIED = 2;
  localparam int KIND_ANY = 3;
  localparam int KIND_TILE = 4;

  typedef logic [TC_USER_W-1:0] user_t;

  typedef struct {
    addr_t base;
    int    pitch;
    int    width;
    int    height;
  } surface_t;

  typedef struct {
    tc_req_t req;
    user_t   user;
  } item_t;

  typedef struct {
    tc_req_t req;
    user_t   user;
    longint  accepted;
    int      frame;
    longint  stop_count;
    bit      stopped;
  } expect_t;

  typedef struct {
    ctx_t   ctx;
    addr_t  addr;
    tag_t   tag;
    int     frame;
    longint accepted;
    longint due;
    bit     fail;
    bit     single;
    int     fail_beat;
  } fill_t;

  typedef struct {
    ctx_t   ctx;
    addr_t  tile;
    longint cycle;
  } error_event_t;

  // Clock, reset and ports
  logic                     clk;
  logic                     rst_n;
  logic                     invalidate_valid;
  ctx_t                     invalidate_ctx;
  logic       [NUM_CTX-1:0] stop;
  logic                     req_valid;
  logic                     req_ready;
  tc_req_t                  req;
  user_t                    req_user;
  logic                     rsp_valid;
  logic                     rsp_ready;
  tc_texels_t               rsp_texels;
  user_t                    rsp_user;
  logic                     rd_req_valid;
  logic                     rd_req_ready;
  mem_req_t                 rd_req;
  logic                     rd_cpl_valid;
  rd_cpl_t                  rd_cpl;

  always #5 clk = ~clk;

  asw_tc u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_invalidate_valid(invalidate_valid),
      .i_invalidate_ctx  (invalidate_ctx),
      .i_stop            (stop),
      .i_req_valid       (req_valid),
      .o_req_ready       (req_ready),
      .i_req             (req),
      .i_req_user        (req_user),
      .o_rsp_valid       (rsp_valid),
      .i_rsp_ready       (rsp_ready),
      .o_rsp_texels      (rsp_texels),
      .o_rsp_user        (rsp_user),
      .o_rd_req_valid    (rd_req_valid),
      .i_rd_req_ready    (rd_req_ready),
      .o_rd_req          (rd_req),
      .i_rd_cpl_valid    (rd_cpl_valid),
      .i_rd_cpl          (rd_cpl)
  );

  // Test state
  string               test_name;
  int                  errors;
  longint              cycle;
  logic         [31:0] image                 [IMAGE_WORDS];
  int                  frame                 [    NUM_CTX];
  longint              stop_count            [    NUM_CTX];
  item_t               send_q                [          $];
  expect_t             expect_q              [          $];
  fill_t               fill_q                [    NUM_CTX] [$];
  int                  beat_pos              [    NUM_CTX];
  int                  streaming_ctx;
  error_event_t        error_events          [          $];
  surface_t            surfaces              [          $];
  longint              user_seq;

  // Modes
  int                  latency_min;
  int                  latency_max;
  bit                  latency_fixed;
  int                  rd_ready_percent;
  int                  rsp_ready_percent;
  int                  error_per_mille;
  bit                  interleave;

  // Statistics
  longint              accepted_count;
  longint              stall_count;
  longint              response_count;
  longint              first_accept;
  longint              last_accept;
  longint              first_response;
  longint              last_response;
  longint              fills_issued;
  longint              fills_outstanding;
  longint              texels_checked;
  longint              texels_skipped;
  longint              two_phase_reads;
  longint              multi_pass_count;
  longint              forced_writes;
  longint              tag_wait_line;
  longint              latency_low;
  longint              latency_high;
  longint              tag_wait_fills;
  longint              tag_wait_queue;
  longint              data_wait_fill;
  longint              data_wait_beat;

  // Fills per class, for the full-class test
  int                  class_outstanding     [    CLASSES];
  int                  class_max_outstanding;
  longint              class_fill_times      [          $];
  longint              class_done_times      [          $];
  surface_t            class_surface;
  bit                  class_tracking;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Memory image and context salts
  function automatic logic [31:0] salt(int ctx, int frame_number);
    return (32'(ctx) * 32'h9E37_79B9) ^ (32'(frame_number) * 32'h85EB_CA6B);
  endfunction

  // The image repeats every IMAGE_WORDS words of the address space
  function automatic logic [31:0] memory_word(int ctx, int frame_number, addr_t addr);
    logic [IMAGE_WORDS_LOG2-1:0] index;
    index = IMAGE_WORDS_LOG2'(addr >> 2);
    return image[index] ^ salt(ctx, frame_number);
  endfunction

  function automatic addr_t texel_addr(addr_t base, logic [31:0] pitch, int x, int y);
    int tile_row;
    int tile_offset;
    int texel_offset;
    tile_row = y / 8;
    tile_offset = (x / 8) * 256;
    texel_offset = ((y % 8) * 8 + x % 8) * 4;
    return base + addr_t'(tile_row) * addr_t'(pitch) + addr_t'(tile_offset) + addr_t'(texel_offset);
  endfunction

  function automatic bit in_surface(addr_t addr);
    foreach (surfaces[s]) begin
      addr_t offset;
      int tile_rows;
      int row_bytes;
      tile_rows = (surfaces[s].height + 7) / 8;
      row_bytes = ((surfaces[s].width + 7) / 8) * 256;
      if (addr >= surfaces[s].base) begin
        offset = addr - surfaces[s].base;
        if (offset < addr_t'(surfaces[s].pitch) * addr_t'(tile_rows)
            && offset % addr_t'(surfaces[s].pitch) < addr_t'(row_bytes)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic int tile_class_of(surface_t s, addr_t addr);
    addr_t offset;
    int tx;
    int ty;
    offset = addr - s.base;
    ty = int'(offset / addr_t'(s.pitch));
    tx = int'((offset % addr_t'(s.pitch)) / 256);
    return (tx + 6 * ty) % CLASSES;
  endfunction

  function automatic bit error_affects(ctx_t ctx, addr_t tile, longint accepted, longint now);
    foreach (error_events[e]) begin
      if (error_events[e].ctx == ctx && error_events[e].tile == tile
          && error_events[e].cycle + longint'(ERROR_SLACK) >= accepted && error_events[e].cycle <= now) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void texel_xy(texel_quad_t [LANES-1:0] quads, int i, output int x,
                                   output int y);
    texel_quad_t quad;
    quad = quads[i/QUAD_TEXELS];
    x = (i % 2 == 1) ? int'(quad.x1) : int'(quad.x0);
    y = (i % QUAD_TEXELS >= 2) ? int'(quad.y1) : int'(quad.y0);
  endfunction

  task automatic check_response(expect_t e);
    bit skip_all;
    skip_all = e.stopped || stop[e.req.ctx] || stop_count[e.req.ctx] != e.stop_count;
    if (rsp_user != e.user) begin
      fail($sformatf("response user %h, expected %h", rsp_user[63:0], e.user[63:0]));
      return;
    end
    for (int i = 0; i < LANES * QUAD_TEXELS; i++) begin
      int    x;
      int    y;
      addr_t addr;
      bit    ok;
      texel_xy(e.req.quads, i, x, y);
      addr = texel_addr(e.req.src_base, e.req.src_pitch, x, y);
      if (skip_all || error_affects(e.req.ctx, {addr[ADDR_W-1:8], 8'h00}, e.accepted, cycle)) begin
        texels_skipped++;
        continue;
      end
      ok = 1'b0;
      for (int g = e.frame; g <= frame[e.req.ctx]; g++) begin
        if (rsp_texels[i] == memory_word(int'(e.req.ctx), g, addr)) ok = 1'b1;
      end
      texels_checked++;
      if (!ok) begin
        fail($sformatf(
             "ctx %0d texel %0d (%0d,%0d) addr %h: got %h, expected %h (frame %0d..%0d)",
             e.req.ctx,
             i,
             x,
             y,
             addr,
             rsp_texels[i],
             memory_word(
                 int'(e.req.ctx), e.frame, addr
             ),
             e.frame,
             frame[e.req.ctx]
             ));
      end
    end
  endtask

  // Request, response and read ports, sampled at the clock edge
  always @(posedge clk) begin
    cycle++;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (stop[c]) stop_count[c]++;
    end

    if (!rst_n) begin
      if (cycle > 2 && (req_ready || rsp_valid || rd_req_valid))
        fail("handshake output high in reset");
      expect_q.delete();
      for (int c = 0; c < NUM_CTX; c++) begin
        fill_q[c].delete();
        beat_pos[c] = 0;
      end
      for (int c = 0; c < CLASSES; c++) class_outstanding[c] = 0;
      fills_outstanding = 0;
      streaming_ctx = -1;
      rd_cpl_valid <= 1'b0;
      rd_req_ready <= 1'b0;
      rsp_ready <= 1'b0;
      // A request may wait across reset and is taken in the first cycle after it
      req_valid <= send_q.size() > 0;
      if (send_q.size() > 0) begin
        req <= send_q[0].req;
        req_user <= send_q[0].user;
      end
    end else begin
      // Request port
      if (req_valid && req_ready) begin
        automatic expect_t e;
        e.req = req;
        e.user = req_user;
        e.accepted = cycle;
        e.frame = frame[req.ctx];
        e.stop_count = stop_count[req.ctx];
        e.stopped = stop[req.ctx];
        expect_q.push_back(e);
        void'(send_q.pop_front());
        if (accepted_count == 0) first_accept = cycle;
        last_accept = cycle;
        accepted_count++;
      end else if (req_valid) begin
        stall_count++;
      end
      req_valid <= send_q.size() > 0;
      if (send_q.size() > 0) begin
        req <= send_q[0].req;
        req_user <= send_q[0].user;
      end

      // Response port
      if (rsp_valid && rsp_ready) begin
        if (expect_q.size() == 0) begin
          fail("response without a request");
        end else begin
          if (cycle - expect_q[0].accepted < latency_low)
            latency_low = cycle - expect_q[0].accepted;
          if (cycle - expect_q[0].accepted > latency_high)
            latency_high = cycle - expect_q[0].accepted;
          check_response(expect_q.pop_front());
        end
        if (response_count == 0) first_response = cycle;
        last_response = cycle;
        response_count++;
      end
      rsp_ready <= $urandom_range(99) < rsp_ready_percent;
      if (expect_q.size() > 0 && cycle - expect_q[0].accepted > longint'(OLDEST_LIMIT)) begin
        fail($sformatf("request accepted at cycle %0d has no response", expect_q[0].accepted));
        expect_q[0].accepted = cycle;
      end

      // Read requests
      if (rd_req_valid && rd_req_ready) begin
        automatic fill_t f;
        automatic int latency;
        if (rd_req.addr[7:0] != 8'h00)
          fail($sformatf("fill address %h not tile aligned", rd_req.addr));
        if (rd_req.len != LEN_W'(7)) fail($sformatf("fill length %0d", rd_req.len));
        if (!in_surface(rd_req.addr))
          fail($sformatf("fill address %h outside every surface", rd_req.addr));
        latency = latency_fixed ? latency_min : int'($urandom_range(latency_max, latency_min));
        f.ctx = rd_req.ctx;
        f.addr = rd_req.addr;
        f.tag = rd_req.tag;
        f.frame = frame[rd_req.ctx];
        f.accepted = cycle;
        f.due = cycle + longint'(latency);
        f.fail = $urandom_range(999) < error_per_mille;
        f.single = $urandom_range(1) == 1;
        f.fail_beat = int'($urandom_range(7));
        fill_q[rd_req.ctx].push_back(f);
        fills_issued++;
        fills_outstanding++;
        if (fills_outstanding > longint'(FILL_LIMIT))
          fail($sformatf("%0d fills outstanding", fills_outstanding));
        if (class_tracking) begin
          automatic int tile_class;
          tile_class = tile_class_of(class_surface, rd_req.addr);
          class_outstanding[tile_class]++;
          if (class_outstanding[tile_class] > class_max_outstanding)
            class_max_outstanding = class_outstanding[tile_class];
          if (tile_class == 0) class_fill_times.push_back(cycle);
        end
      end
      rd_req_ready <= $urandom_range(99) < rd_ready_percent;

      // Completions, in order within a context
      begin
        automatic int candidates[$];
        automatic int c;
        for (int k = 0; k < NUM_CTX; k++) begin
          if (fill_q[k].size() > 0 && (fill_q[k][0].due <= cycle || stop[k]))
            candidates.push_back(k);
        end
        rd_cpl_valid <= 1'b0;
        if (candidates.size() > 0) begin
          automatic fill_t       f;
          automatic int          b;
          automatic cpl_status_e status;
          automatic logic        last;
          automatic beat_t       data;
          c = candidates[$urandom_range(candidates.size()-1)];
          if (!interleave && streaming_ctx >= 0 && beat_pos[streaming_ctx] > 0) c = streaming_ctx;
          f = fill_q[c][0];
          b = beat_pos[c];
          status = CPL_OK;
          last = b == 7;
          if (stop[c]) begin
            status = CPL_DISCARD;
            if (b == 0) last = 1'b1;
          end else if (f.fail) begin
            if (f.single && b == 0) begin
              status = CPL_ERROR;
              last   = 1'b1;
            end else if (b >= f.fail_beat) begin
              status = CPL_ERROR;
            end
          end
          for (int t = 0; t < 8; t++) begin
            data[t*32+:32] = memory_word(int'(f.ctx), f.frame, f.addr + addr_t'(b * 32 + t * 4));
          end
          rd_cpl_valid <= 1'b1;
          rd_cpl.ctx <= f.ctx;
          rd_cpl.tag <= f.tag;
          rd_cpl.data <= data;
          rd_cpl.last <= last;
          rd_cpl.status <= status;
          streaming_ctx = c;
          if (last) begin
            void'(fill_q[c].pop_front());
            beat_pos[c] = 0;
            fills_outstanding--;
            if (status != CPL_OK) begin
              automatic error_event_t failure;
              failure.ctx   = f.ctx;
              failure.tile  = f.addr;
              failure.cycle = cycle;
              error_events.push_back(failure);
            end
            if (class_tracking) begin
              automatic int tile_class;
              tile_class = tile_class_of(class_surface, f.addr);
              class_outstanding[tile_class]--;
              if (tile_class == 0) class_done_times.push_back(cycle);
            end
          end else begin
            beat_pos[c] = b + 1;
          end
        end
      end
    end
  end

  // Internal events counted to show which cases ran
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_data.issue && u_dut.u_data.second_r) two_phase_reads++;
      if (u_dut.u_front.pass_valid_r && u_dut.u_front.pass_fire && !u_dut.u_front.last_pass)
        multi_pass_count++;
      if (u_dut.u_data.i_beat_valid && u_dut.u_data.i_beat_force) forced_writes++;
      if (u_dut.u_tags.lookup_valid_r && u_dut.u_tags.no_room != '0) tag_wait_line++;
      else if (u_dut.u_tags.lookup_valid_r && !u_dut.u_tags.fill_room) tag_wait_fills++;
      else if (u_dut.u_tags.can_commit && !u_dut.u_tags.pass_free) tag_wait_queue++;
      if (u_dut.u_data.issue_valid_r && !u_dut.u_data.lines_ready) data_wait_fill++;
      else if (u_dut.u_data.issue_valid_r && u_dut.u_data.beat_conflict && u_dut.u_data.i_beat_force)
        data_wait_beat++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: %s", test_name);
      $fatal(1, "watchdog");
    end
  end

  // Stimulus functions
  function automatic surface_t make_surface(addr_t base, int width, int height, int extra_tiles);
    surface_t s;
    s.base   = base;
    s.width  = width;
    s.height = height;
    s.pitch  = ((width + 7) / 8 + extra_tiles) * 256;
    return s;
  endfunction

  function automatic surface_t make_pitched_surface(addr_t base, int width, int height, int pitch);
    surface_t s;
    s.base   = base;
    s.width  = width;
    s.height = height;
    s.pitch  = pitch;
    return s;
  endfunction

  function automatic int clamp(int v, int lo, int hi);
    return v < lo ? lo : (v > hi ? hi : v);
  endfunction

  function automatic int random_in(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // Four bilinear quads whose texels lie in the 16x16 window at (ox, oy)
  function automatic tc_req_t window_req(ctx_t ctx, surface_t s, int ox, int oy);
    tc_req_t r;
    r.ctx = ctx;
    r.src_base = s.base;
    r.src_pitch = 32'(s.pitch);
    for (int l = 0; l < LANES; l++) begin
      int x;
      int y;
      x = ox + random_in(0, 14);
      y = oy + random_in(0, 14);
      r.quads[l].x0 = coord_t'(x);
      r.quads[l].x1 = coord_t'(x + 1);
      r.quads[l].y0 = coord_t'(y);
      r.quads[l].y1 = coord_t'(y + 1);
    end
    return r;
  endfunction

  // Four quads inside tile (tx, ty)
  function automatic tc_req_t tile_req(ctx_t ctx, surface_t s, int tx, int ty);
    tc_req_t r;
    r.ctx = ctx;
    r.src_base = s.base;
    r.src_pitch = 32'(s.pitch);
    for (int l = 0; l < LANES; l++) begin
      int x;
      int y;
      x = tx * 8 + random_in(0, 6);
      y = ty * 8 + random_in(0, 6);
      r.quads[l] = '{
          x0: coord_t'(x),
          x1: coord_t'(x + 1),
          y0: coord_t'(y),
          y1: coord_t'(y + 1)
      };
    end
    return r;
  endfunction

  function automatic tc_req_t kind_req(ctx_t ctx, surface_t s, int kind);
    tc_req_t r;
    int ox;
    int oy;
    int step;
    r.ctx = ctx;
    r.src_base = s.base;
    r.src_pitch = 32'(s.pitch);
    case (kind)
      KIND_WINDOW: begin
        r = window_req(ctx, s, random_in(0, s.width - 16), random_in(0, s.height - 16));
      end
      KIND_SPREAD: begin
        ox = random_in(0, s.width - 64);
        oy = random_in(0, s.height - 64);
        for (int l = 0; l < LANES; l++) begin
          int x;
          int y;
          x = ox + random_in(0, 62);
          y = oy + random_in(0, 62);
          r.quads[l] = '{
              x0: coord_t'(x),
              x1: coord_t'(x + 1),
              y0: coord_t'(y),
              y1: coord_t'(y + 1)
          };
        end
      end
      KIND_MINIFIED: begin
        step = random_in(4, 24);
        ox   = random_in(0, s.width - 4 * step - 2);
        oy   = random_in(0, s.height - 4 * step - 2);
        for (int l = 0; l < LANES; l++) begin
          int x;
          int y;
          x = ox + l * step;
          y = oy + (l % 2) * step / 2;
          r.quads[l] = '{
              x0: coord_t'(x),
              x1: coord_t'(x + 1),
              y0: coord_t'(y),
              y1: coord_t'(y + 1)
          };
        end
      end
      KIND_TILE: begin
        r = tile_req(ctx, s, random_in(0, s.width / 8 - 1), random_in(0, s.height / 8 - 1));
      end
      default: begin
        for (int l = 0; l < LANES; l++) begin
          r.quads[l].x0 = coord_t'(random_in(0, s.width - 1));
          r.quads[l].x1 = coord_t'(random_in(0, s.width - 1));
          r.quads[l].y0 = coord_t'(random_in(0, s.height - 1));
          r.quads[l].y1 = coord_t'(random_in(0, s.height - 1));
        end
      end
    endcase
    return r;
  endfunction

  function automatic int mixed_kind();
    int roll;
    roll = int'($urandom_range(99));
    if (roll < 50) return KIND_WINDOW;
    if (roll < 65) return KIND_SPREAD;
    if (roll < 80) return KIND_MINIFIED;
    if (roll < 90) return KIND_TILE;
    return KIND_ANY;
  endfunction

  task automatic queue_request(tc_req_t r);
    item_t item;
    while (send_q.size() >= 32) @(posedge clk);
    item.req  = r;
    item.user = {64'(user_seq), 32'($urandom), 32'($urandom)};
    user_seq++;
    send_q.push_back(item);
  endtask

  task automatic wait_idle();
    longint start;
    start = cycle;
    while (send_q.size() > 0 || expect_q.size() > 0 || fills_outstanding > 0) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        fail("traffic did not drain");
        return;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic set_modes(int lat_min, int lat_max, bit fixed, int rd_percent, int rsp_percent);
    latency_min = lat_min;
    latency_max = lat_max;
    latency_fixed = fixed;
    rd_ready_percent = rd_percent;
    rsp_ready_percent = rsp_percent;
    error_per_mille = 0;
    interleave = 1'b1;
  endtask

  task automatic do_reset();
    @(posedge clk);
    error_events.delete();
    rst_n <= 1'b0;
    stop <= '0;
    invalidate_valid <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic clear_statistics();
    accepted_count = 0;
    stall_count = 0;
    response_count = 0;
    first_accept = 0;
    last_accept = 0;
    first_response = 0;
    last_response = 0;
    fills_issued = 0;
    latency_low = 1 << 40;
    latency_high = 0;
    two_phase_reads = 0;
    multi_pass_count = 0;
    forced_writes = 0;
    tag_wait_line = 0;
    tag_wait_fills = 0;
    tag_wait_queue = 0;
    data_wait_fill = 0;
    data_wait_beat = 0;
  endtask

  task automatic report(string name);
    real accept_rate;
    real overall_rate;
    accept_rate  = real'(accepted_count) / real'(last_accept - first_accept + 1);
    overall_rate = real'(response_count) / real'(last_response - first_accept + 1);
    $display(
        "%s: %0d requests, %.3f a clock accepted, %.3f a clock to the last response, %0d fills",
        name, accepted_count, accept_rate, overall_rate, fills_issued);
    $display(
        "%s: tag stage waits: line %0d, fill limit %0d, queue %0d; data stage waits: fill %0d, beat %0d",
        name, tag_wait_line, tag_wait_fills, tag_wait_queue, data_wait_fill, data_wait_beat);
    $display("%s: two-phase reads %0d, multi-pass requests %0d, forced beat cycles %0d", name,
             two_phase_reads, multi_pass_count, forced_writes);
    $display("%s: response latency %0d to %0d cycles", name, latency_low, latency_high);
  endtask

  task automatic invalidate(ctx_t ctx);
    @(posedge clk);
    invalidate_valid <= 1'b1;
    invalidate_ctx <= ctx;
    frame[ctx] <= frame[ctx] + 1;
    @(posedge clk);
    invalidate_valid <= 1'b0;
  endtask

  // Tests
  surface_t surface_a;
  surface_t surface_b;
  surface_t surface_c;
  surface_t surface_d;
  surface_t surface_e;

  task automatic test_hit_rate();
    int ox;
    int oy;
    longint fills_before;
    real rate;
    real rsp_rate;
    set_modes(200, 200, 1'b1, 100, 100);
    ox = 40;
    oy = 24;

    // Warm a 40x40 region, then run window requests inside it
    for (int ty = oy / 8; ty < (oy + 40) / 8; ty++) begin
      for (int tx = ox / 8; tx < (ox + 40) / 8; tx++) begin
        queue_request(tile_req(1, surface_a, tx, ty));
      end
    end
    wait_idle();
    clear_statistics();
    fills_before = fills_issued;
    for (int n = 0; n < 2000; n++) begin
      queue_request(window_req(1, surface_a, ox + random_in(0, 24), oy + random_in(0, 24)));
    end
    wait_idle();
    rate = real'(accepted_count) / real'(last_accept - first_accept + 1);
    rsp_rate = real'(response_count) / real'(last_response - first_response + 1);
    $display(
        "PERF tc hit_rate: %0d requests, %0d stall cycles, %.3f requests a clock accepted, %.3f returned",
        accepted_count, stall_count, rate, rsp_rate);
    if (fills_issued != fills_before) fail("hits inside the warm region issued fills");
    if (stall_count != 0)
      fail($sformatf("%0d stall cycles on hits inside a 16x16 window", stall_count));
    if (rsp_rate < 1.0) fail($sformatf("responses at %.3f a clock on hits", rsp_rate));
  endtask

  task automatic test_random();
    set_modes(20, 400, 1'b0, 70, 70);
    for (int n = 0; n < 3000; n++) begin
      if (n % 2 == 0) queue_request(kind_req(0, surface_a, mixed_kind()));
      else queue_request(kind_req(5, surface_b, mixed_kind()));
    end
    wait_idle();
  endtask

  // Pitches of 4096 tiles and more, and bases just below a carry out of the low
  // twelve bits of the tile address
  task automatic test_address();
    set_modes(20, 300, 1'b0, 80, 80);
    for (int n = 0; n < 2000; n++) begin
      if (n % 2 == 0) queue_request(kind_req(2, surface_d, mixed_kind()));
      else queue_request(kind_req(6, surface_e, mixed_kind()));
    end
    wait_idle();
  endtask

  task automatic test_general();
    tc_req_t r;
    set_modes(20, 300, 1'b0, 80, 80);

    // Top half of class 5 and bottom half of class 2 share bank 5
    for (int n = 0; n < 64; n++) begin
      r.ctx = 3;
      r.src_base = surface_a.base;
      r.src_pitch = 32'(surface_a.pitch);
      for (int l = 0; l < LANES; l++) begin
        int x;
        int y;
        x = (l < 2) ? 40 + random_in(0, 6) : 16 + random_in(0, 6);
        y = (l < 2) ? random_in(0, 2) : 4 + random_in(0, 2);
        r.quads[l] = '{
            x0: coord_t'(x),
            x1: coord_t'(x + 1),
            y0: coord_t'(y),
            y1: coord_t'(y + 1)
        };
      end
      queue_request(r);
    end

    // Arbitrary texels across the surface
    for (int n = 0; n < 1500; n++) begin
      queue_request(kind_req(3, surface_a, (n % 3 == 0) ? KIND_ANY : KIND_MINIFIED));
    end
    wait_idle();
    if (two_phase_reads == 0) fail("no pass needed two bank cycles");
    if (multi_pass_count == 0) fail("no request needed two tag passes");
  endtask

  // Warp-like walk: 64-pixel column blocks of 32-row strips, four pixels a request,
  // 5 degrees of rotation and a smooth vector field of up to 32 pixels
  task automatic test_walk(int rd_percent, int rsp_percent);
    real angle;
    real rate;
    int  rows;
    int  width;
    int  ox;
    int  oy;
    do_reset();
    set_modes(200, 200, 1'b1, rd_percent, rsp_percent);
    clear_statistics();
    angle = 5.0 * PI / 180.0;
    rows  = 32;
    width = 512;
    ox    = 120;
    oy    = 120;
    for (int strip = 0; strip < 2; strip++) begin
      for (int block = 0; block < width / 64; block++) begin
        for (int y = strip * rows; y < (strip + 1) * rows; y++) begin
          for (int x = block * 64; x < block * 64 + 64; x += 4) begin
            tc_req_t r;
            r.ctx = 2;
            r.src_base = surface_c.base;
            r.src_pitch = 32'(surface_c.pitch);
            for (int l = 0; l < LANES; l++) begin
              real px;
              real py;
              real vx;
              real vy;
              int  sx;
              int  sy;
              vx = 32.0 * $sin(2.0 * PI * real'(y) / 97.0) * $cos(2.0 * PI * real'(x + l) / 211.0);
              vy = 24.0 * $cos(2.0 * PI * real'(x + l) / 157.0);
              px = $cos(angle) * real'(x + l) - $sin(angle) * real'(y) + vx + real'(ox);
              py = $sin(angle) * real'(x + l) + $cos(angle) * real'(y) + vy + real'(oy);
              sx = clamp(int'($floor(px)), 0, surface_c.width - 2);
              sy = clamp(int'($floor(py)), 0, surface_c.height - 2);
              r.quads[l] = '{
                  x0: coord_t'(sx),
                  x1: coord_t'(sx + 1),
                  y0: coord_t'(sy),
                  y1: coord_t'(sy + 1)
              };
            end
            queue_request(r);
          end
        end
      end
    end
    wait_idle();
    rate = real'(response_count) / real'(last_response - first_accept + 1);
    report($sformatf("walk, read ready %0d%%, response ready %0d%%", rd_percent, rsp_percent));
    $display(
        "PERF tc walk read ready %0d%% response ready %0d%%: %.3f requests (%.2f pixels) a clock",
        rd_percent, rsp_percent, rate, 4.0 * rate);
    if (rsp_percent == 100 && rate < WALK_TARGET) begin
      fail($sformatf("walk at %.3f requests a clock, below %.3f", rate, WALK_TARGET));
    end
  endtask

  task automatic test_full_class();
    int tiles[$];
    set_modes(300, 300, 1'b1, 100, 100);
    class_tracking = 1'b1;
    class_surface = surface_b;
    class_max_outstanding = 0;
    class_fill_times.delete();
    class_done_times.delete();

    // 24 distinct tiles of class 0, one request each
    for (int ty = 0; ty < surface_b.height / 8 && tiles.size() < 24; ty++) begin
      for (int tx = 0; tx < surface_b.width / 8 && tiles.size() < 24; tx++) begin
        if ((tx + 6 * ty) % CLASSES == 0) tiles.push_back(ty * 1024 + tx);
      end
    end
    foreach (tiles[t]) queue_request(tile_req(6, surface_b, tiles[t] % 1024, tiles[t] / 1024));
    wait_idle();
    class_tracking = 1'b0;
    $display("full_class: %0d class-0 fills, at most %0d of one class outstanding",
             class_fill_times.size(), class_max_outstanding);
    if (class_fill_times.size() != 24)
      fail($sformatf("%0d class-0 fills for 24 tiles", class_fill_times.size()));
    if (class_max_outstanding > WAYS) fail("more fills of one class outstanding than it has lines");
    if (class_fill_times.size() > WAYS && class_done_times.size() > 0
        && class_fill_times[WAYS] <= class_done_times[0]) begin
      fail("a 17th line of the class was filled before any of its lines was free");
    end
  endtask

  // Fills of class-0 tiles land while hits read the same bank rows of another class-0 tile
  task automatic test_beat_queue();
    int tiles[$];
    set_modes(200, 200, 1'b1, 100, 100);
    for (int ty = 0; ty < surface_b.height / 8 && tiles.size() < 41; ty++) begin
      for (int tx = 0; tx < surface_b.width / 8 && tiles.size() < 41; tx++) begin
        if ((tx + 6 * ty) % CLASSES == 0) tiles.push_back(ty * 1024 + tx);
      end
    end
    for (int k = 1; k < tiles.size(); k++) begin
      queue_request(tile_req(5, surface_b, tiles[k] % 1024, tiles[k] / 1024));
      for (int n = 0; n < 24; n++) begin
        tc_req_t r;
        r = tile_req(5, surface_b, tiles[0] % 1024, tiles[0] / 1024);
        for (int l = 0; l < LANES; l++) begin
          r.quads[l].y0 = coord_t'((tiles[0] / 1024) * 8 + 2 * l);
          r.quads[l].y1 = coord_t'((tiles[0] / 1024) * 8 + 2 * l + 1);
        end
        queue_request(r);
      end
    end
    wait_idle();
    if (forced_writes == 0 || data_wait_beat == 0) fail("no fill beat was forced past a read");
  endtask

  task automatic test_invalidate();
    set_modes(20, 400, 1'b0, 80, 80);

    // Two contexts on the same addresses, one of them invalidated in mid-stream
    for (int n = 0; n < 4000; n++) begin
      ctx_t ctx;
      ctx = (n % 2 == 0) ? ctx_t'(0) : ctx_t'(4);
      queue_request(kind_req(ctx, surface_a, (n % 4 < 3) ? KIND_WINDOW : mixed_kind()));
      if (n % 400 == 399) invalidate((n % 800 == 399) ? ctx_t'(0) : ctx_t'(4));
    end
    wait_idle();
  endtask

  task automatic test_two_contexts();
    set_modes(20, 200, 1'b0, 90, 90);
    interleave = 1'b0;
    for (int n = 0; n < 2000; n++) begin
      tc_req_t r;
      r = window_req(
          (n % 3 == 0) ? ctx_t'(1) : ctx_t'(7),
          surface_a,
          64 + random_in(
              0, 32
          ),
          32 + random_in(
              0, 32)
      );
      queue_request(r);
    end
    wait_idle();
  endtask

  task automatic test_stop();
    set_modes(20, 400, 1'b0, 80, 80);
    fork
      begin
        for (int n = 0; n < 4000; n++) begin
          queue_request(kind_req(
                        (n % 2 == 0) ? ctx_t'(1) : ctx_t'(7),
                        (n % 2 == 0) ? surface_a : surface_b,
                        mixed_kind()
                        ));
        end
      end
      begin
        for (int k = 0; k < 3; k++) begin
          repeat (1500) @(posedge clk);
          stop[7]  <= 1'b1;
          frame[7] <= frame[7] + 1;
          repeat (60) @(posedge clk);
          while (fill_q[7].size() > 0) @(posedge clk);
          stop[7] <= 1'b0;
        end
      end
    join
    wait_idle();
  endtask

  task automatic test_errors();
    set_modes(20, 300, 1'b0, 80, 80);
    error_per_mille = 80;
    for (int n = 0; n < 3000; n++) begin
      queue_request(kind_req((n % 2 == 0) ? ctx_t'(2) : ctx_t'(3), surface_b, mixed_kind()));
    end
    wait_idle();
    error_per_mille = 0;
  endtask

  task automatic test_reset();
    set_modes(20, 300, 1'b0, 80, 80);
    for (int n = 0; n < 600; n++) queue_request(kind_req(0, surface_a, mixed_kind()));

    // Reset in mid-traffic; the request waiting across it goes in the first cycle after it
    @(posedge clk);
    rst_n <= 1'b0;
    for (int c = 0; c < NUM_CTX; c++) frame[c] <= frame[c] + 1;
    repeat (3) @(posedge clk);
    send_q.delete();
    queue_request(window_req(0, surface_a, 8, 8));
    clear_statistics();
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (accepted_count != 1) fail("request not taken in the first cycle after reset");
    for (int n = 0; n < 600; n++) queue_request(kind_req(0, surface_a, mixed_kind()));
    wait_idle();
  endtask

  task automatic run_test(string name);
    do_reset();
    clear_statistics();
    case (name)
      "hit_rate": test_hit_rate();
      "random": test_random();
      "general": test_general();
      "address": test_address();
      "walk": begin
        test_walk(100, 100);
        test_walk(80, 100);
        test_walk(100, 80);
      end
      "full_class": test_full_class();
      "beat_queue": test_beat_queue();
      "invalidate": test_invalidate();
      "two_contexts": test_two_contexts();
      "stop": test_stop();
      "errors": test_errors();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", name));
    endcase
    if (name != "walk") report(name);
    $display("%s: done at cycle %0d, %0d texels checked, %0d skipped", name, cycle, texels_checked,
             texels_skipped);
  endtask

  initial begin
    int seed;
    string tests[$];
    clk = 1'b0;
    rst_n = 1'b0;
    invalidate_valid = 1'b0;
    invalidate_ctx = '0;
    stop = '0;
    req_valid = 1'b0;
    req = '0;
    req_user = '0;
    rsp_ready = 1'b0;
    rd_req_ready = 1'b0;
    rd_cpl_valid = 1'b0;
    rd_cpl = '0;
    errors = 0;
    cycle = 0;
    user_seq = 0;
    streaming_ctx = -1;
    fills_issued = 0;
    fills_outstanding = 0;
    texels_checked = 0;
    texels_skipped = 0;
    two_phase_reads = 0;
    multi_pass_count = 0;
    forced_writes = 0;
    class_tracking = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      frame[c] = 0;
      stop_count[c] = 0;
      beat_pos[c] = 0;
    end
    set_modes(20, 300, 1'b0, 80, 80);
    clear_statistics();

    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    void'($urandom(seed));
    for (int w = 0; w < IMAGE_WORDS; w++) image[w] = $urandom;

    // Surfaces sit high in the 40-bit space; the image repeats every 2 MiB
    surface_a = make_surface(40'h93_4000_0000, 256, 192, 2);
    surface_b = make_surface(40'h93_4006_0000, 512, 256, 0);
    surface_c = make_surface(40'hA0_0010_0000, 768, 384, 1);
    surface_d = make_pitched_surface(40'h40_0FFF_F000, 128, 128, 32'h0ABC_DE00);
    surface_e = make_pitched_surface(40'h20_0FFF_FF00, 128, 4096, 32'h07F0_1100);
    surfaces.push_back(surface_a);
    surfaces.push_back(surface_b);
    surfaces.push_back(surface_c);
    surfaces.push_back(surface_d);
    surfaces.push_back(surface_e);

    if ($value$plusargs("test=%s", test_name)) begin
      tests.push_back(test_name);
    end else begin
      test_name = "tc_all";
      tests = '{
          "hit_rate",
          "general",
          "address",
          "full_class",
          "beat_queue",
          "random",
          "two_contexts",
          "invalidate",
          "stop",
          "errors",
          "reset",
          "walk"
      };
    end
    foreach (tests[t]) run_test(tests[t]);

    if (texels_checked == 0) fail("no texel was checked");
    if (errors == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED: %s", test_name);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
