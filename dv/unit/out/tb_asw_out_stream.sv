// Unit test of asw_out_stream against a reference of the stream specification
module tb_asw_out_stream;

  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_out_stream_pkg::*;

  // The model and the stimulus are updated in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int SEED = 7;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int PHASE_CYCLES = 600000;
  localparam int CHANNELS = 4;
  localparam int WORDS = 16 * 34 * 16;
  localparam string NAME = "asw_out_stream";

  // A job as the command processor would decode it
  typedef struct {
    int width;
    int height;
    int rows;
    int channel;
    int format;
    int epoch;
    int next_start;
    bit active;
  } job_t;

  // A started strip, in start order
  typedef struct {
    int ctx;
    int epoch;
    int strip;
    int channel;
    int width;
    int rows;
    int lines;
    int format;
    int total_beats;
    int kept;
  } strip_t;

  // Completion expected at the scheduler port
  typedef struct {
    int ctx;
    int strip;
    seg_status_e status;
  } completion_t;

  logic                                clk;
  logic                                rst_n;
  logic                                grant_valid;
  logic                                grant_ready;
  channel_t                            grant_channel;
  logic          [STREAM_CHANNELS-1:0] stream_grant;
  logic                                start_valid;
  logic                                start_ready;
  seg_start_t                          start;
  warp_job_t     [        NUM_CTX-1:0] warp_job;
  logic          [        NUM_CTX-1:0] stop;
  logic                                pixel_valid;
  logic                                pixel_ready;
  pixel_beat_t                         pixel;
  logic                                hdr_valid;
  logic                                hdr_ready;
  channel_t                            hdr_channel;
  seg_index_t                          hdr_strip;
  lines_t                              hdr_lines;
  coord_t                              hdr_width;
  logic                                hdr_error;
  logic                                tvalid;
  logic                                tready;
  stream_data_t                        tdata;
  logic                                tuser;
  logic                                tlast;
  channel_t                            tdest;
  logic                                other_complete;
  logic                                complete_valid;
  seg_complete_t                       complete;
  logic          [        NUM_CTX-1:0] ctx_busy;
  logic          [               31:0] watchdog;
  logic                                watchdog_event;

  always #5 clk = ~clk;

  asw_out_stream u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_grant_valid   (grant_valid),
      .o_grant_ready   (grant_ready),
      .i_grant_channel (grant_channel),
      .o_stream_grant  (stream_grant),
      .i_start_valid   (start_valid),
      .i_start_ready   (start_ready),
      .i_start         (start),
      .i_warp_job      (warp_job),
      .i_stop          (stop),
      .i_pixel_valid   (pixel_valid),
      .o_pixel_ready   (pixel_ready),
      .i_pixel         (pixel),
      .o_hdr_valid     (hdr_valid),
      .i_hdr_ready     (hdr_ready),
      .o_hdr_channel   (hdr_channel),
      .o_hdr_strip     (hdr_strip),
      .o_hdr_lines     (hdr_lines),
      .o_hdr_width     (hdr_width),
      .o_hdr_error     (hdr_error),
      .o_tvalid        (tvalid),
      .i_tready        (tready),
      .o_tdata         (tdata),
      .o_tuser         (tuser),
      .o_tlast         (tlast),
      .o_tdest         (tdest),
      .i_other_complete(other_complete),
      .o_complete_valid(complete_valid),
      .o_complete      (complete),
      .o_ctx_busy      (ctx_busy),
      .i_watchdog      (watchdog),
      .o_watchdog_event(watchdog_event)
  );

  // Test state
  job_t         jobs                [ NUM_CTX];
  strip_t       started             [       $];
  strip_t       headed              [       $];
  completion_t  completions         [       $];
  pixel_beat_t  source              [       $];
  // Beats taken at the port and not yet at the write side behind the input
  // buffer, where the stream path decides whether to keep or drop them
  pixel_beat_t  input_beats         [       $];
  stream_data_t kept_beats          [longint];
  int           grants              [CHANNELS];
  bit           channel_open        [CHANNELS];
  int           errors;
  int           cycle;
  int           pixel_percent;
  int           grant_percent;
  int           header_percent;
  int           ready_percent;
  int           other_percent;
  int           strips_out;
  int           error_strips;
  int           beats_out;
  int           watchdog_events;
  int           stall_cycles;
  int           stall_hold;
  int           stall_event_at;
  int           max_started_ahead;
  bit           start_now;
  int           start_ctx;
  bit           pixel_taken;
  int           strips_in_source;
  bit           allow_stopped;
  bit           release_reset;
  bit           first_access;
  int           restarts;
  int           stopped_completions;

  // Output position inside the strip at the head of `headed`
  int           out_row;
  int           out_beat;

  function automatic logic [31:0] pixel_value(int c, int e, int x, int y);
    logic [31:0] key;
    key = 32'(c) * 32'd7919 + 32'(e) * 32'd104729 + 32'(y) * 32'd4099 + 32'(x);
    return key * 32'h9E37_79B1;
  endfunction

  // RGBA8 as the stream carries it
  function automatic logic [31:0] reference_pixel(logic [31:0] value, int format);
    logic [31:0] result;
    int channel_value;
    if (format == 0) return value;
    for (int channel = 0; channel < 3; channel++) begin
      channel_value = (int'(value[channel*10+:10]) + 2) / 4;
      if (channel_value > 255) channel_value = 255;
      result[channel*8+:8] = 8'(channel_value);
    end
    result[31:24] = 8'(int'(value[31:30]) * 85);
    return result;
  endfunction

  function automatic longint beat_key(int c, int e, int s, int x, int y);
    return (longint'(c) << 56) | (longint'(e & 255) << 48) | (longint'(s & 65535) << 32)
        | (longint'(y) << 16) | longint'(x);
  endfunction

  function automatic int strip_lines(int c, int s);
    int left;
    left = jobs[c].height - s * jobs[c].rows;
    return (left < jobs[c].rows) ? left : jobs[c].rows;
  endfunction

  function automatic int strip_count(int c);
    return (jobs[c].height + jobs[c].rows - 1) / jobs[c].rows;
  endfunction

  function automatic int blocks_of(int width);
    return (width + SEGMENT_PIXELS - 1) / SEGMENT_PIXELS;
  endfunction

  function automatic int beats_of_block(int width, int block);
    int pixels;
    pixels = width - block * SEGMENT_PIXELS;
    if (pixels > SEGMENT_PIXELS) pixels = SEGMENT_PIXELS;
    return (pixels + LANES - 1) / LANES;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic drive_job(int c);
    warp_job[c] = '0;
    warp_job[c].width = COORD_W'(jobs[c].width);
    warp_job[c].height = COORD_W'(jobs[c].height);
    warp_job[c].strip_rows = 7'(jobs[c].rows);
    warp_job[c].to_stream = 1'b1;
    warp_job[c].channel = 2'(jobs[c].channel);
    warp_job[c].format = texel_format_e'(jobs[c].format);
    warp_job[c].out_base = 40'($urandom) << 8;
  endtask

  task automatic set_job(int c, int width, int height, int rows, int channel, int format);
    jobs[c].width = width;
    jobs[c].height = height;
    jobs[c].rows = rows;
    jobs[c].channel = channel;
    jobs[c].format = format;
    jobs[c].epoch++;
    jobs[c].next_start = 0;
    jobs[c].active = 1'b1;
    drive_job(c);
  endtask

  // Beats of one strip in the warp's walk order: column blocks, rows inside a block
  task automatic add_strip_beats(int c, int s);
    int lines;
    int y;
    int x;
    int beats;
    pixel_beat_t value;
    lines = strip_lines(c, s);
    for (int block = 0; block < blocks_of(jobs[c].width); block++) begin
      beats = beats_of_block(jobs[c].width, block);
      for (int row = 0; row < lines; row++) begin
        y = s * jobs[c].rows + row;
        for (int b = 0; b < beats; b++) begin
          x = block * SEGMENT_PIXELS + b * LANES;
          value = '0;
          value.ctx = CTX_W'(c);
          value.strip = SEG_INDEX_W'(s);
          value.x = COORD_W'(x);
          value.y = COORD_W'(y);
          for (int lane = 0; lane < LANES; lane++) begin
            value.lane_valid[lane] = x + lane < jobs[c].width;
            value.pixels[lane] = pixel_value(c, jobs[c].epoch, x + lane, y);
            if (jobs[c].format == 1) value.pixels[lane][31:30] = 2'(x + lane + y);
          end
          value.segment_last = b == beats - 1;
          value.strip_last = value.segment_last && row == lines - 1 &&
              block == blocks_of(jobs[c].width) - 1;
          source.push_back(value);
          if (value.strip_last) strips_in_source++;
        end
      end
    end
  endtask

  // Stop as the warp sees it: the first `issued` beats still arrive
  task automatic stop_context(int c, int issued);
    if (pixel_valid && issued < 1) issued = 1;
    for (int i = source.size() - 1; i >= issued; i--) begin
      if (int'(source[i].ctx) == c) begin
        if (source[i].strip_last) strips_in_source--;
        source.delete(i);
      end
    end
    stop[c] = 1'b1;
    jobs[c].active = 1'b0;
  endtask

  // Context reset once nothing of it is left in the warp or the stream path
  task automatic reset_context(int c);
    int start;
    start = cycle;
    while ((ctx_busy[c] || beats_left(c)) && cycle - start < PHASE_CYCLES) @(negedge clk);
    if (ctx_busy[c]) fail($sformatf("ctx %0d still held by the stream path", c));
    stop[c] = 1'b0;
  endtask

  function automatic bit beats_left(int c);
    foreach (source[i]) if (int'(source[i].ctx) == c) return 1'b1;
    return 1'b0;
  endfunction

  // Reference of the reorder addressing: the write and read address of every
  // segment, the step S of each strip and the rule that a segment is never
  // written before the strip before has read it
  int shadow_owner    [WORDS];
  int write_strip;
  int write_position;
  int write_beat;
  int read_strip;
  int read_position;
  int read_beat;
  int strip_step      [int];
  int strip_blocks    [int];
  int strip_lines_seen[int];
  int strip_width_seen[int];
  int strip_serial;
  int serial_of_start [    $];
  int reads_done      [int];
  int steps_checked;
  int steps_restarted;
  int longest_run;
  int current_run;

  function automatic int mod_positive(longint value, int modulus);
    if (modulus <= 0) return int'(value);
    return int'(value % longint'(modulus));
  endfunction

  function automatic int segment_address(int serial, int position, int step);
    int last;
    last = strip_blocks[serial] * strip_lines_seen[serial] - 1;
    if (position == last) return last;
    return mod_positive(longint'(position) * longint'(step), last);
  endfunction

  function automatic int segment_beats(int serial, int position, bit line_order);
    int block;
    if (line_order) block = position % strip_blocks[serial];
    else block = position / strip_lines_seen[serial];
    return beats_of_block(strip_width_seen[serial], block);
  endfunction

  // Write side: the strip's step is seen at its second segment
  task automatic check_write(int address);
    int serial;
    int last;
    int expected;
    int continued;
    int previous;
    if (write_strip >= serial_of_start.size()) begin
      fail("buffer write with no strip started");
      return;
    end
    serial = serial_of_start[write_strip];
    last = strip_blocks[serial] * strip_lines_seen[serial] - 1;
    previous = serial - 1;
    if (write_position == 1 && write_beat == 0 && last > 1) begin
      continued = -1;
      if (strip_step.exists(
              previous
          ) && strip_width_seen[previous] == strip_width_seen[serial] &&
              strip_lines_seen[previous] == strip_lines_seen[serial]) begin
        continued = mod_positive(longint'(strip_step[previous]) * strip_lines_seen[previous], last);
      end
      strip_step[serial] = address / 16;
      if (continued < 0) begin
        if (strip_step[serial] != 1) begin
          fail($sformatf(
               "strip %0d of a new geometry starts with step %0d", serial, strip_step[serial]));
        end
        if (previous >= 0) restarts++;
      end else if (reads_done.exists(previous)) begin
        if (strip_step[serial] != 1 && strip_step[serial] != continued) begin
          fail($sformatf(
               "strip %0d starts with step %0d, expected 1 or %0d",
               serial,
               strip_step[serial],
               continued
               ));
        end
      end else if (strip_step[serial] != continued) begin
        fail($sformatf(
             "strip %0d step %0d, expected %0d with the buffer not empty",
             serial,
             strip_step[serial],
             continued
             ));
      end
      if (continued >= 0 && strip_step[serial] == continued) begin
        current_run++;
        if (current_run > longest_run) longest_run = current_run;
      end else begin
        if (continued >= 0) steps_restarted++;
        current_run = 0;
      end
      steps_checked++;
    end
    if (write_position == 0 && write_beat == 0 && last <= 1) strip_step[serial] = 1;
    if (write_position >= 1 || last <= 1) begin
      expected = segment_address(serial, write_position, strip_step[serial]) * 16 + write_beat;
      if (address != expected) begin
        fail($sformatf(
             "strip %0d segment %0d beat %0d written at %0d, expected %0d",
             serial,
             write_position,
             write_beat,
             address,
             expected
             ));
      end
    end else if (address != write_beat) begin
      fail($sformatf("strip %0d first segment written at %0d", serial, address));
    end
    if (shadow_owner[address] >= 0) begin
      fail($sformatf(
           "word %0d of strip %0d overwritten by strip %0d before it was read",
           address,
           shadow_owner[address],
           serial
           ));
    end
    shadow_owner[address] = serial;
    write_beat++;
    if (write_beat == segment_beats(serial, write_position, 1'b0)) begin
      write_beat = 0;
      write_position++;
      if (write_position == last + 1) begin
        write_position = 0;
        write_strip++;
      end
    end
  endtask

  // Read side: line order with the step of the next strip
  task automatic check_read(int address);
    int serial;
    int last;
    int step;
    int expected;
    if (read_strip >= serial_of_start.size()) begin
      fail("buffer read with no strip started");
      return;
    end
    serial = serial_of_start[read_strip];
    last   = strip_blocks[serial] * strip_lines_seen[serial] - 1;
    if (!strip_step.exists(serial)) strip_step[serial] = 1;
    step = mod_positive(longint'(strip_step[serial]) * strip_lines_seen[serial], last);
    expected = segment_address(serial, read_position, step) * 16 + read_beat;
    if (last > 1 && address != expected) begin
      fail($sformatf(
           "strip %0d line-order segment %0d beat %0d read at %0d, expected %0d",
           serial,
           read_position,
           read_beat,
           address,
           expected
           ));
    end
    if (shadow_owner[address] != serial) begin
      fail($sformatf(
           "word %0d read for strip %0d holds strip %0d", address, serial, shadow_owner[address]));
    end
    shadow_owner[address] = -1;
    read_beat++;
    if (read_beat == segment_beats(serial, read_position, 1'b1)) begin
      read_beat = 0;
      read_position++;
      if (read_position == last + 1) begin
        read_position = 0;
        reads_done[serial] = 1;
        read_strip++;
      end
    end
  endtask

  // Header and stream beats against the started strips
  task automatic check_header();
    strip_t entry;
    bit expected_error;
    if (started.size() == 0) begin
      fail("header with no strip started");
      return;
    end
    entry = started.pop_front();
    expected_error = entry.kept < entry.total_beats;
    if (int'(hdr_channel) != entry.channel || int'(hdr_strip) != entry.strip
        || int'(hdr_lines) != entry.lines || int'(hdr_width) != entry.width
        || hdr_error != expected_error) begin
      fail($sformatf(
           "header ch %0d strip %0d lines %0d width %0d error %0d, expected %0d %0d %0d %0d %0d",
           hdr_channel,
           hdr_strip,
           hdr_lines,
           hdr_width,
           hdr_error,
           entry.channel,
           entry.strip,
           entry.lines,
           entry.width,
           expected_error
           ));
    end
    if (expected_error) error_strips++;
    headed.push_back(entry);
  endtask

  task automatic check_beat();
    strip_t entry;
    int line_beats;
    int x;
    int y;
    longint key;
    stream_data_t expected;
    if (headed.size() == 0) begin
      fail("stream beat before its header");
      return;
    end
    entry = headed[0];
    line_beats = (entry.width + LANES - 1) / LANES;
    x = out_beat * LANES;
    y = entry.strip * entry.rows + out_row;
    key = beat_key(entry.ctx, entry.epoch, entry.strip, x, y);
    expected = kept_beats.exists(key) ? kept_beats[key] : '0;
    if (!kept_beats.exists(key) && entry.kept == entry.total_beats) begin
      fail($sformatf(
           "ctx %0d strip %0d beat (%0d, %0d) never reached the port", entry.ctx, entry.strip, x, y
           ));
    end
    if (kept_beats.exists(key)) kept_beats.delete(key);
    if (tdata != expected) begin
      fail($sformatf(
           "ctx %0d strip %0d pixels at (%0d, %0d): %h, expected %h",
           entry.ctx,
           entry.strip,
           x,
           y,
           tdata,
           expected
           ));
    end
    if (tuser != (out_row == 0 && out_beat == 0)) fail("TUSER off the strip's first beat");
    if (tlast != (out_beat == line_beats - 1)) fail("TLAST off the line's last beat");
    if (int'(tdest) != entry.channel)
      fail($sformatf("TDEST %0d, expected %0d", tdest, entry.channel));
    beats_out++;
    out_beat++;
    if (out_beat == line_beats) begin
      out_beat = 0;
      out_row++;
      if (out_row == entry.lines) begin
        if (entry.kept == entry.total_beats) begin
          completions.push_back('{ctx: entry.ctx, strip: entry.strip, status: SEG_DONE});
        end
        out_row = 0;
        void'(headed.pop_front());
        strips_out++;
      end
    end
  endtask

  // A delivered strip completes after its last beat has left, a stopped one
  // when its last beat reaches the port
  task automatic check_complete();
    int found;
    found = -1;
    foreach (completions[i]) begin
      if (found < 0 && completions[i].ctx == int'(complete.ctx)
          && completions[i].strip == int'(complete.index)
          && completions[i].status == complete.status) begin
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "completion ctx %0d strip %0d %s not expected",
           complete.ctx,
           complete.index,
           complete.status.name()
           ));
    end else begin
      completions.delete(found);
      if (complete.status == SEG_STOPPED) stopped_completions++;
    end
  endtask

  task automatic note_pixel(pixel_beat_t beat);
    strip_t entry;
    stream_data_t value;
    int index;
    index = -1;
    for (int i = started.size() - 1; i >= 0; i--) begin
      if (started[i].ctx == int'(beat.ctx) && started[i].strip == int'(beat.strip)
          && started[i].epoch == jobs[beat.ctx].epoch) begin
        index = i;
      end
    end
    if (beat.strip_last && stop[beat.ctx]) begin
      completions.push_back('{ctx: int'(beat.ctx), strip: int'(beat.strip), status: SEG_STOPPED
                            });
    end
    if (stop[beat.ctx]) return;
    if (index < 0) begin
      fail($sformatf("beat of ctx %0d strip %0d taken with its strip not open", beat.ctx, beat.strip
           ));
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      value[lane*32+:32] = beat.lane_valid[lane] ?
          reference_pixel(beat.pixels[lane], jobs[beat.ctx].format) : 32'd0;
    end
    kept_beats[beat_key(beat.ctx, jobs[beat.ctx].epoch, beat.strip, beat.x, beat.y)] = value;
    started[index].kept++;
  endtask

  task automatic note_start();
    strip_t entry;
    int c;
    c = start_ctx;
    entry.ctx = c;
    entry.epoch = jobs[c].epoch;
    entry.strip = jobs[c].next_start;
    entry.channel = jobs[c].channel;
    entry.width = jobs[c].width;
    entry.rows = jobs[c].rows;
    entry.lines = strip_lines(c, entry.strip);
    entry.format = jobs[c].format;
    entry.total_beats = 0;
    for (int block = 0; block < blocks_of(entry.width); block++) begin
      entry.total_beats += beats_of_block(entry.width, block) * entry.lines;
    end
    entry.kept = 0;
    started.push_back(entry);
    strip_blocks[strip_serial] = blocks_of(entry.width);
    strip_lines_seen[strip_serial] = entry.lines;
    strip_width_seen[strip_serial] = entry.width;
    serial_of_start.push_back(strip_serial);
    strip_serial++;
    grants[entry.channel]--;
    if (!stop[c]) add_strip_beats(c, entry.strip);
    jobs[c].next_start++;
  endtask

  task automatic clear_state();
    started.delete();
    headed.delete();
    completions.delete();
    source.delete();
    input_beats.delete();
    strips_in_source = 0;
    serial_of_start.delete();
    strip_step.delete();
    reads_done.delete();
    foreach (shadow_owner[i]) shadow_owner[i] = -1;
    foreach (grants[ch]) grants[ch] = 0;
    write_strip = 0;
    write_position = 0;
    write_beat = 0;
    read_strip = 0;
    read_position = 0;
    read_beat = 0;
    strip_serial = 0;
    out_row = 0;
    out_beat = 0;
    stall_cycles = 0;
    foreach (jobs[c]) jobs[c].active = 1'b0;
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    grant_valid = 1'b0;
    grant_channel = '0;
    start_valid = 1'b0;
    start_ready = 1'b0;
    start = '0;
    warp_job = '0;
    stop = '0;
    pixel_valid = 1'b0;
    pixel = '0;
    hdr_ready = 1'b0;
    tready = 1'b0;
    other_complete = 1'b0;
    watchdog = '0;
    errors = 0;
    cycle = 0;
    pixel_percent = 90;
    grant_percent = 30;
    header_percent = 70;
    ready_percent = 80;
    other_percent = 30;
    strips_out = 0;
    error_strips = 0;
    beats_out = 0;
    watchdog_events = 0;
    stall_hold = 0;
    stall_event_at = -1;
    max_started_ahead = 2;
    start_now = 1'b0;
    allow_stopped = 1'b0;
    release_reset = 1'b0;
    first_access = 1'b0;
    restarts = 0;
    stopped_completions = 0;
    steps_checked = 0;
    steps_restarted = 0;
    longest_run = 0;
    current_run = 0;
    foreach (jobs[c]) begin
      jobs[c].epoch  = 0;
      jobs[c].active = 1'b0;
    end
    foreach (channel_open[ch]) channel_open[ch] = 1'b1;
    clear_state();
  end

  // Port checks and the reference at the clock edge
  always @(posedge clk) begin
    cycle++;
    pixel_taken = 1'b0;
    if (!rst_n) begin
      if (cycle > 1 && (grant_ready || pixel_ready || hdr_valid || tvalid || complete_valid
                        || stream_grant != '0 || ctx_busy != '0 || watchdog_event)) begin
        fail("valid, ready or busy output high in reset");
      end
    end else begin
      if (grant_ready != (grants[grant_channel] < MAX_GRANTS)) begin
        fail($sformatf(
             "GRANT_READY %0d with %0d grants on channel %0d",
             grant_ready,
             grants[grant_channel],
             grant_channel
             ));
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (stream_grant[ch] && grants[ch] == 0)
          fail($sformatf("grant shown on empty channel %0d", ch));
      end
      if (complete_valid && other_complete) fail("completion in a cycle taken by the strip writer");
      if (complete_valid) check_complete();
      if (u_dut.u_buffer.i_read_enable) check_read(int'(u_dut.u_buffer.i_read_address));
      if (u_dut.u_buffer.i_write_enable) check_write(int'(u_dut.u_buffer.i_write_address));
      if (hdr_valid && hdr_ready) check_header();
      if (tvalid && tready) check_beat();
      if (tvalid && !tready) begin
        stall_cycles++;
        if (watchdog != 0 && stall_cycles == int'(watchdog) && !watchdog_event) begin
          fail($sformatf("no watchdog event after %0d stalled cycles", stall_cycles));
        end
      end else begin
        stall_cycles = 0;
      end
      if (watchdog_event) begin
        watchdog_events++;
        if (watchdog == 0 || stall_cycles != int'(watchdog)) begin
          fail($sformatf("watchdog event after %0d stalled cycles", stall_cycles));
        end
      end
      if (grant_valid && grant_ready) grants[grant_channel]++;
      if (start_valid && start_ready) note_start();
      if (u_dut.u_write.i_pixel_valid && u_dut.u_write.o_pixel_ready) begin
        if (input_beats.size() == 0) begin
          fail("beat at the write side that the port never took");
        end else begin
          if (u_dut.u_write.i_pixel != input_beats[0]) fail("beat changed in the input buffer");
          note_pixel(input_beats.pop_front());
        end
      end
      if (pixel_valid && pixel_ready) begin
        pixel_taken = 1'b1;
        input_beats.push_back(pixel);
      end
    end
  end

  // Stimulus between edges
  bit stimulus_seeded;
  int candidates[$];
  int pick;

  initial stimulus_seeded = 1'b0;

  always @(negedge clk) begin
    if (!stimulus_seeded) begin
      void'($urandom(SEED + 1));
      stimulus_seeded = 1'b1;
    end
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
      first_access = 1'b1;
    end

    // Warp beats
    if (pixel_taken) begin
      if (source[0].strip_last) strips_in_source--;
      void'(source.pop_front());
      pixel_valid = 1'b0;
    end
    if (!pixel_valid && source.size() != 0 && $urandom_range(99) < pixel_percent) begin
      pixel_valid = 1'b1;
      pixel = source[0];
    end

    // The scheduler starts a stream strip on a channel that shows a grant
    start_valid = 1'b0;
    start_ready = 1'b0;
    if (rst_n && start_now) begin
      candidates.delete();
      for (int c = 0; c < NUM_CTX; c++) begin
        if (jobs[c].active && jobs[c].next_start < strip_count(
                c
            ) && stream_grant[jobs[c].channel] && (!stop[c] || allow_stopped)) begin
          candidates.push_back(c);
        end
      end
      if (candidates.size() != 0 && strips_in_source < max_started_ahead) begin
        pick = candidates[$urandom_range(candidates.size()-1)];
        start_ctx = pick;
        start_valid = 1'b1;
        start_ready = 1'b1;
        start = '{
            ctx: CTX_W'(pick),
            index: SEG_INDEX_W'(jobs[pick].next_start),
            resume: 1'b0,
            resume_point: '0
        };
      end
    end

    // Display side: grants by channel, headers and TREADY
    grant_valid = 1'b0;
    if (rst_n && $urandom_range(99) < grant_percent) begin
      grant_channel = 2'($urandom_range(CHANNELS - 1));
      grant_valid   = channel_open[grant_channel];
    end
    hdr_ready = rst_n && $urandom_range(99) < header_percent;
    if (stall_hold > 0) begin
      tready = 1'b0;
      if (tvalid) stall_hold--;
    end else begin
      tready = rst_n && $urandom_range(99) < ready_percent;
    end
    other_complete = rst_n && $urandom_range(99) < other_percent;

    // Accesses in the first cycle after a reset
    if (first_access) begin
      grant_valid = 1'b1;
      grant_channel = 2'd1;
      hdr_ready = 1'b1;
      tready = 1'b1;
      first_access = 1'b0;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "watchdog");
    end
  end

  function automatic bit jobs_running();
    foreach (jobs[c]) if (jobs[c].active && jobs[c].next_start < strip_count(c)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_idle();
    int start_cycle;
    start_cycle = cycle;
    while ((jobs_running() || source.size() != 0 || started.size() != 0 || headed.size() != 0
            || completions.size() != 0) && cycle - start_cycle < PHASE_CYCLES) begin
      @(negedge clk);
    end
    if (cycle - start_cycle >= PHASE_CYCLES) begin
      fail($sformatf(
           "traffic did not drain: %0d started, %0d headed, %0d beats, %0d completions",
           started.size(),
           headed.size(),
           source.size(),
           completions.size()
           ));
    end
    repeat (10) @(negedge clk);
    if (ctx_busy != '0) fail($sformatf("busy contexts %b at idle", ctx_busy));
  endtask

  initial begin
    int  start_cycle;
    int  start_beats;
    int  errors_before;
    int  events_before;
    real rate;

    void'($urandom(SEED));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    start_now = 1'b1;

    // Full width, same geometry for longer than the period of S (45 strips of 8 rows)
    ready_percent = 100;
    pixel_percent = 100;
    header_percent = 100;
    grant_percent = 50;
    set_job(0, 2160, 8 * 47, 8, 0, 0);
    repeat (20000) @(negedge clk);
    start_cycle = cycle;
    start_beats = beats_out;
    repeat (20000) @(negedge clk);
    rate = real'(beats_out - start_beats) / real'(cycle - start_cycle);
    $display("stream beats a cycle at 2160 wide without backpressure: %0.3f", rate);
    if (rate < 0.95) fail($sformatf("stream rate %0.3f beats a cycle", rate));
    wait_idle();
    $display("full width: %0d steps checked, longest continued run %0d strips", steps_checked,
             longest_run);
    if (longest_run < 46) fail("the step S did not run past its period");

    // 20% random backpressure on TREADY and on the pixel port
    ready_percent = 80;
    pixel_percent = 80;
    set_job(1, 2160, 16 * 6, 16, 1, 0);
    repeat (12000) @(negedge clk);
    start_cycle = cycle;
    start_beats = beats_out;
    repeat (60000) @(negedge clk);
    rate = real'(beats_out - start_beats) / real'(cycle - start_cycle);
    $display("PERF stream pixels a clock at 2160 wide with 20%% backpressure: %0.3f", rate * LANES);
    wait_idle();

    // Widths that are not a multiple of 64, RGB10A2, backpressure everywhere
    ready_percent  = 80;
    pixel_percent  = 85;
    header_percent = 60;
    grant_percent  = 20;
    set_job(1, 130, 8 * 13, 8, 1, 1);
    wait_idle();
    set_job(2, 200, 16 * 5, 16, 2, 0);
    wait_idle();

    // Width and height changes between strips, with several channels at once
    set_job(1, 200, 16 * 3 + 8, 16, 1, 0);
    set_job(3, 136, 8 * 4 + 3, 8, 3, 1);
    set_job(4, 8, 16 + 5, 16, 0, 0);
    set_job(5, 2100, 16 * 2, 16, 2, 1);
    wait_idle();
    if (restarts == 0) fail("no strip of a new geometry");

    // A channel without grants holds back only its own strips
    channel_open[3] = 1'b0;
    set_job(6, 72, 16 * 20, 16, 3, 0);
    set_job(1, 520, 8 * 4, 8, 1, 0);
    start_cycle = cycle;
    while ((jobs[1].next_start < strip_count(
        1
    ) || headed.size() != 0 || started.size() > 0) && cycle - start_cycle < PHASE_CYCLES) begin
      @(negedge clk);
    end
    if (jobs[1].next_start < strip_count(1) || started.size() != 0) begin
      fail("strips of a granted channel waited for a channel without grants");
    end
    if (jobs[6].next_start == strip_count(6)) fail("the channel without grants ran out of none");
    channel_open[3] = 1'b1;
    wait_idle();

    // Stop in mid-strip: the strip is closed with zeros and the error flag,
    // and the next context's strips follow
    errors_before = error_strips;
    set_job(2, 520, 16 * 4, 16, 2, 0);
    set_job(7, 200, 8 * 6, 8, 0, 0);
    start_cycle = cycle;
    while (!(jobs[2].next_start == 2 && source.size() > 200) && cycle - start_cycle < PHASE_CYCLES) begin
      @(negedge clk);
    end
    stop_context(2, $urandom_range(100));
    reset_context(2);
    wait_idle();
    if (error_strips == errors_before) fail("no strip closed with the error flag");

    // A strip started for a context that is already stopped, and a stop after
    // the strip's last beat was issued, which completes SEG_STOPPED
    set_job(3, 136, 16 * 2, 16, 1, 0);
    stop[3] = 1'b1;
    allow_stopped = 1'b1;
    start_cycle = cycle;
    while (jobs[3].next_start == 0 && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
    jobs[3].active = 1'b0;
    allow_stopped  = 1'b0;
    reset_context(3);
    wait_idle();
    set_job(4, 64, 16, 16, 1, 0);
    start_cycle = cycle;
    while (jobs[4].next_start == 0 && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
    pixel_percent = 0;
    repeat (30) @(negedge clk);
    stop_context(4, source.size());
    pixel_percent = 85;
    reset_context(4);
    wait_idle();

    // TREADY watchdog: one event a stall, none when it is off
    watchdog = 32'd50;
    events_before = watchdog_events;
    set_job(5, 256, 16, 16, 0, 0);
    start_cycle = cycle;
    while (!tvalid && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
    stall_hold = 120;
    while (stall_hold > 0) @(negedge clk);
    wait_idle();
    if (watchdog_events != events_before + 1) begin
      fail($sformatf("%0d watchdog events for one stall", watchdog_events - events_before));
    end
    watchdog = '0;
    set_job(5, 256, 16, 16, 0, 0);
    while (!tvalid) @(negedge clk);
    stall_hold = 120;
    while (stall_hold > 0) @(negedge clk);
    wait_idle();
    if (watchdog_events != events_before + 1) fail("watchdog event with the watchdog off");

    // Reset in mid-strip, then a grant in the first cycle after it
    set_job(0, 1000, 16 * 3, 16, 0, 0);
    set_job(1, 130, 8 * 3, 8, 1, 1);
    repeat (1500) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_state();
    pixel_valid = 1'b0;
    set_job(0, 1000, 16 * 3, 16, 0, 0);
    set_job(1, 130, 8 * 3, 8, 1, 1);
    release_reset = 1'b1;
    while (!rst_n) @(negedge clk);
    wait_idle();

    // Grant counters saturate at 15
    start_now = 1'b0;
    grant_percent = 100;
    repeat (200) @(negedge clk);
    foreach (grants[ch])
    if (grants[ch] != MAX_GRANTS) fail($sformatf("channel %0d holds %0d grants", ch, grants[ch]));
    start_now = 1'b1;
    set_job(2, 64, 16 * 3, 16, 2, 0);
    wait_idle();

    $display("%0d strips out, %0d with the error flag, %0d beats, %0d steps checked, %0d restarts",
             strips_out, error_strips, beats_out, steps_checked, steps_restarted);
    if (stopped_completions == 0) fail("no strip completed SEG_STOPPED");
    if (errors == 0) begin
      $display("TEST PASSED: %s", NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
