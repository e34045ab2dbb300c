// Unit testbench of the gradient unit
module tb_asw_grad;

  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_flow_pkg::*;

  localparam string TEST_NAME = "tb_asw_grad";
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int STALL_CYCLES = 20_000;
  localparam int DEFAULT_SEED = 1;
  localparam int PORTS = 2;
  localparam int PORT_I = 0;
  localparam int PORT_J = 1;
  localparam real TARGET_RATE = 1.0 / 8.0;

  // Clock, reset, cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint last_progress;
  int     errors;
  int     checked;
  int     dropped;
  string  test;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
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
  logic                       cmd_valid;
  logic                       cmd_ready;
  grad_cmd_t                  cmd;
  logic                       result_valid;
  logic                       result_ready;
  grad_result_t               result;
  logic         [NUM_CTX-1:0] stop;
  logic                       idle;
  logic         [  PORTS-1:0] req_valid;
  logic         [  PORTS-1:0] req_ready;
  mem_req_t     [  PORTS-1:0] req;
  logic         [  PORTS-1:0] cpl_valid;
  rd_cpl_t      [  PORTS-1:0] cpl;

  asw_grad u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_cmd_valid         (cmd_valid),
      .o_cmd_ready         (cmd_ready),
      .i_cmd               (cmd),
      .o_result_valid      (result_valid),
      .i_result_ready      (result_ready),
      .o_result            (result),
      .i_stop              (stop),
      .o_idle              (idle),
      .o_irow_rd_req_valid (req_valid[PORT_I]),
      .i_irow_rd_req_ready (req_ready[PORT_I]),
      .o_irow_rd_req       (req[PORT_I]),
      .i_irow_rd_cpl_valid (cpl_valid[PORT_I]),
      .i_irow_rd_cpl       (cpl[PORT_I]),
      .o_jtile_rd_req_valid(req_valid[PORT_J]),
      .i_jtile_rd_req_ready(req_ready[PORT_J]),
      .o_jtile_rd_req      (req[PORT_J]),
      .i_jtile_rd_cpl_valid(cpl_valid[PORT_J]),
      .i_jtile_rd_cpl      (cpl[PORT_J])
  );

  // Levels in memory, I and J each stored as luma level tiles
  typedef struct {
    int     width;
    int     height;
    longint pitch;
    longint i_base;
    longint j_base;
    ctx_t   ctx;
    byte    i_pixels[];
    byte    j_pixels[];
  } level_t;

  level_t levels[$];
  longint next_base;
  byte    memory[longint];

  function automatic longint tile_address(longint base, longint pitch, int x, int y);
    return base + longint'(y / 8) * pitch + longint'(x / 8) * 64 + (y % 8) * 8 + x % 8;
  endfunction

  // Textures: smooth ramps with noise, flat areas and random pixels
  function automatic int make_level(int width, int height, ctx_t ctx);
    level_t level;
    int     style;
    int     shift_x;
    int     shift_y;
    level.width  = width;
    level.height = height;
    level.ctx    = ctx;
    level.pitch  = ((((width + 7) / 8) * 64 + 255) / 256) * 256;
    level.i_base = next_base;
    next_base += level.pitch * ((height + 7) / 8) + 256 * $urandom_range(0, 4);
    level.j_base = next_base;
    next_base += level.pitch * ((height + 7) / 8) + 256 * $urandom_range(0, 4);
    level.i_pixels = new[width * height];
    level.j_pixels = new[width * height];
    style = $urandom_range(0, 2);
    shift_x = $urandom_range(0, 6) - 3;
    shift_y = $urandom_range(0, 6) - 3;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int value;
        case (style)
          0: value = $urandom_range(0, 255);
          1: value = (x * 7 + y * 13 + (x * y) % 29) % 256 + $urandom_range(0, 8);
          default:
          value = (x / 3 % 2 == y / 5 % 2) ? 230 + $urandom_range(0, 25) : $urandom_range(0, 20);
        endcase
        level.i_pixels[y*width+x] = byte'(value);
      end
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int sx;
        int sy;
        sx = x + shift_x;
        sy = y + shift_y;
        if (sx < 0) sx = 0;
        if (sx >= width) sx = width - 1;
        if (sy < 0) sy = 0;
        if (sy >= height) sy = height - 1;
        level.j_pixels[y*width+x] = byte'(int'(level.i_pixels[sy*width+sx]) + $urandom_range(0, 6));
      end
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        memory[tile_address(level.i_base, level.pitch, x, y)] = level.i_pixels[y*width+x];
        memory[tile_address(level.j_base, level.pitch, x, y)] = level.j_pixels[y*width+x];
      end
    end
    levels.push_back(level);
    return levels.size() - 1;
  endfunction

  // Reference: the Flow section's formulas in plain loops
  function automatic int pixel(const ref byte pixels[], input int width, int height, int x, int y);
    if (x < 0) x = 0;
    if (x >= width) x = width - 1;
    if (y < 0) y = 0;
    if (y >= height) y = height - 1;
    return int'(unsigned'(pixels[y*width+x]));
  endfunction

  function automatic grad_result_t reference(int index, int column, int row, int vx, int vy);
    grad_result_t expected;
    longint gxx;
    longint gxy;
    longint gyy;
    longint bx;
    longint by;
    int nx;
    int ny;
    int fx;
    int fy;
    gxx = 0;
    gxy = 0;
    gyy = 0;
    bx  = 0;
    by  = 0;
    nx  = vx >>> 5;
    ny  = vy >>> 5;
    fx  = vx & 31;
    fy  = vy & 31;
    for (int y = 4 * row; y <= 4 * row + 4; y++) begin
      for (int x = 4 * column; x <= 4 * column + 4; x++) begin
        int w;
        int h;
        int ix;
        int iy;
        int jw;
        int it;
        w = levels[index].width;
        h = levels[index].height;
        ix = pixel(levels[index].i_pixels, w, h, x + 1, y) -
            pixel(levels[index].i_pixels, w, h, x - 1, y);
        iy = pixel(levels[index].i_pixels, w, h, x, y + 1) -
            pixel(levels[index].i_pixels, w, h, x, y - 1);
        jw = (32 - fx) * (32 - fy) * pixel(levels[index].j_pixels, w, h, x + nx, y + ny) +
            fx * (32 - fy) * pixel(levels[index].j_pixels, w, h, x + nx + 1, y + ny) +
            (32 - fx) * fy * pixel(levels[index].j_pixels, w, h, x + nx, y + ny + 1) +
            fx * fy * pixel(levels[index].j_pixels, w, h, x + nx + 1, y + ny + 1);
        it = ((jw + 128) >> 8) - 4 * pixel(levels[index].i_pixels, w, h, x, y);
        gxx += ix * ix;
        gxy += ix * iy;
        gyy += iy * iy;
        bx += ix * it;
        by += iy * it;
      end
    end
    expected.gxx  = G_DIAG_W'(gxx);
    expected.gxy  = G_CROSS_W'(gxy);
    expected.gyy  = G_DIAG_W'(gyy);
    expected.bx   = B_SUM_W'(bx);
    expected.by   = B_SUM_W'(by);
    expected.user = '0;
    return expected;
  endfunction

  // Commands waiting to be sent, and results expected in order
  typedef struct {
    grad_result_t result;
    ctx_t         ctx;
    bit           may_drop;
    bit           unchecked;
  } expected_t;

  grad_cmd_t        commands        [$];
  expected_t        expected        [$];
  logic      [15:0] sequence_number;
  int               cmd_percent;
  int               result_percent;
  int               current_level;
  int               current_row;
  ctx_t             current_ctx;

  function automatic void queue_row(int index, int row, bit invalidate);
    grad_cmd_t command;
    command            = '0;
    command.row        = 1'b1;
    command.invalidate = invalidate;
    command.ctx        = levels[index].ctx;
    command.i_base     = addr_t'(levels[index].i_base);
    command.j_base     = addr_t'(levels[index].j_base);
    command.pitch      = LEVEL_PITCH_W'(levels[index].pitch);
    command.width      = level_dim_t'(levels[index].width);
    command.height     = level_dim_t'(levels[index].height);
    command.block_row  = block_index_t'(row);
    commands.push_back(command);
    current_level = index;
    current_row   = row;
    current_ctx   = levels[index].ctx;
  endfunction

  function automatic void queue_block(int column, int vx, int vy);
    grad_cmd_t command;
    expected_t entry;
    command           = '0;
    command.block_col = block_index_t'(column);
    command.vx        = flow_vec_t'(vx);
    command.vy        = flow_vec_t'(vy);
    command.user      = sequence_number;
    command.ctx       = current_ctx;
    commands.push_back(command);
    entry.result      = reference(current_level, column, current_row, vx, vy);
    entry.result.user = sequence_number;
    entry.ctx         = current_ctx;
    entry.may_drop    = stop[current_ctx];
    entry.unchecked   = 1'b0;
    expected.push_back(entry);
    sequence_number++;
  endfunction

  // Vectors: small motion, the whole range, and ones that push the patch past an edge
  function automatic int random_vector(int kind);
    case (kind)
      0: return $urandom_range(0, 255) - 128;
      1: return $urandom_range(0, 4095) - 2048;
      2:
      return ($urandom_range(
          0, 1
      ) != 0) ? 2047 - $urandom_range(
          0, 40
      ) : -2048 + $urandom_range(
          0, 40
      );
      default: return $urandom_range(0, 63) - 32;
    endcase
  endfunction

  function automatic void queue_sweep(int index, int row, bit invalidate, int sweeps, int kind);
    int blocks_wide;
    int base_x;
    int base_y;
    blocks_wide = (levels[index].width + 3) / 4;
    queue_row(index, row, invalidate);
    base_x = random_vector(kind);
    base_y = random_vector(kind);
    for (int s = 0; s < sweeps; s++) begin
      for (int column = 0; column < blocks_wide; column++) begin
        int vx;
        int vy;
        if (kind == 1 || kind == 2) begin
          vx = random_vector(kind);
          vy = random_vector(kind);
        end else begin
          vx = base_x + $urandom_range(0, 15) - 8;
          vy = base_y + $urandom_range(0, 15) - 8;
        end
        queue_block(column, vx, vy);
      end
    end
  endfunction

  // Command driver
  bit present_after_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= present_after_reset && commands.size() > 0;
      if (commands.size() > 0) cmd <= commands[0];
    end else begin
      if (cmd_valid && cmd_ready) void'(commands.pop_front());
      if (cmd_valid && !cmd_ready) begin
        cmd_valid <= 1'b1;
      end else if (commands.size() > 0 && $urandom_range(1, 100) <= cmd_percent) begin
        cmd_valid <= 1'b1;
        cmd       <= commands[0];
      end else begin
        cmd_valid <= 1'b0;
      end
    end
  end

  // Result checker
  always @(posedge clk) begin
    if (!rst_n) begin
      result_ready <= 1'b0;
    end else begin
      result_ready <= $urandom_range(1, 100) <= result_percent;
      if (result_valid && result_ready) begin
        last_progress = cycle;
        while (expected.size() > 0 && expected[0].result.user != result.user && expected[0].may_drop) begin
          void'(expected.pop_front());
          dropped++;
        end
        if (expected.size() == 0) begin
          fail($sformatf("unexpected result with payload %0d", result.user));
        end else begin
          if (stop[expected[0].ctx])
            fail($sformatf("result %0d of a stopped context", result.user));
          if (expected[0].unchecked) begin
            if (result.user !== expected[0].result.user)
              fail("payload out of order after a read error");
          end else if (result !== expected[0].result) begin
            fail($sformatf(
                 "result %0d: got gxx %0d gxy %0d gyy %0d bx %0d by %0d user %0d, expected gxx %0d gxy %0d gyy %0d bx %0d by %0d user %0d",
                 checked,
                 result.gxx,
                 $signed(
                     result.gxy
                 ),
                 result.gyy,
                 $signed(
                     result.bx
                 ),
                 $signed(
                     result.by
                 ),
                 result.user,
                 expected[0].result.gxx,
                 $signed(
                     expected[0].result.gxy
                 ),
                 expected[0].result.gyy,
                 $signed(
                     expected[0].result.bx
                 ),
                 $signed(
                     expected[0].result.by
                 ),
                 expected[0].result.user
                 ));
          end
          void'(expected.pop_front());
          checked++;
        end
      end
    end
  end

  // Memory model: random latency per request, beats of one context in request order
  int ready_percent;
  int latency_min;
  int latency_max;
  int requests   [PORTS];
  int error_ctx;
  int error_beats;

  class grad_store extends asw_unit_mem_pkg::asw_unit_mem_store;
    virtual function beat_t read_beat(int port, mem_req_t req, int beat);
      beat_t data;
      for (int n = 0; n < BEAT_BYTES; n++) begin
        longint address;
        address = longint'(req.addr) + 32 * beat + n;
        data[8*n+:8] = memory.exists(address) ? memory[address] : 8'ha5;
      end
      return data;
    endfunction

    // The gradient unit does not write
    virtual function void write_beat(mem_req_t req, int beat, wr_beat_t data, cpl_status_e status);
      error("write on a read-only port");
    endfunction

    // The body of fail, which is a task
    virtual function void error(string message);
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    endfunction

    virtual function cpl_status_e accept_read(int port, mem_req_t req);
      requests[port]++;
      return CPL_OK;
    endfunction

    virtual function cpl_status_e read_status(int port, mem_req_t req, int beat,
                                              cpl_status_e status);
      if (status == CPL_OK && int'(req.ctx) == error_ctx && port == PORT_J) begin
        error_beats++;
        return CPL_ERROR;
      end
      return status;
    endfunction
  endclass

  asw_unit_mem #(
      .READ_PORTS(PORTS)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_stop          (stop),
      .i_rd_latency_min(latency_min),
      .i_rd_latency_max(latency_max),
      .i_wr_latency_min(0),
      .i_wr_latency_max(0),
      .i_ready_percent (ready_percent),
      .i_max_reads     (0),
      .i_max_writes    (0),
      .i_reorder       (1'b1),
      .i_raw_hazard    (1'b0),
      .i_rd_hold       ('0),
      .i_wr_hold       (1'b0),
      .i_rd_req_valid  (req_valid),
      .o_rd_req_ready  (req_ready),
      .i_rd_req        (req),
      .o_rd_cpl_valid  (cpl_valid),
      .o_rd_cpl        (cpl),
      .i_wr_req_valid  (1'b0),
      .o_wr_req_ready  (),
      .i_wr_req        ('0),
      .i_wr_beat_valid (1'b0),
      .o_wr_beat_ready (),
      .i_wr_beat       ('0),
      .o_wr_cpl_valid  (),
      .o_wr_cpl        ()
  );

  initial begin
    grad_store store;
    store = new;
    u_mem.store = store;
  end

  // Checks on the ports
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (cmd_ready || result_valid || req_valid != '0) fail("valid or ready output high in reset");
    end
    if (cycle - last_progress > STALL_CYCLES && owed_results() > 0) begin
      $display("ERROR: no result for %0d cycles with %0d expected", STALL_CYCLES, expected.size());
      $display("TEST FAILED: %s", TEST_NAME);
      $fatal(1, "watchdog");
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: cycle watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: %s", TEST_NAME);
      $fatal(1, "watchdog");
    end
  end

  // Idle must never be claimed while the unit owes a result or has a read outstanding
  always @(negedge clk) begin
    if (rst_n && idle) begin
      int owed;
      owed = 0;
      foreach (expected[k]) if (!expected[k].may_drop && !stop[expected[k].ctx]) owed++;
      if (u_mem.outstanding_reads() > 0) fail("idle with reads outstanding");
      if (owed > 0 && commands.size() == 0 && !cmd_valid)
        fail($sformatf("idle with %0d results owed", owed));
    end
  end

  function automatic int owed_results();
    int owed;
    owed = 0;
    foreach (expected[k]) if (!expected[k].may_drop) owed++;
    return owed;
  endfunction

  // Results that a stop may drop are only counted once the unit has drained
  task automatic wait_drained();
    last_progress = cycle;
    while (commands.size() > 0 || owed_results() > 0 || cmd_valid) @(posedge clk);
    repeat (5) @(posedge clk);
    while (!idle) @(posedge clk);
    repeat (5) @(posedge clk);
    dropped += expected.size();
    expected.delete();
  endtask

  task automatic set_traffic(int cmd_p, int result_p, int ready_p, int latency_lo, int latency_hi);
    cmd_percent    = cmd_p;
    result_percent = result_p;
    ready_percent  = ready_p;
    latency_min    = latency_lo;
    latency_max    = latency_hi;
  endtask

  // Phases
  task automatic phase_sizes();
    int sizes[][2] = '{'{8, 8}, '{13, 9}, '{37, 21}, '{64, 40}, '{1080, 12}, '{75, 33}, '{9, 50}};
    foreach (sizes[s]) begin
      int index;
      int i_reads;
      int bursts;
      i_reads = requests[PORT_I];
      index   = make_level(sizes[s][0], sizes[s][1], ctx_t'($urandom_range(0, NUM_CTX - 1)));
      for (int row = 0; row < (sizes[s][1] + 3) / 4; row++) begin
        queue_sweep(index, row, row == 0, $urandom_range(1, 3), $urandom_range(0, 3));
      end
      wait_drained();

      // A sweep of the rows in order loads every tile row of I exactly once
      bursts = ((sizes[s][1] + 7) / 8) * ((2 * ((sizes[s][0] + 7) / 8) + 7) / 8);
      if (requests[PORT_I] - i_reads != bursts) begin
        fail($sformatf(
             "%0dx%0d: %0d I bursts read for %0d in the level",
             sizes[s][0],
             sizes[s][1],
             requests[PORT_I] - i_reads,
             bursts
             ));
      end
      $display("sizes: %0dx%0d done, %0d results checked", sizes[s][0], sizes[s][1], checked);
    end
  endtask

  // Vectors over the whole range scatter the patches over the level and force evictions
  task automatic phase_thrash();
    int index;
    index = make_level(1080, 64, 3'd4);
    for (int row = 0; row < 4; row++) queue_sweep(index, row * 4, row == 0, 1, 1);
    wait_drained();
    set_traffic(100, 100, 30, 150, 260);
    index = make_level(520, 260, 3'd4);
    for (int row = 20; row < 26; row++) queue_sweep(index, row, row == 20, 1, 1);
    wait_drained();
    $display("thrash: done, %0d results checked, %0d J reads", checked, requests[PORT_J]);
  endtask

  // Each level invalidates on the first row it runs, as the flow unit does on a level's first
  // row. Both contexts may still hold lines of an earlier level at the same tiles.
  task automatic phase_jumps();
    int first;
    int second;
    bit opened [int];
    first  = make_level(48, 44, 3'd1);
    second = make_level(30, 27, 3'd2);
    for (int n = 0; n < 24; n++) begin
      int index;
      bit invalidate;
      index         = ($urandom_range(0, 1) != 0) ? first : second;
      invalidate    = !opened.exists(index);
      opened[index] = 1'b1;
      queue_sweep(index, $urandom_range(0, (levels[index].height + 3) / 4 - 1), invalidate,
                  $urandom_range(1, 2), $urandom_range(0, 3));
    end
    wait_drained();
    $display("jumps: done, %0d results checked", checked);
  endtask

  function automatic int reads_of(int port, ctx_t ctx);
    int count;
    count = 0;
    for (int k = 0; k < u_mem.reads[port].size(); k++) begin
      if (u_mem.reads[port][k].req.ctx == ctx) count++;
    end
    return count;
  endfunction

  function automatic int pending_of(ctx_t ctx);
    int count;
    count = 0;
    foreach (expected[k]) if (expected[k].ctx == ctx) count++;
    return count;
  endfunction

  task automatic phase_stop();
    int victim;
    int other;
    int start_count;
    victim = make_level(96, 32, 3'd5);
    other  = make_level(40, 24, 3'd6);
    for (int row = 0; row < 8; row++) queue_sweep(victim, row, row == 0, 2, 1);
    for (int row = 0; row < 6; row++) queue_sweep(other, row, row == 0, 1, 0);
    start_count = checked;
    while (checked < 20 + start_count) @(posedge clk);
    while (reads_of(
        PORT_J, 3'd5
    ) + reads_of(
        PORT_I, 3'd5
    ) == 0 && pending_of(
        3'd5
    ) > 0)
      @(posedge clk);
    if (pending_of(3'd5) == 0) fail("the stopped context had no result left");
    $display("stop: raised with %0d I and %0d J reads of the context in flight", reads_of(
             PORT_I, 3'd5), reads_of(PORT_J, 3'd5));
    stop[5] <= 1'b1;
    foreach (expected[k]) if (expected[k].ctx == 3'd5) expected[k].may_drop = 1'b1;
    @(posedge clk);
    foreach (expected[k]) if (expected[k].ctx == 3'd5) expected[k].may_drop = 1'b1;
    wait_drained();
    stop[5] <= 1'b0;
    @(posedge clk);
    $display("stop: %0d results dropped, %0d checked", dropped, checked);
    if (dropped == 0) fail("the stop dropped no result");
    for (int row = 0; row < 3; row++) queue_sweep(victim, row, row == 0, 1, 0);
    wait_drained();
  endtask

  // J reads of one context end with CPL_ERROR, and the context is stopped a few cycles later as
  // its fault would stop it. Results before the stop cannot be checked, but the unit must drain
  // and the context must then run correctly, so no line filled with an error may hit.
  task automatic phase_error();
    int index;
    index = make_level(80, 24, 3'd7);
    error_beats = 0;
    error_ctx = 7;
    for (int row = 0; row < 6; row++) queue_sweep(index, row, row == 0, 1, 1);
    foreach (expected[k]) if (expected[k].ctx == 3'd7) expected[k].unchecked = 1'b1;
    while (error_beats == 0) @(posedge clk);
    repeat (3) @(posedge clk);
    stop[7] <= 1'b1;
    foreach (expected[k]) if (expected[k].ctx == 3'd7) expected[k].may_drop = 1'b1;
    @(posedge clk);
    error_ctx = -1;
    wait_drained();
    stop[7] <= 1'b0;
    @(posedge clk);
    $display("error: %0d error beats, %0d results dropped in all", error_beats, dropped);
    // No invalidate this time, so only the dropped lines keep the old data out
    for (int row = 0; row < 6; row++) queue_sweep(index, row, 1'b0, 1, 1);
    wait_drained();
    $display("error: context ran again, %0d results checked", checked);
  endtask

  task automatic phase_reset();
    int index;
    index = make_level(64, 24, 3'd3);
    for (int row = 0; row < 6; row++) queue_sweep(index, row, row == 0, 2, 1);
    repeat ($urandom_range(300, 600)) @(posedge clk);
    $display("reset: asserted with %0d results outstanding", expected.size());
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    commands.delete();
    expected.delete();
    // The first command after reset goes in with the cycle that ends reset
    queue_sweep(index, 2, 1'b1, 2, 0);
    queue_sweep(index, 3, 1'b0, 1, 2);
    present_after_reset = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    present_after_reset = 1'b0;
    if (!cmd_valid || !cmd_ready) fail("no command taken in the first cycle after reset");
    wait_drained();
    $display("reset: done, %0d results checked", checked);
  endtask

  task automatic phase_throughput();
    int     index;
    int     start_count;
    longint start_cycle;
    longint end_cycle;
    real    rate;
    set_traffic(100, 100, 100, 200, 200);
    index = make_level(1080, 40, 3'd0);
    for (int row = 0; row < 10; row++) queue_sweep(index, row, row == 0, 2, 0);
    while (checked < 200) @(posedge clk);
    start_count = checked;
    start_cycle = cycle;
    while (expected.size() > 0) @(posedge clk);
    end_cycle = cycle;
    rate = real'(checked - start_count) / real'(end_cycle - start_cycle);
    $display("PERF grad_unit cycles=%0d blocks=%0d blocks_per_clock=%.4f target=%.4f",
             end_cycle - start_cycle, checked - start_count, rate, TARGET_RATE);
    $display("J reads %0d, I reads %0d, peak outstanding J %0d I %0d", requests[PORT_J],
             requests[PORT_I], u_mem.outstanding_peak[PORT_J], u_mem.outstanding_peak[PORT_I]);
    if (rate < TARGET_RATE)
      fail($sformatf("%.4f block iterations a clock, below one every 8", rate));
    wait_drained();
  endtask

  // Sequence
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    // A test line's own seed wins over the runner's
    void'($value$plusargs("fixed_seed=%d", seed));
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    cycle               = 0;
    last_progress       = 0;
    errors              = 0;
    checked             = 0;
    dropped             = 0;
    next_base           = 40'h10_0000;
    sequence_number     = '0;
    stop                = '0;
    rst_n               = 1'b0;
    cmd                 = '0;
    error_ctx           = -1;
    error_beats         = 0;
    present_after_reset = 1'b0;
    requests            = '{default: 0};
    set_traffic(70, 70, 80, 1, 250);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test == "perf") begin
      phase_throughput();
    end else begin
      phase_sizes();
      set_traffic(100, 100, 100, 150, 260);
      phase_jumps();
      phase_thrash();
      set_traffic(80, 60, 70, 1, 250);
      phase_stop();
      phase_error();
      phase_reset();
    end

    $display("checked %0d results, %0d dropped by a stop, %0d I and %0d J reads", checked, dropped,
             requests[PORT_I], requests[PORT_J]);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED: %s", TEST_NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s", TEST_NAME);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
