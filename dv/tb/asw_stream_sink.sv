// Display-side model of the strip stream with grant accounting and expected lines
//
// A grant says that one whole strip fits in the channel's input FIFO, and every accepted header
// uses one. By default the room comes back when the strip's last beat has arrived. In scanout mode
// a channel counts its FIFO in pixels, drains it at a fixed rate and grants a strip only when the
// strip fits beside what is queued and what is granted. Each channel can compare its strips with
// an expectation file written by the case generator (format in the test plan).
module asw_stream_sink #(
    parameter int CHANNELS = 4,
    parameter int MAX_MESSAGES = 200,
    parameter string NAME = "stream_sink"
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_tvalid,
    output logic         o_tready,
    input  logic [127:0] i_tdata,
    input  logic         i_tuser,
    input  logic         i_tlast,
    input  logic [  1:0] i_tdest,
    output logic         o_grant_valid,
    input  logic         i_grant_ready,
    output logic [  1:0] o_grant_channel,
    input  logic         i_hdr_valid,
    output logic         o_hdr_ready,
    input  logic [  1:0] i_hdr_channel,
    input  logic [ 15:0] i_hdr_strip,
    input  logic [  4:0] i_hdr_lines,
    input  logic [ 11:0] i_hdr_width,
    input  logic         i_hdr_error
);

  localparam int SEGMENT_PIXELS = 64;
  localparam int MAX_WIDTH = 2160;

  typedef struct packed {
    logic [15:0] strip;
    logic [4:0]  lines;
    logic [11:0] width;
    logic        error;
  } header_t;

  typedef enum int {
    JOB_EXACT,
    JOB_CUT,
    JOB_RESET
  } job_mode_e;

  int error_count = 0;
  int strips_done = 0;
  int lines_done = 0;
  longint unsigned beats = 0;
  longint unsigned cycle = 0;

  // Knobs
  int unsigned rng_state = 32'h8765_4321;
  int backpressure = 0;
  int max_grants = 1;
  logic [CHANNELS-1:0] channel_enable = '1;
  longint unsigned stall_until = 0;
  int log_fd = 0;
  string case_dir = ".";
  bit expect_errors = 1'b0;

  // Per channel state: grants not yet used by a header, and strips granted but not yet received
  int grants[CHANNELS];
  int room_used[CHANNELS];
  header_t pending[CHANNELS][$];
  int beat_in_line[CHANNELS];
  int line_in_strip[CHANNELS];
  logic [31:0] line_pixels[CHANNELS][$];
  int grant_channel = 0;
  bit running = 1'b0;
  int channel_strips[CHANNELS] = '{default: 0};
  int channel_errors[CHANNELS] = '{default: 0};

  // Scanout mode, in pixels. The settings and the files below are set up by other processes at
  // time zero, so they start from declaration values and no initial block may clear them.
  bit scanout[CHANNELS] = '{default: 1'b0};
  longint fifo_capacity[CHANNELS];
  longint fifo_level[CHANNELS];
  longint fifo_reserved[CHANNELS];
  int drain_per_kilocycle[CHANNELS];
  int drain_credit[CHANNELS];
  int grant_pixels[CHANNELS];

  // Expectation files, read as the strips arrive
  int expect_fd[CHANNELS] = '{default: 0};
  bit expect_requested[CHANNELS] = '{default: 1'b0};
  int strips_matched[CHANNELS] = '{default: 0};
  job_mode_e job_mode[CHANNELS];
  int job_strips_left[CHANNELS];
  bit job_open[CHANNELS] = '{default: 1'b0};
  bit job_ended[CHANNELS];
  int job_next_strip[CHANNELS];
  bit strip_checked[CHANNELS] = '{default: 1'b0};
  int strip_skips[CHANNELS][$];
  int strip_mismatches[CHANNELS];
  int strip_partials[CHANNELS];

  task automatic set_seed(input int unsigned seed);
    rng_state = (seed == 0) ? 32'h8765_4321 : seed;
  endtask

  task automatic set_backpressure(input int percent);
    backpressure = percent;
  endtask

  // Errors that a self-test provokes are counted and printed without $error
  task automatic set_expect_errors(input bit on);
    expect_errors = on;
  endtask

  task automatic set_dir(input string path);
    case_dir = path;
  endtask

  // Channels that get grants, and the strips that each channel's FIFO holds
  task automatic set_grants(input logic [CHANNELS-1:0] enable, input int per_channel);
    channel_enable = enable;
    max_grants = per_channel;
  endtask

  // Hold TREADY low for a number of cycles from now, to provoke the stream watchdog; 0 ends a stall
  task automatic stall(input int cycles);
    stall_until = cycle + longint'(cycles);
  endtask

  task automatic open_log(input string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) report({"cannot open ", path});
  endtask

  task automatic close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endtask

  function automatic void report(input string message);
    error_count++;
    if (expect_errors) $display("%s: cycle %0d: %s (expected)", NAME, cycle, message);
    else if (error_count <= MAX_MESSAGES) $error("%s: cycle %0d: %s", NAME, cycle, message);
    if (error_count == MAX_MESSAGES) $display("%s: further errors are counted but not shown", NAME);
  endfunction

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit drop_ready();
    if (backpressure <= 0) return 1'b0;
    return (next_random() % 100) < backpressure;
  endfunction

  // Strips still expected, for the end-of-test check
  function automatic int open_strips();
    int count = 0;
    for (int c = 0; c < CHANNELS; c++) count += pending[c].size();
    return count;
  endfunction

  function automatic int beats_per_line(input logic [11:0] width);
    return (int'(width) + 3) / 4;
  endfunction

  // Configuration lines and program commands

  function automatic int count_fields(input string line);
    int count = 0;
    bit in_field = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t") begin
        in_field = 1'b0;
      end else if (!in_field) begin
        in_field = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit channel_ok(input int ch);
    return ch >= 0 && ch < CHANNELS;
  endfunction

  task automatic apply_config(input string line, output bit known);
    string key;
    int values[4];
    int fields;
    known = 1'b1;
    fields = count_fields(line);
    void'($sscanf(line, "%s %d %d %d %d", key, values[0], values[1], values[2], values[3]));
    case (key)
      "stream_grants": begin
        if (fields != 3) known = 1'b0;
        else set_grants(CHANNELS'(values[0]), values[1]);
      end
      "stream_backpressure": begin
        if (fields != 2) known = 1'b0;
        else set_backpressure(values[0]);
      end
      "stream_scanout": begin
        if (fields != 5 || !channel_ok(values[0])) known = 1'b0;
        else set_scanout(values[0], values[1], values[2], values[3]);
      end
      "stream_expect": begin
        if (fields != 2 || !channel_ok(values[0])) known = 1'b0;
        else open_expect(values[0]);
      end
      default: known = 1'b0;
    endcase
  endtask

  // Scanout mode of one channel: FIFO size, drain rate and the pixels of one granted strip
  task automatic set_scanout(input int ch, input int capacity, input int per_kilocycle,
                             input int strip_pixels);
    scanout[ch] = 1'b1;
    fifo_capacity[ch] = longint'(capacity);
    drain_per_kilocycle[ch] = per_kilocycle;
    grant_pixels[ch] = strip_pixels;
    if (strip_pixels > capacity) report($sformatf("channel %0d: a strip does not fit the FIFO", ch));
  endtask

  task automatic open_expect(input int ch);
    string path = $sformatf("%s/stream_%0d.txt", case_dir, ch);
    if (expect_fd[ch] != 0) $fclose(expect_fd[ch]);
    expect_fd[ch] = $fopen(path, "r");
    if (expect_fd[ch] == 0) report({"cannot open ", path});
    job_open[ch] = 1'b0;
    expect_requested[ch] = 1'b1;
    strips_matched[ch] = 0;
  endtask

  // Expectation file reader

  function automatic bit read_word(input int ch, output string word);
    return $fscanf(expect_fd[ch], "%s", word) == 1;
  endfunction

  function automatic int read_number(input int ch, input string what);
    int value;
    if ($fscanf(expect_fd[ch], "%d", value) != 1) begin
      report($sformatf("stream_%0d.txt: %s missing", ch, what));
      return -1;
    end
    return value;
  endfunction

  // Opens the next job of the file; returns 0 at the end of the file
  function automatic bit next_job(input int ch);
    string word;
    job_open[ch] = 1'b0;
    if (expect_fd[ch] == 0) return 1'b0;
    if (!read_word(ch, word)) return 1'b0;
    if (word != "job" || !read_word(ch, word)) begin
      report($sformatf("stream_%0d.txt: unparsed job line at '%s'", ch, word));
      $fclose(expect_fd[ch]);
      expect_fd[ch] = 0;
      return 1'b0;
    end
    case (word)
      "exact": job_mode[ch] = JOB_EXACT;
      "cut": job_mode[ch] = JOB_CUT;
      "reset": job_mode[ch] = JOB_RESET;
      default: report($sformatf("stream_%0d.txt: unknown job mode %s", ch, word));
    endcase
    job_strips_left[ch] = read_number(ch, "strip count");
    job_next_strip[ch] = -1;
    job_ended[ch] = 1'b0;
    job_open[ch] = 1'b1;
    return 1'b1;
  endfunction

  // Reads one strip's header line and skip list; the pixels follow
  function automatic void read_strip_header(input int ch, output int index, output int lines,
                                            output int width);
    string word;
    int skips;
    int line;
    int segment;
    index = -1;
    lines = 0;
    width = 0;
    if (!read_word(ch, word) || word != "strip") begin
      report($sformatf("stream_%0d.txt: strip line missing", ch));
      return;
    end
    index = read_number(ch, "strip index");
    lines = read_number(ch, "lines");
    width = read_number(ch, "width");
    skips = read_number(ch, "skip count");
    strip_skips[ch].delete();
    for (int i = 0; i < skips; i++) begin
      line = read_number(ch, "skipped line");
      segment = read_number(ch, "skipped segment");
      strip_skips[ch].push_back(line * 64 + segment);
    end
    job_strips_left[ch]--;
  endfunction

  function automatic void skip_pixels(input int ch, input int count);
    logic [31:0] word;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(expect_fd[ch], "%h", word) != 1) begin
        report($sformatf("stream_%0d.txt: pixels missing", ch));
        return;
      end
    end
  endfunction

  // Drops the rest of the open job
  function automatic void skip_job(input int ch);
    int index;
    int lines;
    int width;
    while (job_open[ch] && job_strips_left[ch] > 0) begin
      read_strip_header(ch, index, lines, width);
      skip_pixels(ch, lines * width);
    end
    job_open[ch] = 1'b0;
  endfunction

  // Matches a strip whose first beat has arrived with the file
  function automatic void begin_strip(input int ch, input header_t header);
    int index;
    int lines;
    int width;
    strip_checked[ch] = 1'b0;
    strip_mismatches[ch] = 0;
    strip_partials[ch] = 0;
    if (expect_fd[ch] == 0 && !job_open[ch]) return;
    forever begin
      if (!job_open[ch] && !next_job(ch)) begin
        report($sformatf("channel %0d: strip %0d was not expected", ch, header.strip));
        return;
      end
      if (job_strips_left[ch] <= 0) begin
        job_open[ch] = 1'b0;
        continue;
      end
      if (job_mode[ch] == JOB_EXACT) break;

      // A cut job ends where a strip of another index comes, or a strip without the error flag
      // after one with it. Strips that had started before the stop are closed as well, so more
      // than one strip can carry the flag.
      if ((job_next_strip[ch] < 0 || int'(header.strip) == job_next_strip[ch]) &&
          (!job_ended[ch] || header.error)) begin
        break;
      end
      skip_job(ch);
    end
    read_strip_header(ch, index, lines, width);
    strip_checked[ch] = 1'b1;
    strips_matched[ch]++;
    job_next_strip[ch] = index + 1;
    if (int'(header.strip) != index || int'(header.lines) != lines ||
        int'(header.width) != width) begin
      report($sformatf(
             "channel %0d: header strip %0d lines %0d width %0d, expected strip %0d lines %0d width %0d",
             ch,
             header.strip,
             header.lines,
             header.width,
             index,
             lines,
             width
             ));
    end
    if (header.error && job_mode[ch] != JOB_CUT) begin
      report($sformatf("channel %0d: strip %0d has the error flag", ch, header.strip));
    end
    if (header.error) job_ended[ch] = 1'b1;
  endfunction

  function automatic bit skipped(input int ch, input int line, input int segment);
    foreach (strip_skips[ch][i]) if (strip_skips[ch][i] == line * 64 + segment) return 1'b1;
    return 1'b0;
  endfunction

  // An exact strip matches pixel for pixel. In an error strip every row segment is either the
  // model's or all zero, because the unwritten segments of a stopped strip are filled. One segment
  // of the strip may also be the model's up to a beat and zero after it, because the stop can
  // cut the segment that is being written.
  function automatic void check_line(input int ch, input header_t header);
    logic [31:0] expected[$];
    logic [31:0] word;
    int width = int'(header.width);
    int segments = (width + SEGMENT_PIXELS - 1) / SEGMENT_PIXELS;
    int first;
    int last;
    bit model_match;
    bit zero;
    int cut;
    if (!strip_checked[ch]) return;
    for (int i = 0; i < width; i++) begin
      if ($fscanf(expect_fd[ch], "%h", word) != 1) begin
        report($sformatf("stream_%0d.txt: pixels missing", ch));
        strip_checked[ch] = 1'b0;
        return;
      end
      expected.push_back(word);
    end
    for (int s = 0; s < segments; s++) begin
      if (skipped(ch, line_in_strip[ch], s)) continue;
      first = s * SEGMENT_PIXELS;
      last  = (first + SEGMENT_PIXELS < width) ? first + SEGMENT_PIXELS : width;
      model_match = 1'b1;
      zero = 1'b1;
      for (int x = first; x < last; x++) begin
        if (line_pixels[ch][x] != expected[x]) model_match = 1'b0;
        if (line_pixels[ch][x] != 32'h0) zero = 1'b0;
      end
      if (model_match || (header.error && zero)) continue;
      if (header.error && strip_partials[ch] == 0) begin
        cut = first;
        while (cut < last && line_pixels[ch][cut] == expected[cut]) cut++;
        zero = cut % 4 == 0;
        for (int x = cut; x < last; x++) if (line_pixels[ch][x] != 32'h0) zero = 1'b0;
        if (zero) begin
          strip_partials[ch]++;
          continue;
        end
      end
      strip_mismatches[ch]++;
      for (int x = first; x < last; x++) begin
        if (line_pixels[ch][x] != expected[x]) begin
          report($sformatf(
                 "channel %0d strip %0d line %0d pixel %0d: %h, expected %h%s",
                 ch,
                 header.strip,
                 line_in_strip[ch],
                 x,
                 line_pixels[ch][x],
                 expected[x],
                 header.error ? " or a zero segment" : ""
                 ));
          break;
        end
      end
    end
  endfunction

  // Jobs that the case expects a block reset to cut are dropped when the reset comes
  function automatic void reset_expectations();
    for (int c = 0; c < CHANNELS; c++) begin
      if (expect_fd[c] == 0 && !job_open[c]) continue;
      if (job_open[c] && job_mode[c] == JOB_RESET) skip_job(c);
      while (!job_open[c] && next_job(c)) begin
        if (job_mode[c] != JOB_RESET) break;
        skip_job(c);
      end
    end
  endfunction

  // Strips that the files still expect at the end of the case
  function automatic void final_check();
    int index;
    int lines;
    int width;
    for (int c = 0; c < CHANNELS; c++) begin
      if (expect_requested[c] && strips_matched[c] == 0) begin
        report($sformatf("channel %0d: no strip was compared with stream_%0d.txt", c, c));
      end
      forever begin
        if (!job_open[c] && !next_job(c)) break;
        if (job_mode[c] != JOB_EXACT) begin
          skip_job(c);
          continue;
        end
        if (job_strips_left[c] > 0) begin
          read_strip_header(c, index, lines, width);
          report($sformatf("channel %0d: strip %0d (%0d lines of %0d) never arrived", c, index,
                           lines, width));
          skip_pixels(c, lines * width);
        end else begin
          job_open[c] = 1'b0;
        end
      end
      if (expect_fd[c] != 0) $fclose(expect_fd[c]);
      expect_fd[c] = 0;
    end
  endfunction

  // Beats

  task automatic take_beat();
    int ch = int'(i_tdest);
    header_t header;
    int last_beat;
    int pixels;
    if (ch >= CHANNELS || pending[ch].size() == 0) begin
      report($sformatf("beat on channel %0d without an accepted header", ch));
      return;
    end
    header = pending[ch][0];
    last_beat = beats_per_line(header.width) - 1;
    if (line_in_strip[ch] == 0 && beat_in_line[ch] == 0) begin_strip(ch, header);
    if (i_tuser != (line_in_strip[ch] == 0 && beat_in_line[ch] == 0)) begin
      report($sformatf(
             "channel %0d strip %0d line %0d beat %0d: TUSER %0d",
             ch,
             header.strip,
             line_in_strip[ch],
             beat_in_line[ch],
             i_tuser
             ));
    end
    if (i_tlast != (beat_in_line[ch] == last_beat)) begin
      report($sformatf(
             "channel %0d strip %0d line %0d beat %0d: TLAST %0d",
             ch,
             header.strip,
             line_in_strip[ch],
             beat_in_line[ch],
             i_tlast
             ));
    end
    pixels = 0;
    for (int p = 0; p < 4; p++) begin
      if (beat_in_line[ch] * 4 + p < int'(header.width)) begin
        line_pixels[ch].push_back(i_tdata[p*32+:32]);
        pixels++;
      end else if (i_tdata[p*32+:32] != 32'h0) begin
        report($sformatf(
               "channel %0d strip %0d line %0d: pixel %0d past the width is %h",
               ch,
               header.strip,
               line_in_strip[ch],
               beat_in_line[ch] * 4 + p,
               i_tdata[p*32+:32]
               ));
      end
    end
    if (scanout[ch]) begin
      fifo_reserved[ch] -= longint'(pixels);
      fifo_level[ch] += longint'(pixels);
    end
    beats++;
    if (beat_in_line[ch] < last_beat) begin
      beat_in_line[ch]++;
      return;
    end

    // Line complete
    check_line(ch, header);
    if (log_fd != 0) begin
      $fwrite(log_fd, "%0d %0d %0d %0d", ch, header.strip, line_in_strip[ch], header.error);
      for (int i = 0; i < line_pixels[ch].size(); i++) $fwrite(log_fd, " %h", line_pixels[ch][i]);
      $fwrite(log_fd, "\n");
    end
    line_pixels[ch].delete();
    lines_done++;
    beat_in_line[ch] = 0;
    if (line_in_strip[ch] + 1 < int'(header.lines)) begin
      line_in_strip[ch]++;
      return;
    end
    line_in_strip[ch] = 0;
    void'(pending[ch].pop_front());
    if (!scanout[ch]) room_used[ch]--;
    strips_done++;
    channel_strips[ch]++;
    if (header.error) channel_errors[ch]++;
    if (strip_checked[ch] && strip_mismatches[ch] != 0) begin
      $display("%s: channel %0d strip %0d: %0d row segments differ", NAME, ch, header.strip,
               strip_mismatches[ch]);
    end
  endtask

  // Scanout drains the FIFO at its rate from the first pixel on
  task automatic drain();
    for (int c = 0; c < CHANNELS; c++) begin
      if (!scanout[c]) continue;
      drain_credit[c] += drain_per_kilocycle[c];
      while (drain_credit[c] >= 1000 && fifo_level[c] > 0) begin
        fifo_level[c]--;
        drain_credit[c] -= 1000;
      end
      if (fifo_level[c] == 0 && drain_credit[c] > 1000) drain_credit[c] = 1000;
    end
  endtask

  function automatic bit has_room(input int ch);
    if (!channel_enable[ch]) return 1'b0;
    if (scanout[ch]) begin
      return fifo_level[ch] + fifo_reserved[ch] + longint'(grant_pixels[ch]) <= fifo_capacity[ch];
    end
    return room_used[ch] < max_grants;
  endfunction

  task automatic reset_state();
    for (int c = 0; c < CHANNELS; c++) begin
      grants[c] = 0;
      room_used[c] = 0;
      pending[c].delete();
      beat_in_line[c]  = 0;
      line_in_strip[c] = 0;
      line_pixels[c].delete();
      fifo_level[c] = 0;
      fifo_reserved[c] = 0;
      drain_credit[c] = 0;
    end
    o_tready <= 1'b0;
    o_grant_valid <= 1'b0;
    o_hdr_ready <= 1'b0;
  endtask

  task automatic choose_grant();
    int ch;
    for (int i = 1; i <= CHANNELS; i++) begin
      ch = (grant_channel + i) % CHANNELS;
      if (has_room(ch)) begin
        grant_channel = ch;
        o_grant_valid   <= 1'b1;
        o_grant_channel <= 2'(ch);
        return;
      end
    end
    o_grant_valid <= 1'b0;
  endtask

  initial begin
    o_grant_channel <= '0;
    reset_state();
    forever begin
      @(posedge i_clk);
      cycle++;
      if (!i_rst_n) begin
        if (running) begin
          $display("%s: cycle %0d: reset drops %0d open strips", NAME, cycle, open_strips());
          reset_expectations();
        end
        running = 1'b0;
        reset_state();
        continue;
      end
      running = 1'b1;

      // Handshakes of the cycle that just ended
      if (o_grant_valid && i_grant_ready) begin
        grants[o_grant_channel]++;
        if (scanout[o_grant_channel]) fifo_reserved[o_grant_channel] += grant_pixels[o_grant_channel];
        else room_used[o_grant_channel]++;
      end
      if (i_hdr_valid && o_hdr_ready) begin
        if (int'(i_hdr_channel) >= CHANNELS || grants[i_hdr_channel] == 0) begin
          report($sformatf(
                 "header for channel %0d strip %0d without a grant", i_hdr_channel, i_hdr_strip));
        end else begin
          grants[i_hdr_channel]--;
          pending[i_hdr_channel].push_back({i_hdr_strip, i_hdr_lines, i_hdr_width, i_hdr_error});
        end
        if (i_hdr_lines == 5'd0 || i_hdr_lines > 5'd16) begin
          report($sformatf("header strip %0d with %0d lines", i_hdr_strip, i_hdr_lines));
        end
        if (i_hdr_width == 12'd0 || int'(i_hdr_width) > MAX_WIDTH) begin
          report($sformatf("header strip %0d with width %0d", i_hdr_strip, i_hdr_width));
        end
      end
      if (i_tvalid && o_tready) take_beat();
      drain();

      // Outputs for the next cycle
      if (!(o_grant_valid && !i_grant_ready)) choose_grant();
      o_hdr_ready <= 1'b1;
      o_tready <= cycle >= stall_until && !drop_ready();
    end
  end

endmodule
