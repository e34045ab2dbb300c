// Unit test of asw_out_strip with a write-port responder and a byte-level expectation
module tb_asw_out_strip;

  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;

  // The model and the stimulus are updated in order inside edge-triggered blocks.
  // Context numbers are ints, and an array of eight uses only their low bits.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int SEED = 21;
  localparam int WATCHDOG_CYCLES = 500000;
  localparam int PHASE_CYCLES = 100000;
  localparam int STOP_AFTER_ERROR_CYCLES = 1000;
  // The engine marks a response of a stopped context as discarded once the
  // stop has been seen, which we take as three cycles after it rises
  localparam int DISCARD_AFTER_STOP_CYCLES = 3;
  // o_ctx_pending may stay high for at most two cycles after the last cycle in
  // which the model knew of something held, so it is low from the third cycle
  // after a context's last write completion, write beat or strip completion
  localparam int PENDING_TAIL_CYCLES = 2;
  // Segments of a stopped context that were closed but never requested leave
  // without a port event. The writer drops one segment a pick, and a stopped
  // context gets a pick at least every NUM_CTX cycles.
  localparam int STOP_DROP_CYCLES = 8 * NUM_CTX + 8;
  localparam string NAME = "asw_out_strip";
  // Runs of the stop in the first cycle of a give-up, over which the give-up
  // rises from 0 to 4 cycles after a segment of its strip has closed
  localparam int STOP_AT_GIVE_UP_RUNS = 20;

  typedef struct {
    int          ctx;
    int          epoch;
    logic [39:0] addr;
    int          len;
    int          tag;
    int          beats_seen;
    int          strip;
    bit          beats_done;
    int          due;
    cpl_status_e status;
  } burst_t;

  // A strip as the writer has seen it so far
  typedef struct {
    int epoch;
    int strip;
    bit closed;
    bit dropped;
    int kept;
  } strip_seen_t;

  logic                        clk;
  logic                        rst_n;
  logic                        pixel_valid;
  logic                        pixel_ready;
  pixel_beat_t                 pixel;
  warp_job_t     [NUM_CTX-1:0] warp_job;
  logic          [NUM_CTX-1:0] stop;
  logic          [NUM_CTX-1:0] deadline_class;
  logic          [NUM_CTX-1:0] wr_eligible;
  logic                        req_valid;
  logic                        req_ready;
  mem_req_t                    req;
  logic                        beat_valid;
  logic                        beat_ready;
  wr_beat_t                    beat;
  logic                        cpl_valid;
  wr_cpl_t                     cpl;
  logic                        complete_valid;
  seg_complete_t               complete;
  logic          [NUM_CTX-1:0] ctx_pending;
  logic          [NUM_CTX-1:0] ctx_stalled;
  logic                        give_up_valid;
  ctx_t                        give_up_ctx;
  seg_index_t                  give_up_strip;
  logic                        restart_valid;
  seg_index_t                  restart_point;
  logic          [NUM_CTX-1:0] discard_ready;
  logic          [NUM_CTX-1:0] input_held_flags;

  always #5 clk = ~clk;

  asw_out_strip u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_pixel_valid    (pixel_valid),
      .o_pixel_ready    (pixel_ready),
      .i_pixel          (pixel),
      .i_warp_job       (warp_job),
      .i_stop           (stop),
      .i_deadline_class (deadline_class),
      .i_wr_eligible    (wr_eligible),
      .o_wr_req_valid   (req_valid),
      .i_wr_req_ready   (req_ready),
      .o_wr_req         (req),
      .o_wr_beat_valid  (beat_valid),
      .i_wr_beat_ready  (beat_ready),
      .o_wr_beat        (beat),
      .i_wr_cpl_valid   (cpl_valid),
      .i_wr_cpl         (cpl),
      .o_complete_valid (complete_valid),
      .o_complete       (complete),
      .o_ctx_pending    (ctx_pending),
      .o_ctx_stalled    (ctx_stalled),
      .i_give_up_valid  (give_up_valid),
      .i_give_up_ctx    (give_up_ctx),
      .i_give_up_strip  (give_up_strip),
      .o_restart_valid  (restart_valid),
      .o_restart_point  (restart_point),
      .o_discard_ready  (discard_ready),
      .o_input_held     (input_held_flags),
      .i_suspended      ('0),
      .i_suspended_strip('0),
      .i_run_start_valid(1'b0),
      .i_run_start_ctx  ('0),
      .o_redo_valid     (),
      .o_redo_busy      (),
      .o_redo_strip     (),
      .o_redo_point     ()
  );

  // Jobs
  int                        width                [NUM_CTX];
  int                        height               [NUM_CTX];
  int                        rows                 [NUM_CTX];
  longint                    pitch                [NUM_CTX];
  int                        epoch                [NUM_CTX];
  bit                        in_use               [NUM_CTX];
  int                        stop_cycle           [NUM_CTX];
  int                        error_cycle          [NUM_CTX];
  int                        next_strip           [NUM_CTX];
  int                        outstanding          [NUM_CTX];
  int                        stop_pending         [NUM_CTX];
  int                        requests_seen        [NUM_CTX];
  bit                        hold_ineligible      [NUM_CTX];
  int                        trickle_period       [NUM_CTX];

  // Traffic and expectations
  pixel_beat_t               source               [      $];
  // Beats taken at the port and not yet at the segment fill behind the
  // input buffer, where the writer decides whether to keep or drop them
  pixel_beat_t               input_beats          [      $];
  burst_t                    beat_bursts          [      $];
  burst_t                    pending              [      $];
  strip_seen_t               strips               [NUM_CTX] [$];
  int                        requested            [longint];
  int                        acknowledged         [longint];
  bit                        failed               [longint];
  int                        writes               [longint];
  int                        errors;
  int                        cycle;
  int                        pixel_percent;
  int                        req_percent;
  int                        beat_percent;
  int                        eligible_percent;
  int                        latency_min;
  int                        latency_max;
  int                        max_outstanding;
  int                        beats_accepted;
  int                        discards_sent;
  int                        errors_sent;
  int                        beats_dropped;
  int                        beats_cut;
  int                        request_hold;
  int                        discard_delay;
  int                        status_count         [      4];
  int                        room_stalls;
  bit                        last_request_valid;
  bit                        last_request_taken;
  logic        [NUM_CTX-1:0] eligible_before;
  int                        error_burst_countdown[NUM_CTX];
  bit                        pixel_accepted;

  // What the writer holds of each context, as seen at its ports and the fill
  bit                        open_segment         [NUM_CTX];
  int                        open_strip           [NUM_CTX];
  int                        segments_waiting     [NUM_CTX];
  int                        last_busy            [NUM_CTX];
  int                        pending_tail_worst;
  int                        pending_high_cycles;

  // Give-up as the writer sees it
  int                        restart_expected;
  bit                        give_up_cut;
  int                        beats_given_up;
  int                        segments_cut;
  int                        give_ups_done;

  function automatic logic [39:0] base_of(int c, int e);
    return 40'h80_0000_0000 | (40'(c) << 28) | (40'(e) << 22);
  endfunction

  function automatic logic [31:0] pixel_value(int c, int e, int x, int y);
    logic [31:0] key;
    key = 32'(c) * 32'd7919 + 32'(e) * 32'd104729 + 32'(y) * 32'd4099 + 32'(x);
    return key * 32'h9E37_79B1;
  endfunction

  function automatic longint strip_key(int c, int e, int s);
    return (longint'(c) << 40) | (longint'(e) << 20) | longint'(s);
  endfunction

  function automatic int strip_count(int c);
    return (height[c] + rows[c] - 1) / rows[c];
  endfunction

  function automatic int strip_rows(int c, int s);
    return (height[c] - s * rows[c] < rows[c]) ? height[c] - s * rows[c] : rows[c];
  endfunction

  function automatic int column_blocks(int c);
    return (width[c] + SEGMENT_PIXELS - 1) / SEGMENT_PIXELS;
  endfunction

  function automatic int strip_segments(int c, int s);
    return strip_rows(c, s) * column_blocks(c);
  endfunction

  function automatic int count_of(longint key, bit is_requested);
    if (is_requested) return requested.exists(key) ? requested[key] : 0;
    return acknowledged.exists(key) ? acknowledged[key] : 0;
  endfunction

  // Strips whose last beat the writer has taken and not yet completed
  function automatic int completions_owed();
    int owed;
    owed = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int i = 0; i < strips[c].size(); i++) owed += strips[c][i].closed ? 1 : 0;
    end
    return owed;
  endfunction

  function automatic bit bursts_held(int c);
    foreach (pending[i]) if (pending[i].ctx == c) return 1'b1;
    foreach (beat_bursts[i]) if (beat_bursts[i].ctx == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit input_held(int c);
    foreach (input_beats[i]) if (int'(input_beats[i].ctx) == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit strip_owed(int c);
    for (int i = 0; i < strips[c].size(); i++) if (strips[c][i].closed) return 1'b1;
    return 1'b0;
  endfunction

  // Something of the context is in the writer for certain. Segments of a
  // stopped context that wait for a request may have been dropped unseen.
  function automatic bit context_held(int c);
    return input_held(c) || open_segment[c] || (segments_waiting[c] > 0 && !stop[c]) ||
        (req_valid && int'(req.ctx) == c) || bursts_held(c) || strip_owed(c);
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic drive_job(int c);
    warp_job[c] = '0;
    warp_job[c].width = COORD_W'(width[c]);
    warp_job[c].height = COORD_W'(height[c]);
    warp_job[c].strip_rows = 7'(rows[c]);
    warp_job[c].out_base = base_of(c, epoch[c]);
    warp_job[c].out_pitch = 32'(pitch[c]);
    warp_job[c].src_base = 40'(32'($urandom)) << 8;
  endtask

  task automatic set_job(int c, int job_width, int job_height, int job_rows);
    width[c] = job_width;
    height[c] = job_height;
    rows[c] = job_rows;
    pitch[c] = ((job_width * 4 + 255) / 256 + longint'($urandom_range(1))) * 256;
    in_use[c] = 1'b1;
    next_strip[c] = 0;
    drive_job(c);
  endtask

  // One row segment of a strip, as the warp walks it
  task automatic add_segment(int c, int s, int t);
    int row_count;
    int y;
    int x0;
    int segment_width;
    int beats;
    pixel_beat_t value;
    row_count = strip_rows(c, s);
    y = s * rows[c] + t % row_count;
    x0 = (t / row_count) * SEGMENT_PIXELS;
    segment_width = (width[c] - x0 < SEGMENT_PIXELS) ? width[c] - x0 : SEGMENT_PIXELS;
    beats = (segment_width + LANES - 1) / LANES;
    for (int b = 0; b < beats; b++) begin
      value = '0;
      value.ctx = CTX_W'(c);
      value.strip = SEG_INDEX_W'(s);
      value.x = COORD_W'(x0 + b * LANES);
      value.y = COORD_W'(y);
      for (int lane = 0; lane < LANES; lane++) begin
        value.lane_valid[lane] = (x0 + b * LANES + lane < width[c]);
        value.pixels[lane] = value.lane_valid[lane] ?
            pixel_value(c, epoch[c], x0 + b * LANES + lane, y) : $urandom;
      end
      value.segment_last = (b == beats - 1);
      value.strip_last   = value.segment_last && (t == strip_segments(c, s) - 1);
      source.push_back(value);
    end
  endtask

  // Whole jobs of several contexts, switched at random row-segment boundaries
  task automatic add_jobs(int contexts[$]);
    int strip_of[NUM_CTX];
    int segment_of[NUM_CTX];
    int live[$];
    int pick;
    int c;
    int run;
    foreach (contexts[i]) begin
      strip_of[contexts[i]]   = 0;
      segment_of[contexts[i]] = 0;
    end
    live = contexts;
    while (live.size() != 0) begin
      pick = $urandom_range(live.size() - 1);
      c = live[pick];
      run = $urandom_range(1, strip_segments(c, strip_of[c]) - segment_of[c]);
      if ($urandom_range(3) == 0) run = strip_segments(c, strip_of[c]) - segment_of[c];
      repeat (run) begin
        add_segment(c, strip_of[c], segment_of[c]);
        segment_of[c]++;
      end
      if (segment_of[c] == strip_segments(c, strip_of[c])) begin
        segment_of[c] = 0;
        strip_of[c]++;
        if (strip_of[c] == strip_count(c)) live.delete(pick);
      end
    end
  endtask

  // Stop as the warp sees it: the first `issued` beats of the source are in
  // its pipeline and still arrive, and the context's later beats are never
  // issued. A presented beat counts as issued.
  task automatic stop_context(int c, int issued);
    if (pixel_valid && issued < 1) issued = 1;
    for (int i = source.size() - 1; i >= issued; i--) begin
      if (int'(source[i].ctx) == c) begin
        source.delete(i);
        beats_cut++;
      end
    end
    stop[c] = 1'b1;
  endtask

  // Index of the first strip end of a context in the source, or -1
  function automatic int strip_end_in_source(int c);
    foreach (source[i]) begin
      if (int'(source[i].ctx) == c && source[i].strip_last) return i;
    end
    return -1;
  endfunction

  // Beat of a burst: address, strobes and every byte against the source image
  task automatic check_beat(inout burst_t burst, input wr_beat_t value);
    logic [39:0] beat_addr;
    longint offset;
    int c;
    int x;
    int y;
    int x0;
    int segment_width;
    logic [3:0] pixel_strobe;
    bit expect_written;
    c = burst.ctx;
    beat_addr = burst.addr + 40'(burst.beats_seen * BEAT_BYTES);
    offset = longint'(beat_addr) - longint'(base_of(c, burst.epoch));
    y = int'(offset / pitch[c]);
    x0 = int'((longint'(burst.addr) - longint'(base_of(c, burst.epoch))) % pitch[c]) / 4;
    segment_width = (width[c] - x0 < SEGMENT_PIXELS) ? width[c] - x0 : SEGMENT_PIXELS;
    if (value.last != (burst.beats_seen == burst.len)) fail("last flag on the wrong beat");
    for (int p = 0; p < BEAT_BYTES / 4; p++) begin
      x = int'(offset % pitch[c]) / 4 + p;
      pixel_strobe = value.strobe[p*4+:4];
      expect_written = (x < x0 + segment_width) && (y < height[c]);
      if (pixel_strobe != (expect_written ? 4'hF : 4'h0)) begin
        fail($sformatf("ctx %0d pixel (%0d,%0d) strobe %b", c, x, y, pixel_strobe));
      end else if (expect_written) begin
        if (value.data[p*32+:32] != pixel_value(c, burst.epoch, x, y)) begin
          fail($sformatf(
               "ctx %0d pixel (%0d,%0d) data %h, expected %h",
               c,
               x,
               y,
               value.data[p*32+:32],
               pixel_value(
                   c, burst.epoch, x, y
               )
               ));
        end
        if (writes.exists(longint'(beat_addr) + 4 * p)) begin
          fail($sformatf("ctx %0d pixel (%0d,%0d) written twice", c, x, y));
        end
        writes[longint'(beat_addr)+4*p] = 1;
      end
    end
    burst.beats_seen++;
  endtask

  // Request, as the AXI engine would accept it
  task automatic take_request();
    burst_t burst;
    longint offset;
    longint key;
    int c;
    c = int'(req.ctx);
    burst.ctx = c;
    burst.epoch = epoch[c];
    burst.addr = req.addr;
    burst.len = int'(req.len);
    burst.tag = int'(req.tag);
    burst.beats_seen = 0;
    burst.beats_done = 1'b0;
    burst.due = 0;
    burst.status = CPL_OK;
    offset = longint'(req.addr) - longint'(base_of(c, epoch[c]));
    requests_seen[c]++;
    if (segments_waiting[c] > 0) segments_waiting[c]--;
    if (!in_use[c] || offset < 0 || offset >= pitch[c] * height[c]) begin
      fail($sformatf("request ctx %0d address %h outside its surface", c, req.addr));
      burst.strip = -1;
    end else begin
      burst.strip = int'(offset / pitch[c]) / rows[c];
      key = strip_key(c, epoch[c], burst.strip);
      requested[key] = count_of(key, 1'b1) + 1;
      if (req.addr[7:0] != 8'h00) fail($sformatf("request address %h not on a block", req.addr));
      if (int'(req.len) != (((width[c] - int'(offset % pitch[c]) / 4 < SEGMENT_PIXELS)
          ? width[c] - int'(offset % pitch[c]) / 4 : SEGMENT_PIXELS) + 7) / 8 - 1) begin
        fail($sformatf("request ctx %0d address %h length %0d", c, req.addr, req.len));
      end
    end
    foreach (pending[i]) begin
      if (pending[i].tag == burst.tag)
        fail($sformatf("tag %0d reused while outstanding", burst.tag));
    end
    if (stop[c] || error_cycle[c] >= 0) begin
      burst.status = CPL_DISCARD;
      burst.due = cycle + $urandom_range(discard_delay);
    end else if (error_burst_countdown[c] > 0) begin
      error_burst_countdown[c]--;
      if (error_burst_countdown[c] == 0) begin
        burst.status = CPL_ERROR;
        burst.due = cycle + $urandom_range(3);
      end
    end
    outstanding[c]++;
    beat_bursts.push_back(burst);
    pending.push_back(burst);
  endtask

  task automatic burst_beats_done(burst_t burst);
    int last_due;
    last_due = 0;
    foreach (pending[i]) begin
      if (pending[i].ctx == burst.ctx && pending[i].beats_done) begin
        last_due = (pending[i].due > last_due) ? pending[i].due : last_due;
      end
    end
    foreach (pending[i]) begin
      if (pending[i].tag == burst.tag) begin
        pending[i].beats_done = 1'b1;
        if (pending[i].status == CPL_OK) begin
          pending[i].due = cycle + $urandom_range(latency_min, latency_max);
          if (pending[i].due < last_due) pending[i].due = last_due;
        end
      end
    end
  endtask

  // The completion that goes out next: the oldest of its context, or one
  // that was never issued, whose order is free
  function automatic int choose_completion();
    bit seen[NUM_CTX];
    int candidates[$];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (pending[i]) begin
      if (pending[i].status != CPL_OK && pending[i].due <= cycle) candidates.push_back(i);
      else if (!seen[pending[i].ctx] && pending[i].beats_done && pending[i].due <= cycle) begin
        candidates.push_back(i);
      end
      seen[pending[i].ctx] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic send_completion(burst_t burst);
    int c;
    longint key;
    c = burst.ctx;
    outstanding[c]--;
    if (burst.strip >= 0) begin
      key = strip_key(c, burst.epoch, burst.strip);
      acknowledged[key] = count_of(key, 1'b0) + 1;
      if (burst.status != CPL_OK) failed[key] = 1'b1;
    end
    if (burst.status == CPL_DISCARD) discards_sent++;
    if (burst.status == CPL_ERROR) begin
      errors_sent++;
      error_cycle[c]  = cycle;
      stop_pending[c] = STOP_AFTER_ERROR_CYCLES;
    end
  endtask

  // Beat taken by the writer, for the strip it belongs to
  task automatic note_beat(pixel_beat_t value);
    int c;
    strip_seen_t entry;
    c = int'(value.ctx);
    if (give_up_valid && !stop[c] && value.ctx == give_up_ctx && value.strip == give_up_strip) begin
      beats_given_up++;
      return;
    end
    open_strip[c] = int'(value.strip);
    if (strips[c].size() == 0 || strips[c][$].closed) begin
      entry.epoch = epoch[c];
      entry.strip = int'(value.strip);
      entry.closed = 1'b0;
      entry.dropped = 1'b0;
      entry.kept = 0;
      strips[c].push_back(entry);
    end
    if (stop[c]) begin
      strips[c][$].dropped = 1'b1;
      beats_dropped++;
    end else if (value.segment_last) begin
      strips[c][$].kept++;
      open_segment[c] = 1'b0;
      segments_waiting[c]++;
    end else begin
      open_segment[c] = 1'b1;
    end
    if (value.strip_last) begin
      strips[c][$].closed = 1'b1;
      if (int'(value.strip) != strips[c][$].strip) fail("strip changed inside a strip");
    end
  endtask

  // Give-up as the writer sees it. In the first cycle the segments of the
  // strip that were requested, counting one presented at the write port, give
  // the restart point, and the closed segments not yet requested are dropped.
  function automatic int request_strip();
    longint offset;
    offset = longint'(req.addr) - longint'(base_of(int'(req.ctx), epoch[int'(req.ctx)]));
    return int'(offset / pitch[int'(req.ctx)]) / rows[int'(req.ctx)];
  endfunction

  task automatic note_give_up();
    int c;
    int k;
    int waiting;
    c = int'(give_up_ctx);
    k = int'(give_up_strip);
    // The engine would discard the context's bursts now, so none of an
    // earlier strip may be at the port or outstanding
    if (discard_ready[c] && !stop[c]) begin
      if (req_valid && int'(req.ctx) == c && request_strip() != k) begin
        fail($sformatf(
             "ctx %0d discard ready with a burst of strip %0d at the port", c, request_strip()));
      end
      foreach (pending[i]) begin
        if (pending[i].ctx == c && pending[i].epoch == epoch[c] && pending[i].strip != k) begin
          fail($sformatf(
               "ctx %0d discard ready with a burst of strip %0d outstanding", c, pending[i].strip));
        end
      end
    end
    if (!give_up_cut) begin
      give_up_cut = 1'b1;
      restart_expected = count_of(strip_key(c, epoch[c], k), 1'b1);
      if (req_valid && int'(req.ctx) == c && request_strip() == k) begin
        restart_expected++;
      end
      if (strips[c].size() != 0 && !strips[c][$].closed && strips[c][$].strip == k
          && strips[c][$].epoch == epoch[c]) begin
        waiting = strips[c][$].kept - count_of(strip_key(c, epoch[c], k), 1'b1);
        if (req_valid && int'(req.ctx) == c && request_strip() == k) waiting--;
        strips[c][$].kept -= waiting;
        segments_waiting[c] -= waiting;
        segments_cut += waiting;
      end
      if (open_segment[c] && open_strip[c] == k) open_segment[c] = 1'b0;
    end
  endtask

  // A strip completes in order once its bursts are acknowledged, with the
  // status that its bursts and dropped pixels call for
  task automatic check_complete();
    int c;
    longint key;
    strip_seen_t entry;
    seg_status_e expected;
    c = int'(complete.ctx);
    status_count[int'(complete.status)]++;
    if (strips[c].size() == 0 || !strips[c][0].closed) begin
      fail($sformatf("ctx %0d strip %0d completed before its last beat", c, complete.index));
      return;
    end
    entry = strips[c].pop_front();
    key   = strip_key(c, entry.epoch, entry.strip);
    if (int'(complete.index) != entry.strip) begin
      fail($sformatf("ctx %0d strip %0d completed, expected %0d", c, complete.index, entry.strip));
    end
    if (count_of(key, 1'b0) != count_of(key, 1'b1)) begin
      fail($sformatf(
           "ctx %0d strip %0d completed with %0d of %0d bursts acknowledged",
           c,
           entry.strip,
           count_of(
               key, 1'b0
           ),
           count_of(
               key, 1'b1
           )
           ));
    end
    if (count_of(key, 1'b1) > entry.kept) fail("more bursts than segments");
    if (failed.exists(key)) expected = SEG_ERROR;
    else if (entry.dropped || count_of(key, 1'b1) < entry.kept) expected = SEG_STOPPED;
    else expected = SEG_DONE;
    if (complete.status != expected) begin
      fail($sformatf(
           "ctx %0d strip %0d status %s, expected %s",
           c,
           entry.strip,
           complete.status.name(),
           expected.name()
           ));
    end
    if (expected == SEG_DONE && entry.epoch == epoch[c] && in_use[c]) begin
      if (entry.kept != strip_segments(c, entry.strip)) begin
        fail($sformatf("ctx %0d strip %0d done with %0d segments", c, entry.strip, entry.kept));
      end
      if (entry.strip != next_strip[c]) begin
        fail($sformatf("ctx %0d strip %0d done, expected %0d", c, entry.strip, next_strip[c]));
      end
      next_strip[c] = entry.strip + 1;
    end
  endtask

  // Everything of a finished job is written once and every strip completed
  task automatic check_job_done(int c);
    int missing;
    missing = 0;
    for (int y = 0; y < height[c]; y++) begin
      for (int x = 0; x < width[c]; x++) begin
        longint address;
        address = longint'(base_of(c, epoch[c])) + longint'(y) * pitch[c] + 4 * x;
        if (!writes.exists(address) || writes[address] != 1) missing++;
      end
    end
    if (missing != 0) fail($sformatf("ctx %0d: %0d pixels not written exactly once", c, missing));
    if (next_strip[c] != strip_count(c)) begin
      fail($sformatf("ctx %0d: %0d of %0d strips completed", c, next_strip[c], strip_count(c)));
    end
  endtask

  task automatic clear_traffic();
    source.delete();
    input_beats.delete();
    beat_bursts.delete();
    pending.delete();
    foreach (outstanding[c]) begin
      outstanding[c] = 0;
      stop_pending[c] = 0;
      error_burst_countdown[c] = 0;
      strips[c].delete();
      open_segment[c] = 1'b0;
      segments_waiting[c] = 0;
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    pixel_valid = 1'b0;
    pixel = '0;
    warp_job = '0;
    stop = '0;
    deadline_class = '1;
    wr_eligible = '0;
    req_ready = 1'b0;
    beat_ready = 1'b0;
    cpl_valid = 1'b0;
    cpl = '0;
    errors = 0;
    cycle = 0;
    pixel_percent = 80;
    req_percent = 70;
    beat_percent = 70;
    eligible_percent = 100;
    latency_min = 5;
    latency_max = 120;
    max_outstanding = MAX_WRITES;
    beats_accepted = 0;
    discards_sent = 0;
    errors_sent = 0;
    beats_dropped = 0;
    beats_cut = 0;
    request_hold = 0;
    discard_delay = 3;
    room_stalls = 0;
    last_request_valid = 1'b0;
    last_request_taken = 1'b0;
    eligible_before = '0;
    pixel_accepted = 1'b0;
    give_up_valid = 1'b0;
    give_up_ctx = '0;
    give_up_strip = '0;
    give_up_cut = 1'b0;
    restart_expected = 0;
    beats_given_up = 0;
    segments_cut = 0;
    give_ups_done = 0;
    foreach (status_count[i]) status_count[i] = 0;
    foreach (width[c]) begin
      width[c] = 8;
      height[c] = 8;
      rows[c] = 8;
      pitch[c] = 256;
      epoch[c] = 0;
      in_use[c] = 1'b0;
      stop_cycle[c] = -1;
      error_cycle[c] = -1;
      next_strip[c] = 0;
      outstanding[c] = 0;
      stop_pending[c] = 0;
      requests_seen[c] = 0;
      hold_ineligible[c] = 1'b0;
      trickle_period[c] = 0;
      error_burst_countdown[c] = 0;
      open_segment[c] = 1'b0;
      open_strip[c] = 0;
      segments_waiting[c] = 0;
      last_busy[c] = 0;
    end
    pending_tail_worst  = 0;
    pending_high_cycles = 0;
  end

  // The pending bit of every context: high whenever the model knows of
  // something held, and low once nothing could have been held for more than
  // PENDING_TAIL_CYCLES
  task automatic check_pending();
    bit held;
    bit busy;
    for (int c = 0; c < NUM_CTX; c++) begin
      held = context_held(c);
      busy = held || (pixel_valid && pixel_ready && int'(pixel.ctx) == c)
          || (stop[c] && segments_waiting[c] > 0 && cycle - stop_cycle[c] <= STOP_DROP_CYCLES);
      if (ctx_pending[c]) pending_high_cycles++;
      if (held && !ctx_pending[c])
        fail($sformatf("ctx %0d pending low while the writer holds some of it", c));
      if (busy) begin
        last_busy[c] = cycle;
      end else if (ctx_pending[c]) begin
        if (cycle - last_busy[c] > pending_tail_worst) pending_tail_worst = cycle - last_busy[c];
        if (cycle - last_busy[c] > PENDING_TAIL_CYCLES) begin
          fail($sformatf(
               "ctx %0d pending high %0d cycles after it held anything", c, cycle - last_busy[c]));
        end
      end
    end
  endtask

  // Port checks, the responder and the model at the clock edge
  burst_t head_burst;

  always @(posedge clk) begin
    cycle++;
    pixel_accepted = 1'b0;
    if (!rst_n) begin
      if (cycle > 1 && (pixel_ready || req_valid || beat_valid || complete_valid)) begin
        fail("valid or ready output high in reset");
      end
      if (cycle > 1 && ctx_pending != '0) fail("a pending bit high in reset");
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (stop[c] && stop_cycle[c] < 0) stop_cycle[c] = cycle;
      end
      check_pending();
      if (give_up_valid) note_give_up();
      if (complete_valid) check_complete();
      if (cpl_valid) begin
        foreach (pending[i]) begin
          if (pending[i].tag == int'(cpl.tag)) begin
            pending[i].status = cpl.status;
            send_completion(pending[i]);
            pending.delete(i);
            break;
          end
        end
      end
      if (beat_valid && beat_ready) begin
        if (beat_bursts.size() == 0) begin
          fail("write beat without a request");
        end else begin
          head_burst = beat_bursts[0];
          check_beat(head_burst, beat);
          beat_bursts[0] = head_burst;
          if (head_burst.beats_seen == head_burst.len + 1) begin
            burst_beats_done(head_burst);
            void'(beat_bursts.pop_front());
          end
        end
      end
      if (req_valid && (!last_request_valid || last_request_taken)) begin
        if (stop_cycle[req.ctx] >= 0 && stop_cycle[req.ctx] < cycle) begin
          fail($sformatf("new request of ctx %0d after its stop", req.ctx));
        end
        if (!eligible_before[req.ctx]) begin
          fail($sformatf("new request of ctx %0d while it was not eligible", req.ctx));
        end
      end
      last_request_valid = req_valid;
      last_request_taken = req_valid && req_ready;
      if (req_valid && req_ready) take_request();
      if (u_dut.u_fill.i_pixel_valid && !u_dut.u_fill.o_pixel_ready && u_dut.u_fill.fill_valid_r)
        room_stalls++;
      if (u_dut.u_fill.i_pixel_valid && u_dut.u_fill.o_pixel_ready) begin
        if (input_beats.size() == 0) begin
          fail("beat at the segment fill that the port never took");
        end else begin
          if (u_dut.u_fill.i_pixel != input_beats[0]) fail("beat changed in the input buffer");
          note_beat(input_beats.pop_front());
        end
      end
      if (pixel_valid && pixel_ready) begin
        pixel_accepted = 1'b1;
        beats_accepted++;
        input_beats.push_back(pixel);
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (stop[c]) open_segment[c] = 1'b0;
      end
    end
    eligible_before = wr_eligible;
  end

  // Stimulus between edges
  bit stimulus_seeded;
  int total_outstanding;
  int choice;

  initial stimulus_seeded = 1'b0;

  always @(negedge clk) begin
    if (!stimulus_seeded) begin
      void'($urandom(SEED + 1));
      stimulus_seeded = 1'b1;
    end

    // Pixel source
    if (pixel_accepted) begin
      void'(source.pop_front());
      pixel_valid = 1'b0;
    end
    if (!pixel_valid && source.size() != 0 && $urandom_range(99) < pixel_percent) begin
      pixel_valid = 1'b1;
      pixel = source[0];
    end

    // Eligibility as the engine would register it
    for (int c = 0; c < NUM_CTX; c++) begin
      wr_eligible[c] = rst_n && (stop[c] || (!hold_ineligible[c]
          && (trickle_period[c] == 0 || cycle % trickle_period[c] == 0)
          && $urandom_range(99) < eligible_percent));
    end

    // Write port, which holds an ineligible request at its head
    total_outstanding = 0;
    foreach (outstanding[c]) total_outstanding += outstanding[c];
    req_ready = rst_n && total_outstanding < max_outstanding && $urandom_range(99) < req_percent &&
        (!req_valid || eligible_before[req.ctx]);
    beat_ready = rst_n && $urandom_range(99) < beat_percent;
    if (request_hold > 0) begin
      request_hold--;
      req_ready = 1'b0;
    end
    cpl_valid = 1'b0;
    if (rst_n) begin
      choice = choose_completion();
      if (choice >= 0) begin
        if (pending[choice].status == CPL_OK && ((stop_cycle[pending[choice].ctx] >= 0
            && cycle > stop_cycle[pending[choice].ctx] + DISCARD_AFTER_STOP_CYCLES)
            || error_cycle[pending[choice].ctx] >= 0)) begin
          pending[choice].status = CPL_DISCARD;
        end
        cpl_valid = 1'b1;
        cpl = '{
            ctx: CTX_W'(pending[choice].ctx),
            tag: TAG_W'(pending[choice].tag),
            status: pending[choice].status
        };
      end
    end

    // Stops that follow an error completion
    foreach (stop_pending[c]) begin
      if (stop_pending[c] > 0) begin
        stop_pending[c]--;
        if (stop_pending[c] == 0) stop_context(c, $urandom_range(40));
      end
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

  task automatic wait_idle();
    int start;
    start = cycle;
    while ((source.size() != 0 || pending.size() != 0 || beat_bursts.size() != 0
            || completions_owed() != 0) && cycle - start < PHASE_CYCLES) begin
      @(negedge clk);
    end
    if (cycle - start >= PHASE_CYCLES) fail("traffic did not drain");
    repeat (20) @(negedge clk);
    if (completions_owed() != 0) fail("strips left without completion");
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED: %s", NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "%0d errors", errors);
    end
  endtask

  // Context reset: the stop falls once nothing of the context is in flight,
  // and a strip that never delivered its last beat is forgotten
  task automatic reset_context(int c);
    while (outstanding[c] != 0 || completions_owed() != 0) @(negedge clk);
    foreach (source[i]) begin
      if (int'(source[i].ctx) == c) fail($sformatf("ctx %0d beats left at its reset", c));
    end
    repeat (10) @(negedge clk);
    if (input_held(c)) fail($sformatf("ctx %0d beats left in the input buffer at its reset", c));
    if (strips[c].size() != 0 && !strips[c][$].closed) void'(strips[c].pop_back());
    segments_waiting[c] = 0;
    stop[c] = 1'b0;
    stop_cycle[c] = -1;
    error_cycle[c] = -1;
    epoch[c]++;
    next_strip[c] = 0;
    drive_job(c);
  endtask

  // Beats of a given-up strip in the source: the first `issued` ones are in
  // the warp's pipeline and arrive garbled, so that a kept one fails, and the
  // later ones are never issued. A presented beat counts as issued.
  task automatic give_up_source(int c, int k, int issued);
    int seen;
    seen = 0;
    for (int i = 0; i < source.size(); i++) begin
      if (int'(source[i].ctx) == c && int'(source[i].strip) == k) begin
        if (seen >= issued && !(i == 0 && pixel_valid)) begin
          source.delete(i);
          i--;
        end else begin
          for (int lane = 0; lane < LANES; lane++) source[i].pixels[lane] = ~source[i].pixels[lane];
        end
        seen++;
      end
    end
  endtask

  // Give-up as the warp drives it, held until the restart point is known and
  // no beat of the strip is left in the writer's input buffer. Returns the
  // restart point.
  task automatic give_up_run(int c, int k, int issued, output int point, input bit boost = 1'b0);
    int start;

    give_up_source(c, k, issued);
    give_up_ctx = CTX_W'(c);
    give_up_strip = SEG_INDEX_W'(k);
    give_up_cut = 1'b0;
    give_up_valid = 1'b1;
    start = cycle;
    // A deadline candidate boosts the context in the middle of the give-up
    if (boost) begin
      @(negedge clk);
      hold_ineligible[c] = 1'b0;
    end
    do
      @(negedge clk);
    while (!(restart_valid && !input_held_flags[c] && !strip_in_source(
        c, k
    )) && cycle - start < PHASE_CYCLES);
    if (cycle - start >= PHASE_CYCLES) fail("give-up did not settle");
    point = int'(restart_point);
    $display("ctx %0d strip %0d given up at cycle %0d, restart point %0d", c, k, cycle, point);
    if (point != restart_expected) begin
      fail($sformatf(
           "ctx %0d strip %0d restart point %0d, expected %0d", c, k, point, restart_expected));
    end
    give_up_valid = 1'b0;
    give_ups_done++;
  endtask

  function automatic bit strip_in_source(int c, int k);
    foreach (source[i]) if (int'(source[i].ctx) == c && int'(source[i].strip) == k) return 1'b1;
    return 1'b0;
  endfunction

  // A best-effort context's second strip is given up while the writes of
  // its first are held, and writes resume one cycle into the give-up. The
  // first strip completes, and the second is redone from its first segment.
  task automatic give_up_behind_first_strip(int c, int job_width, int requested,
                                            bit first_strip_waits);
    int point;
    int start_cycle;
    int start_requests;
    epoch[c]++;
    set_job(c, job_width, 16, 8);
    deadline_class[c] = 1'b0;
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < strip_segments(c, s); t++) add_segment(c, s, t);
    end
    start_cycle = cycle;
    start_requests = requests_seen[c];
    while (requests_seen[c] - start_requests < requested && cycle - start_cycle < PHASE_CYCLES) begin
      @(negedge clk);
    end
    hold_ineligible[c] = 1'b1;
    repeat (300) @(negedge clk);
    if (first_strip_waits && !strip_in_source(c, 0)) begin
      fail($sformatf("ctx %0d's first strip did not wait at the pixel port", c));
    end
    give_up_run(c, 1, $urandom_range(6), point, 1'b1);
    if (point != 0) fail($sformatf("restart point %0d with nothing of the strip requested", point));
    start_cycle = cycle;
    while (next_strip[c] != 1 && cycle - start_cycle < 4000) @(negedge clk);
    if (next_strip[c] != 1) fail($sformatf("ctx %0d's first strip did not complete", c));
    for (int t = point; t < strip_segments(c, 1); t++) add_segment(c, 1, t);
    wait_idle();
    check_job_done(c);
    deadline_class[c] = 1'b1;
  endtask

  task automatic run_give_up_test();
    int contexts[$];
    int point;
    int start_cycle;

    // A best-effort context whose writes stop: its first strip's last
    // segments wait unrequested, its second strip fills the buffers it may
    // hold and stalls the pixel port. The second strip is given up, its closed
    // segments are dropped, the first strip's stay, and a deadline context
    // behind it streams. Then writes resume and the strip is redone.
    epoch[4]++;
    epoch[6]++;
    set_job(4, 128, 16, 8);
    set_job(6, 256, 16, 8);
    deadline_class[4] = 1'b0;
    pixel_percent = 100;
    req_percent = 100;
    beat_percent = 100;
    eligible_percent = 100;
    latency_min = 5;
    latency_max = 20;
    for (int t = 0; t < strip_segments(4, 0); t++) add_segment(4, 0, t);
    for (int t = 0; t < strip_segments(4, 1); t++) add_segment(4, 1, t);
    start_cycle = cycle;
    while (requests_seen[4] < 14 && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
    hold_ineligible[4] = 1'b1;
    contexts = {6};
    add_jobs(contexts);
    repeat (300) @(negedge clk);
    if (!ctx_stalled[4]) fail("ctx 4 not stalled with segments waiting for eligibility");
    if (next_strip[6] != 0) fail("the deadline context passed the stalled one");
    give_up_run(4, 1, $urandom_range(6), point);
    if (point != 0) fail($sformatf("restart point %0d with nothing of the strip requested", point));
    if (segments_cut == 0) fail("no closed segment of the given-up strip was dropped");
    start_cycle = cycle;
    while (next_strip[6] != strip_count(6) && cycle - start_cycle < 4000) @(negedge clk);
    if (next_strip[6] != strip_count(6))
      fail("the deadline context waited behind the given-up one");
    if (next_strip[4] != 0) fail("the given-up context's first strip finished while ineligible");
    hold_ineligible[4] = 1'b0;
    for (int t = point; t < strip_segments(4, 1); t++) add_segment(4, 1, t);
    wait_idle();
    check_job_done(4);
    check_job_done(6);
    deadline_class[4] = 1'b1;

    // The same with the context boosted while it is given up, so the waiting
    // segments of its first strip are written then, and none of the second
    give_up_behind_first_strip(3, 128, 15, 1'b0);

    // The first strip has more segments waiting than the context may hold in
    // buffers, so its later beats wait at the pixel port in front of the
    // given-up strip's, and they must go out before the give-up can settle
    give_up_behind_first_strip(4, 256, 6, 1'b1);

    // Give-ups in mid-strip of an eligible best-effort context, with the
    // restart point after the segments already requested, then the redo
    for (int run = 0; run < 4; run++) begin
      epoch[5]++;
      set_job(5, 200, 16, 16);
      deadline_class[5] = 1'b0;
      pixel_percent = 80;
      req_percent = 60;
      beat_percent = 70;
      eligible_percent = 70;
      latency_min = 5;
      latency_max = 150;
      for (int t = 0; t < strip_segments(5, 0); t++) add_segment(5, 0, t);
      if (run % 2 == 1) begin
        epoch[1]++;
        set_job(1, 72, 16, 8);
        contexts = {1};
        add_jobs(contexts);
      end
      repeat ($urandom_range(900, 100)) @(negedge clk);
      if (strip_in_source(5, 0)) begin
        give_up_run(5, 0, $urandom_range(12), point);
        repeat ($urandom_range(200)) @(negedge clk);
        for (int t = point; t < strip_segments(5, 0); t++) add_segment(5, 0, t);
      end
      wait_idle();
      check_job_done(5);
      if (run % 2 == 1) check_job_done(1);
      deadline_class[5] = 1'b1;
    end

    // A stop during a give-up wins, and the context is reset
    epoch[2]++;
    set_job(2, 200, 32, 8);
    contexts = {2};
    add_jobs(contexts);
    repeat ($urandom_range(400, 150)) @(negedge clk);
    give_up_ctx   = 3'd2;
    give_up_strip = SEG_INDEX_W'(int'(source[0].ctx) == 2 ? int'(source[0].strip) : next_strip[2]);
    give_up_cut   = 1'b0;
    give_up_valid = 1'b1;
    repeat ($urandom_range(6, 1)) @(negedge clk);
    stop_context(2, $urandom_range(10));
    give_up_valid = 1'b0;
    wait_idle();
    reset_context(2);
    set_job(2, 96, 16, 8);
    add_jobs(contexts);
    wait_idle();
    check_job_done(2);

    $display("give-ups: %0d, %0d beats and %0d closed segments dropped", give_ups_done,
             beats_given_up, segments_cut);
    $display("completions: %0d done, %0d stopped, %0d error", status_count[SEG_DONE],
             status_count[SEG_STOPPED], status_count[SEG_ERROR]);
    if (ctx_pending != '0) fail($sformatf("pending bits %b left at the end", ctx_pending));
    if (beats_given_up == 0 || give_ups_done < 3) fail("a give-up case did not happen");
    finish_test();
  endtask

  // The cut of a given-up strip leaves from a register in the cycle after the
  // give-up rises. Cycles of that cut in which the give-up has already fallen,
  // as seen inside the writer's lists.
  int cuts_after_fall;
  int cuts_after_fall_taking;
  int cuts_after_fall_keeping;
  int append_drops_after_fall;

  initial begin
    cuts_after_fall = 0;
    cuts_after_fall_taking = 0;
    cuts_after_fall_keeping = 0;
    append_drops_after_fall = 0;
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_issue.u_list.i_cut && !give_up_valid) begin
      cuts_after_fall++;
      if (u_dut.u_issue.u_list.o_cut_mask != '0) cuts_after_fall_taking++;
      if (u_dut.u_issue.u_list.cut_keep_valid) cuts_after_fall_keeping++;
      if (u_dut.u_issue.u_list.o_append_drop) append_drops_after_fall++;
    end
  end

  // A stop in the first cycle of a give-up, so that the give-up falls in the
  // cycle of its cut, as the warp ends a give-up whose context stops. The
  // best-effort context 2 has closed segments of its first strip and of the
  // given-up second strip listed while it may not write, and the deadline
  // context 6 streams beside it. The give-up rises 0 to 4 cycles after one of
  // the second strip's segments has closed, so that segment leaves the address
  // stages around the cut. Context 6 must be written exactly once, context 2
  // must write nothing after its stop, and its job is run again after its
  // reset and written exactly once.
  task automatic run_stop_at_give_up_test();
    int start_cycle;
    int closes;
    int close_target;
    int delay;
    int first_listed;
    int held_after;

    pixel_percent = 100;
    beat_percent = 100;
    eligible_percent = 100;
    latency_min = 20;
    latency_max = 60;
    deadline_class[2] = 1'b0;
    for (int run = 0; run < STOP_AT_GIVE_UP_RUNS; run++) begin
      epoch[2]++;
      epoch[6]++;
      set_job(2, 256, 16, 8);
      set_job(6, 128, 16, 8);
      req_percent = 50;
      for (int t = 0; t < strip_segments(2, 0); t++) add_segment(2, 0, t);
      for (int t = 0; t < strip_segments(6, 0); t++) add_segment(6, 0, t);
      for (int t = 0; t < strip_segments(2, 1); t++) begin
        add_segment(2, 1, t);
        if (t < strip_segments(6, 1)) add_segment(6, 1, t);
      end

      // Hold context 2's writes with a few segments of its first strip left
      first_listed = $urandom_range(1, 3);
      held_after   = requests_seen[2] + strip_segments(2, 0) - first_listed;
      start_cycle  = cycle;
      while (requests_seen[2] < held_after && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
      hold_ineligible[2] = 1'b1;

      // Wait for a close of the second strip, then for the delay
      close_target = $urandom_range(1, 4 - first_listed);
      delay = (run % 2 == 0) ? 2 : $urandom_range(4);
      closes = 0;
      start_cycle = cycle;
      while (closes < close_target && cycle - start_cycle < 2000) begin
        @(negedge clk);
        if (u_dut.u_issue.i_close && int'(u_dut.u_issue.i_close_ctx) == 2
            && int'(u_dut.u_issue.i_close_strip) == 1) begin
          closes++;
        end
      end
      repeat (delay) @(negedge clk);

      // Beats of the second strip already in the warp still arrive
      give_up_source(2, 1, $urandom_range(8));
      $display("run %0d: give-up and stop at cycle %0d, %0d cycles after close %0d", run,
               cycle + 1, delay, closes);
      give_up_ctx = 3'd2;
      give_up_strip = SEG_INDEX_W'(1);
      give_up_cut = 1'b0;
      give_up_valid = 1'b1;
      stop[2] = 1'b1;
      @(negedge clk);
      give_up_valid = 1'b0;
      hold_ineligible[2] = 1'b0;
      req_percent = 70;

      wait_idle();
      check_job_done(6);
      reset_context(2);
      set_job(2, 256, 16, 8);
      for (int s = 0; s < strip_count(2); s++) begin
        for (int t = 0; t < strip_segments(2, s); t++) add_segment(2, s, t);
      end
      wait_idle();
      check_job_done(2);
    end

    $display("cuts after the give-up fell: %0d, taking segments %0d, keeping an earlier strip %0d",
             cuts_after_fall, cuts_after_fall_taking, cuts_after_fall_keeping);
    $display("segments dropped leaving the address stages in such a cut: %0d",
             append_drops_after_fall);
    $display("completions: %0d done, %0d stopped, %0d error", status_count[SEG_DONE],
             status_count[SEG_STOPPED], status_count[SEG_ERROR]);
    if (ctx_pending != '0) fail($sformatf("pending bits %b left at the end", ctx_pending));
    if (cuts_after_fall != STOP_AT_GIVE_UP_RUNS || cuts_after_fall_taking == 0
        || cuts_after_fall_keeping == 0 || append_drops_after_fall == 0) begin
      fail("a cut after the give-up fell did not happen");
    end
    finish_test();
  endtask

  initial begin
    int contexts[$];
    int start_cycle;
    int start_beats;
    int strip_end;
    int stopped_before;
    int errored_before;
    int requests_before;
    real rate;

    void'($urandom(SEED));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if ($test$plusargs("test=give_up")) run_give_up_test();
    if ($test$plusargs("test=stop_at_give_up")) run_stop_at_give_up_test();

    // Full rate with 16 writes outstanding and a 200-cycle write latency
    set_job(0, 1024, 16, 16);
    contexts = {0};
    add_jobs(contexts);
    pixel_percent = 100;
    req_percent   = 100;
    beat_percent  = 100;
    latency_min   = 200;
    latency_max   = 200;
    repeat (600) @(negedge clk);
    start_cycle = cycle;
    start_beats = beats_accepted;
    repeat (2000) @(negedge clk);
    rate = real'(beats_accepted - start_beats) / real'(cycle - start_cycle);
    $display("pixel beats a cycle at 16 writes outstanding and 200-cycle latency: %0.3f", rate);
    if (rate < 0.99) fail($sformatf("pixel rate %0.3f beats a cycle", rate));
    wait_idle();
    check_job_done(0);

    // Interleaved contexts with random backpressure, latency and eligibility
    set_job(1, 130, 24, 8);
    set_job(2, 200, 16, 16);
    set_job(3, 8, 32, 8);
    pitch[3] = 64'h0000_0000_C000_0300;
    drive_job(3);
    set_job(5, 64, 20, 8);
    pixel_percent = 80;
    req_percent = 60;
    beat_percent = 70;
    eligible_percent = 70;
    latency_min = 5;
    latency_max = 150;
    contexts = {1, 2, 3, 5};
    add_jobs(contexts);
    wait_idle();
    foreach (contexts[i]) check_job_done(contexts[i]);

    // Two-row strips at a long latency fill the strip records of one context
    epoch[3]++;
    set_job(3, 8, 64, 2);
    eligible_percent = 100;
    latency_min = 250;
    latency_max = 300;
    contexts = {3};
    add_jobs(contexts);
    wait_idle();
    check_job_done(3);
    if (room_stalls == 0) fail("the strip records never filled");
    latency_min = 5;
    latency_max = 150;

    // An ineligible context with segments waiting does not hold up another
    epoch[4]++;
    epoch[6]++;
    set_job(4, 64, 8, 8);
    set_job(6, 256, 16, 8);
    hold_ineligible[4] = 1'b1;
    for (int t = 0; t < 3; t++) add_segment(4, 0, t);
    contexts = {6};
    add_jobs(contexts);
    for (int t = 3; t < strip_segments(4, 0); t++) add_segment(4, 0, t);
    start_cycle = cycle;
    while (next_strip[6] != strip_count(6) && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
    if (next_strip[6] != strip_count(6)) fail("the eligible context was held up");
    if (requests_seen[4] != 0) fail("a request of the ineligible context");
    hold_ineligible[4] = 1'b0;
    wait_idle();
    check_job_done(4);
    check_job_done(6);

    // A context that is eligible once in 5,000 cycles fills the buffers it may
    // hold, and a deadline context behind it still streams: first a
    // best-effort one, which leaves three buffers, then a deadline one, which
    // leaves two
    for (int deadline = 0; deadline < 2; deadline++) begin
      epoch[4]++;
      epoch[6]++;
      set_job(4, 64, 8, 8);
      set_job(6, 256, 16, 8);
      deadline_class[4] = deadline[0];
      trickle_period[4] = 5000;
      pixel_percent = 100;
      req_percent = 100;
      beat_percent = 100;
      latency_min = 5;
      latency_max = 20;
      for (int t = 0; t < strip_segments(4, 0); t++) add_segment(4, 0, t);
      contexts = {6};
      add_jobs(contexts);
      start_cycle = cycle;
      while (int'(source[0].ctx) == 4 && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
      start_cycle = cycle;
      while (next_strip[6] != strip_count(6) && cycle - start_cycle < 2000) @(negedge clk);
      if (next_strip[6] != strip_count(6)) begin
        fail($sformatf(
             "the deadline context waited %0d cycles behind the throttled one", cycle - start_cycle
             ));
      end
      if (next_strip[4] != 0) fail("the throttled context finished too early for the case");
      $display("deadline strips behind a throttled %s context: %0d cycles for %0d segments",
               deadline ? "deadline" : "best-effort", cycle - start_cycle, strip_count(6
               ) * strip_segments(6, 0));
      trickle_period[4] = 0;
      wait_idle();
      check_job_done(4);
      check_job_done(6);
    end
    // Two best-effort contexts, one of them eligible once in 5,000 cycles.
    // The throttled one presents six segments, so it waits for its own
    // buffers once it holds four, and the other one then streams through the
    // buffer kept back for it instead of waiting for the next release.
    epoch[4]++;
    epoch[6]++;
    set_job(4, 64, 8, 8);
    set_job(6, 256, 8, 8);
    deadline_class[4] = 1'b0;
    deadline_class[6] = 1'b0;
    trickle_period[4] = 5000;
    for (int t = 0; t < 6; t++) add_segment(4, 0, t);
    contexts = {6};
    add_jobs(contexts);
    for (int t = 6; t < strip_segments(4, 0); t++) add_segment(4, 0, t);
    start_cycle = cycle;
    while (int'(source[0].ctx) == 4 && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
    start_cycle = cycle;
    while (next_strip[6] != strip_count(6) && cycle - start_cycle < 4000) @(negedge clk);
    if (next_strip[6] != strip_count(6)) begin
      fail($sformatf(
           "the best-effort context waited %0d cycles behind the throttled one", cycle - start_cycle
           ));
    end
    if (next_strip[4] != 0) fail("the throttled context finished too early for the case");
    $display(
        "best-effort strip behind a throttled best-effort context: %0d cycles for %0d segments",
        cycle - start_cycle, strip_count(6) * strip_segments(6, 0));
    trickle_period[4] = 0;
    wait_idle();
    check_job_done(4);
    check_job_done(6);
    deadline_class[6] = 1'b1;

    deadline_class[4] = 1'b1;
    pixel_percent = 80;
    req_percent = 60;
    beat_percent = 70;
    latency_min = 5;
    latency_max = 150;

    // Row segments of an open strip wait while their context is ineligible,
    // as after a suspend. The pending bit stays high until their bursts have
    // completed, then falls while the strip is still open.
    epoch[4]++;
    set_job(4, 256, 8, 8);
    hold_ineligible[4] = 1'b1;
    requests_before = requests_seen[4];
    for (int t = 0; t < 5; t++) add_segment(4, 0, t);
    while (source.size() != 0) @(negedge clk);
    repeat (200) @(negedge clk);
    if (!ctx_pending[4]) fail("ctx 4 pending low with segments waiting for eligibility");
    hold_ineligible[4] = 1'b0;
    start_cycle = cycle;
    while (requests_seen[4] != requests_before + 5 && cycle - start_cycle < PHASE_CYCLES) begin
      @(negedge clk);
    end
    while (bursts_held(4) && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
    if (cycle - start_cycle >= PHASE_CYCLES) fail("the waiting segments of ctx 4 did not drain");
    repeat (PENDING_TAIL_CYCLES + 1) @(negedge clk);
    if (ctx_pending[4]) fail("ctx 4 pending high with only its open strip left");
    for (int t = 5; t < strip_segments(4, 0); t++) add_segment(4, 0, t);
    wait_idle();
    check_job_done(4);

    // Stop after a strip's last beat was issued while none of its bursts is
    // outstanding, so the strip completes SEG_STOPPED
    epoch[2]++;
    set_job(2, 200, 32, 8);
    contexts = {2};
    add_jobs(contexts);
    latency_min = 2;
    latency_max = 5;
    stopped_before = status_count[SEG_STOPPED];
    start_cycle = cycle;
    do begin
      @(negedge clk);
      strip_end = strip_end_in_source(2);
    end while (!(strip_end >= 12 && strip_end < 40 && outstanding[2] == 0 &&
                 !(req_valid && int'(req.ctx) == 2)) && cycle - start_cycle < PHASE_CYCLES);
    stop_context(2, strip_end + 1);
    wait_idle();
    if (status_count[SEG_STOPPED] == stopped_before) fail("no strip completed SEG_STOPPED");
    reset_context(2);

    // Stop while a whole strip waits unrequested in the list of an ineligible
    // context, so the strip completes SEG_STOPPED with no pixel dropped at the
    // port. The strip is a 6-row last strip, because a context holds at most
    // six buffers.
    epoch[7]++;
    set_job(7, 64, 14, 8);
    for (int t = 0; t < strip_segments(7, 0); t++) add_segment(7, 0, t);
    start_cycle = cycle;
    while (next_strip[7] != 1 && cycle - start_cycle < PHASE_CYCLES) @(negedge clk);
    hold_ineligible[7] = 1'b1;
    stopped_before = status_count[SEG_STOPPED];
    requests_before = requests_seen[7];
    for (int t = 0; t < strip_segments(7, 1); t++) add_segment(7, 1, t);
    while (source.size() != 0) @(negedge clk);
    repeat (10) @(negedge clk);
    stop_context(7, 0);
    hold_ineligible[7] = 1'b0;
    wait_idle();
    if (status_count[SEG_STOPPED] != stopped_before + 1 || requests_seen[7] != requests_before) begin
      fail("the waiting strip of the stopped context did not complete SEG_STOPPED alone");
    end
    reset_context(7);

    // Stop in mid-strip with bursts in flight at a long latency. The strips
    // whose last beat was issued complete SEG_ERROR from their discards.
    set_job(2, 200, 32, 8);
    contexts = {2};
    add_jobs(contexts);
    latency_min = 300;
    latency_max = 400;
    errored_before = status_count[SEG_ERROR];
    start_cycle = cycle;
    do begin
      @(negedge clk);
      strip_end = strip_end_in_source(2);
    end while (!(strip_end >= 0 && strip_end < 20 && outstanding[2] > 2) &&
               cycle - start_cycle < PHASE_CYCLES);
    stop_context(2, strip_end + 1 + $urandom_range(30));
    wait_idle();
    if (status_count[SEG_ERROR] == errored_before) fail("no strip completed SEG_ERROR");
    latency_min = 5;
    latency_max = 150;

    // Stop while a request of the context waits to be taken
    epoch[3]++;
    set_job(3, 200, 16, 8);
    contexts = {3};
    add_jobs(contexts);
    repeat (50) @(negedge clk);
    request_hold = 1000;
    while (!(req_valid && req.ctx == 3'd3)) @(negedge clk);
    repeat (60) @(negedge clk);
    stop_context(3, $urandom_range(40));
    request_hold = 3;
    wait_idle();
    if (discards_sent == 0) fail("no request was waiting at the stop");

    // An error completion while another context runs, with the stop well after it
    epoch[1]++;
    epoch[5]++;
    set_job(1, 130, 24, 8);
    set_job(5, 72, 24, 8);
    contexts = {1, 5};
    add_jobs(contexts);
    error_burst_countdown[5] = 16;
    wait_idle();
    check_job_done(1);
    while (stop_pending[5] > 0) @(negedge clk);
    if (!stop[5]) fail("the error completion was never sent");
    wait_idle();

    // The contexts are reset and run again
    reset_context(2);
    reset_context(3);
    reset_context(5);
    set_job(2, 96, 16, 8);
    set_job(3, 40, 16, 8);
    set_job(5, 16, 16, 16);
    contexts = {2, 3, 5};
    eligible_percent = 70;
    add_jobs(contexts);
    wait_idle();
    check_job_done(2);
    check_job_done(3);
    check_job_done(5);

    // Reset in mid-traffic, then traffic from the first cycle after it
    foreach (epoch[c]) epoch[c]++;
    set_job(1, 136, 16, 8);
    set_job(3, 64, 24, 8);
    contexts = {1, 3};
    add_jobs(contexts);
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_traffic();
    pixel_valid = 1'b0;
    foreach (epoch[c]) begin
      epoch[c]++;
      next_strip[c] = 0;
    end
    set_job(1, 136, 16, 8);
    set_job(3, 64, 24, 8);
    add_jobs(contexts);
    pixel_valid = 1'b1;
    pixel = source[0];
    rst_n = 1'b1;
    wait_idle();
    check_job_done(1);
    check_job_done(3);
    if (ctx_pending != '0) fail($sformatf("pending bits %b left at the end", ctx_pending));

    $display("completions: %0d done, %0d stopped, %0d error", status_count[SEG_DONE],
             status_count[SEG_STOPPED], status_count[SEG_ERROR]);
    $display("%0d discard and %0d error completions sent, %0d beats dropped, %0d never issued",
             discards_sent, errors_sent, beats_dropped, beats_cut);
    $display("%0d cycles with the pixel port held by a full strip record ring", room_stalls);
    $display("%0d context-cycles pending, at most %0d cycles high after the last held cycle",
             pending_high_cycles, pending_tail_worst);
    if (status_count[SEG_SUSPENDED] != 0) fail("a completion with status SEG_SUSPENDED");
    if (status_count[SEG_DONE] == 0 || discards_sent == 0 || errors_sent == 0
        || beats_dropped == 0 || beats_cut == 0) begin
      fail("a stop or error case did not happen");
    end
    finish_test();
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
