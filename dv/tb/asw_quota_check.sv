// Per-context quota and token-bucket checker at the AXI port, with the scheduler's boost
//
// The AXI engine's grant is not visible at the ports, so a burst's grant is placed in a range of
// cycles: from GRANT_STAGES cycles before its address channel last became busy (gaps of up to
// BUSY_GAP idle cycles count as busy) to the cycle before its handshake. A burst counts as
// boosted when o_boost of its unit and context was high in any cycle of that range, and as
// unboosted when it was low in all of them. Limits come from the APB writes: the shadow copy is
// taken into the active copy at RESET, and a COMMIT may be loaded at any cycle up to its wait,
// so until then both copies are allowed.
module asw_quota_check #(
    parameter string NAME = "quota_check"
) (
    input logic        i_clk,
    input logic        i_rst_n,
    // APB, sampled at the access phase
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [15:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [ 3:0] i_pstrb,
    input logic        i_pready,
    input logic        i_pslverr,
    // AXI handshakes
    input logic        i_arvalid,
    input logic        i_arready,
    input logic [ 5:0] i_arid,
    input logic [ 7:0] i_arlen,
    input logic        i_rvalid,
    input logic        i_rready,
    input logic [ 5:0] i_rid,
    input logic        i_awvalid,
    input logic        i_awready,
    input logic [ 5:0] i_awid,
    input logic [ 7:0] i_awlen,
    input logic        i_bvalid,
    input logic        i_bready,
    input logic [ 5:0] i_bid
);

  localparam int NUM_CTX = 8;
  localparam int NUM_UNITS = 4;
  localparam int READ_LIMIT = 32;
  localparam int WRITE_LIMIT = 16;
  localparam int HISTORY = 1024;
  localparam int GRANT_STAGES = 8;
  localparam int BUSY_GAP = 2;
  localparam int COMMIT_WAIT = 1024;
  localparam int LOAD_SLACK = 8;
  localparam longint BUCKET_SLACK = 4096;
  localparam int MAX_MESSAGES = 50;
  localparam int NO_UNIT = -1;

  // Register offsets within a context block
  localparam logic [7:0] OFFSET_CONTROL = 8'h14;
  localparam logic [7:0] OFFSET_CLASS = 8'h40;
  localparam logic [7:0] OFFSET_QUOTA = 8'h48;
  localparam logic [7:0] OFFSET_RATE = 8'h4C;
  localparam logic [7:0] OFFSET_DEPTH = 8'h50;

  typedef struct {
    int read_quota;
    int write_quota;
    bit bucket_enable;
    longint rate;
    longint depth;
  } limits_t;

  int error_count = 0;
  int messages = 0;
  longint unsigned cycle = 0;

  // Shadow and active copies; while a commit may be pending, upper bounds over both
  limits_t shadow[NUM_CTX];
  limits_t active[NUM_CTX];
  bit pending[NUM_CTX];
  longint unsigned load_by[NUM_CTX];
  int upper_read[NUM_CTX];
  int upper_write[NUM_CTX];
  longint upper_rate[NUM_CTX];
  longint upper_depth[NUM_CTX];
  bit bucket_sure[NUM_CTX];

  // Per-cycle history, indexed by cycle modulo HISTORY
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] boost_history[HISTORY];
  byte unsigned read_quota_history[HISTORY][NUM_CTX];
  byte unsigned write_quota_history[HISTORY][NUM_CTX];

  // Address channel busy runs
  longint unsigned ar_run_start = 0;
  longint unsigned aw_run_start = 0;
  int ar_idle = BUSY_GAP + 1;
  int aw_idle = BUSY_GAP + 1;
  longint unsigned window_clamps = 0;

  // Outstanding transactions as the AXI port shows them
  int ctx_reads[NUM_CTX];
  int ctx_writes[NUM_CTX];
  int read_lens[64][$];
  int read_beats[64];
  int write_count[64];

  // Bucket bound: G = 256 * unboosted bytes - rate. A run that starts after cycle a is held to the
  // depth in force at a, because a commit that lowers the depth leaves the bursts already taken
  // under the deeper bucket, so G is compared with the lowest earlier G + 256 * depth.
  longint bucket_level[NUM_CTX];
  longint bucket_lowest[NUM_CTX];
  longint bucket_floor[NUM_CTX];
  longint bucket_worst[NUM_CTX];
  longint bucket_excess[NUM_CTX];
  longint bucket_bytes[NUM_CTX];
  bit bucket_on[NUM_CTX];
  bit bucket_failed[NUM_CTX];
  bit bucket_seen[NUM_CTX];
  longint unsigned boosted_bursts = 0;
  longint unsigned mixed_bursts = 0;

  // Bytes that boosted bursts move while the context's bucket is empty or its quota is full, per
  // boost of one unit and context from its rise to the next. Leftovers of a released segment are
  // held to the unit's queues, and a segment that runs boosted to its row of the blocking term.
  localparam int BURST_BYTES = 256;
  localparam int LEFTOVER_BURSTS[NUM_UNITS] = '{32, 211, 93, 132};
  localparam int RUNNING_BURSTS[NUM_UNITS] = '{1120, 211, 93, 132};
  localparam int STREAM_BURSTS = 780;
  localparam string UNIT_NAMES[NUM_UNITS] = '{"pyramid", "flow", "scatter", "warp"};
  longint tokens[NUM_CTX];
  logic [NUM_UNITS-1:0][NUM_CTX-1:0] boost_r;
  bit episode_ran[NUM_UNITS][NUM_CTX];
  bit episode_stream[NUM_UNITS][NUM_CTX];
  bit episode_failed[NUM_UNITS][NUM_CTX];
  longint episode_excess[NUM_UNITS][NUM_CTX];
  longint episode_write_excess[NUM_UNITS][NUM_CTX];
  longint unsigned episode_rise[NUM_UNITS][NUM_CTX];
  longint most_excess[NUM_UNITS];
  longint most_excess_bound[NUM_UNITS];
  int most_excess_ctx[NUM_UNITS];
  longint unsigned episodes = 0;

  function automatic void report(input string message);
    error_count++;
    messages++;
    if (messages <= MAX_MESSAGES) $error("%s: cycle %0d: %s", NAME, cycle, message);
  endfunction

  function automatic limits_t reset_limits();
    limits_t value;
    value.read_quota = 16;
    value.write_quota = 8;
    value.bucket_enable = 1'b0;
    value.rate = 0;
    value.depth = 0;
    return value;
  endfunction

  function automatic int min_int(input int a, input int b);
    return a < b ? a : b;
  endfunction

  function automatic int max_int(input int a, input int b);
    return a > b ? a : b;
  endfunction

  function automatic longint max_long(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  // Bounds over the active copy and, while a commit may load, the shadow copy
  function automatic void update_bounds(input int ctx);
    upper_read[ctx]  = min_int(active[ctx].read_quota, READ_LIMIT);
    upper_write[ctx] = min_int(active[ctx].write_quota, WRITE_LIMIT);
    upper_rate[ctx]  = active[ctx].rate;
    upper_depth[ctx] = active[ctx].depth;
    bucket_sure[ctx] = active[ctx].bucket_enable;
    if (pending[ctx]) begin
      upper_read[ctx]  = max_int(upper_read[ctx], min_int(shadow[ctx].read_quota, READ_LIMIT));
      upper_write[ctx] = max_int(upper_write[ctx], min_int(shadow[ctx].write_quota, WRITE_LIMIT));
      upper_rate[ctx]  = max_long(upper_rate[ctx], shadow[ctx].rate);
      upper_depth[ctx] = max_long(upper_depth[ctx], shadow[ctx].depth);
      bucket_sure[ctx] = bucket_sure[ctx] && shadow[ctx].bucket_enable;
    end
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] value = old;
    for (int i = 0; i < 4; i++) if (strobe[i]) value[i*8+:8] = data[i*8+:8];
    return value;
  endfunction

  // Register writes
  function automatic void apb_write(input int ctx, input logic [7:0] offset,
                                    input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] word;
    case (offset)
      OFFSET_CLASS: begin
        word = merge({30'd0, shadow[ctx].bucket_enable, 1'b0}, data, strobe);
        shadow[ctx].bucket_enable = word[1];
      end
      OFFSET_QUOTA: begin
        word = merge({11'd0, 5'(shadow[ctx].write_quota), 10'd0, 6'(shadow[ctx].read_quota)}, data,
                     strobe);
        shadow[ctx].read_quota  = int'(word[5:0]);
        shadow[ctx].write_quota = int'(word[20:16]);
      end
      OFFSET_RATE: begin
        word = merge(32'(shadow[ctx].rate), data, strobe);
        shadow[ctx].rate = longint'(word[15:0]);
      end
      OFFSET_DEPTH: begin
        word = merge(32'(shadow[ctx].depth), data, strobe);
        shadow[ctx].depth = longint'(word[23:0]);
      end
      OFFSET_CONTROL: begin
        if (strobe[0] && data[3]) begin
          // A second COMMIT may follow a load that we cannot see, so the wait is taken from it
          pending[ctx] = 1'b1;
          load_by[ctx] = cycle + COMMIT_WAIT + LOAD_SLACK;
        end
        if (strobe[0] && data[2]) begin
          active[ctx]  = shadow[ctx];
          pending[ctx] = 1'b0;
        end
      end
      default: ;
    endcase
    update_bounds(ctx);
  endfunction

  function automatic void clear_state();
    for (int c = 0; c < NUM_CTX; c++) begin
      shadow[c] = reset_limits();
      active[c] = reset_limits();
      pending[c] = 1'b0;
      ctx_reads[c] = 0;
      ctx_writes[c] = 0;
      bucket_level[c] = 0;
      bucket_lowest[c] = 0;
      bucket_on[c] = 1'b0;
      update_bounds(c);
    end
    for (int i = 0; i < 64; i++) begin
      read_lens[i].delete();
      read_beats[i]  = 0;
      write_count[i] = 0;
    end
    for (int i = 0; i < HISTORY; i++) boost_history[i] = '0;
    boost_r = '0;
    for (int c = 0; c < NUM_CTX; c++) tokens[c] = 0;
  endfunction

  function automatic longint excess_bound(input int unit, input int ctx);
    int bursts = LEFTOVER_BURSTS[unit];
    if (episode_ran[unit][ctx]) bursts = episode_stream[unit][ctx] ? STREAM_BURSTS : RUNNING_BURSTS[unit];
    return longint'(bursts) * BURST_BYTES;
  endfunction

  // A boosted burst past an empty bucket or a full quota counts against the boost it came under
  function automatic void count_excess(input int unit, input int ctx, input longint bytes,
                                       input bit is_write, input bit over_quota);
    longint limit;
    bit empty = bucket_sure[ctx] && tokens[ctx] < 0;
    if (!empty && !over_quota) return;
    episode_excess[unit][ctx] += bytes;
    if (is_write) episode_write_excess[unit][ctx] += bytes;
    limit = excess_bound(unit, ctx);
    if (episode_excess[unit][ctx] > most_excess[unit]) begin
      most_excess[unit] = episode_excess[unit][ctx];
      most_excess_bound[unit] = limit;
      most_excess_ctx[unit] = ctx;
    end
    if (episode_excess[unit][ctx] > limit && !episode_failed[unit][ctx]) begin
      episode_failed[unit][ctx] = 1'b1;
      report($sformatf(
             "context %0d: boosted bursts on the %s unit moved %0d bytes (%0d of them written) past its bucket or quota in the boost that rose at cycle %0d, bound %0d (%s)",
             ctx, UNIT_NAMES[unit], episode_excess[unit][ctx], episode_write_excess[unit][ctx],
             episode_rise[unit][ctx], limit, episode_ran[unit][ctx] ? "a segment ran boosted" : "leftovers"));
    end
  endfunction

  function automatic void track_episodes();
    logic [NUM_UNITS-1:0][NUM_CTX-1:0] now = boost_now();
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (now[u][c] && !boost_r[u][c]) begin
          episodes++;
          episode_rise[u][c] = cycle;
          episode_excess[u][c] = 0;
          episode_write_excess[u][c] = 0;
          episode_failed[u][c] = 1'b0;
          episode_ran[u][c] = 1'b0;
          episode_stream[u][c] = 1'b0;
        end
        if (now[u][c] && asw_tb_probe_pkg::sched_visible && asw_tb_probe_pkg::running[u][c]) begin
          episode_ran[u][c] = 1'b1;
          if (u == 3 && asw_tb_probe_pkg::stream_job[c]) episode_stream[u][c] = 1'b1;
        end
      end
    end
    boost_r = now;
  endfunction

  function automatic logic [NUM_UNITS-1:0][NUM_CTX-1:0] boost_now();
    if (!asw_tb_probe_pkg::boost_visible) return '0;
    return asw_tb_probe_pkg::boost;
  endfunction

  // First cycle in which the burst handshaken now can have been granted
  function automatic longint unsigned grant_floor(input longint unsigned run_start);
    longint unsigned floor = run_start > GRANT_STAGES ? run_start - GRANT_STAGES : 0;
    if (cycle - floor >= HISTORY) begin
      window_clamps++;
      floor = cycle - HISTORY + 1;
    end
    return floor;
  endfunction

  // 2 when the boost was high through the range, 1 when it changed, 0 when it stayed low
  function automatic int boost_in(input longint unsigned floor, input int unit, input int ctx);
    int high = 0;
    int low = 0;
    if (unit == NO_UNIT) return 0;
    for (longint unsigned t = floor; t < cycle; t++) begin
      if (boost_history[t%HISTORY][unit][ctx]) high++;
      else low++;
    end
    if (high == 0) return 0;
    return low == 0 ? 2 : 1;
  endfunction

  function automatic int quota_in(input longint unsigned floor, input int ctx, input bit is_write);
    int most = 0;
    for (longint unsigned t = floor; t < cycle; t++) begin
      most = max_int(most, is_write ? int'(write_quota_history[t%HISTORY][ctx]) :
                                      int'(read_quota_history[t%HISTORY][ctx]));
    end
    return most;
  endfunction

  function automatic void check_burst(input bit is_write, input logic [5:0] id,
                                      input logic [7:0] len, input longint unsigned run_start);
    int ctx = int'(id[5:3]);
    int stream = int'(id[2:0]);
    int unit = is_write ? asw_tb_probe_pkg::write_unit(stream) : asw_tb_probe_pkg::read_unit(stream);
    longint unsigned floor = grant_floor(run_start);
    int boosted;
    int quota;
    int count = is_write ? ctx_writes[ctx] : ctx_reads[ctx];
    string kind = is_write ? "write" : "read";

    // The boost probe shows four units, so the depth unit's write stream counts as unboosted
    if (unit >= NUM_UNITS) unit = NO_UNIT;

    // Without the probe a best-effort context may always be boosted, so only the global limits hold
    if (asw_tb_probe_pkg::boost_visible) boosted = boost_in(floor, unit, ctx);
    else boosted = unit == NO_UNIT ? 0 : 1;
    if (boosted == 2) boosted_bursts++;
    if (boosted == 1) mixed_bursts++;

    quota = quota_in(floor, ctx, is_write);
    if (boosted == 2) count_excess(unit, ctx, longint'(len) * 32 + 32, is_write, count + 1 > quota);
    if (boosted == 0 && count + 1 > quota) begin
      report($sformatf(
             "%s id %h: context %0d has %0d %ss outstanding with this one, quota %0d, not boosted on unit %0d",
             kind, id, ctx, count + 1, kind, quota, unit));
    end

    if (boosted == 0) bucket_bytes[ctx] += longint'(len) * 32 + 32;
  endfunction

  function automatic void bucket_step(input int ctx, input longint moved);
    longint full = 256 * upper_depth[ctx];
    tokens[ctx] = !bucket_sure[ctx] || !bucket_on[ctx] ? full :
        (tokens[ctx] + upper_rate[ctx] < full ? tokens[ctx] + upper_rate[ctx] : full);
    tokens[ctx] -= 256 * moved;
    if (!bucket_sure[ctx]) begin
      bucket_level[ctx]  = 0;
      bucket_lowest[ctx] = 0;
      bucket_on[ctx]     = 1'b0;
      return;
    end

    // An enabled bucket starts full, so the first run is held to the depth it starts with
    if (!bucket_on[ctx]) bucket_floor[ctx] = 256 * upper_depth[ctx];
    bucket_on[ctx]   = 1'b1;
    bucket_seen[ctx] = 1'b1;
    bucket_level[ctx] += 256 * moved - upper_rate[ctx];
    bucket_worst[ctx] = max_long(bucket_worst[ctx], bucket_level[ctx] - bucket_lowest[ctx]);
    if (bucket_level[ctx] - bucket_floor[ctx] > bucket_excess[ctx]) begin
      bucket_excess[ctx] = bucket_level[ctx] - bucket_floor[ctx];
      if (bucket_excess[ctx] > 256 * BUCKET_SLACK && !bucket_failed[ctx]) begin
        bucket_failed[ctx] = 1'b1;
        report($sformatf(
               "context %0d: unboosted bursts %0d bytes above the bucket rate and the depth at the start of the run, limit %0d (depth %0d, rate %0d now)",
               ctx, (bucket_excess[ctx] + 255) / 256, BUCKET_SLACK, upper_depth[ctx],
               upper_rate[ctx]));
      end
    end
    if (bucket_level[ctx] < bucket_lowest[ctx]) bucket_lowest[ctx] = bucket_level[ctx];
    if (bucket_level[ctx] + 256 * upper_depth[ctx] < bucket_floor[ctx])
      bucket_floor[ctx] = bucket_level[ctx] + 256 * upper_depth[ctx];
  endfunction

  // Figures for the log
  function automatic void summary();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!bucket_seen[c]) continue;
      $display("BYTES %s ctx%0d bucket_burst=%0d above_depth=%0d limit=%0d", NAME, c,
               (bucket_worst[c] + 255) / 256, (bucket_excess[c] + 255) / 256, BUCKET_SLACK);
    end
    if (asw_tb_probe_pkg::boost_visible && episodes != 0) begin
      $display("BYTES %s boost_excess pyramid=%0d/%0d flow=%0d/%0d scatter=%0d/%0d warp=%0d/%0d boosts=%0d",
               NAME, most_excess[0], most_excess_bound[0], most_excess[1], most_excess_bound[1],
               most_excess[2], most_excess_bound[2], most_excess[3], most_excess_bound[3], episodes);
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (most_excess[u] != 0)
          $display("%s: most bytes past the bucket or quota in one boost on the %s unit: %0d by context %0d, bound %0d",
                   NAME, UNIT_NAMES[u], most_excess[u], most_excess_ctx[u], most_excess_bound[u]);
      end
    end
    $display("%s: %0d bursts boosted, %0d at a boost edge, %0d grant ranges cut to %0d cycles%s",
             NAME, boosted_bursts, mixed_bursts, window_clamps, HISTORY,
             asw_tb_probe_pkg::boost_visible ? "" :
             ", no boost probe: best-effort quotas checked at the global limits only");
  endfunction

  function automatic void step();
    int ctx;

    // Register writes in their access phase
    if (i_psel && i_penable && i_pready && !i_pslverr && i_pwrite && i_paddr >= 16'h0100 &&
        i_paddr < 16'h0900)
      apb_write(int'(i_paddr[11:8]) - 1, i_paddr[7:0], i_pwdata, i_pstrb);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (pending[c] && cycle >= load_by[c]) begin
        active[c]  = shadow[c];
        pending[c] = 1'b0;
        update_bounds(c);
      end
      read_quota_history[cycle%HISTORY][c]  = 8'(upper_read[c]);
      write_quota_history[cycle%HISTORY][c] = 8'(upper_write[c]);
    end

    // Responses retire before new bursts are counted
    if (i_rvalid && i_rready && read_lens[i_rid].size() > 0) begin
      if (read_beats[i_rid] == read_lens[i_rid][0]) begin
        void'(read_lens[i_rid].pop_front());
        read_beats[i_rid] = 0;
        ctx_reads[i_rid[5:3]]--;
      end else begin
        read_beats[i_rid]++;
      end
    end
    if (i_bvalid && i_bready && write_count[i_bid] > 0) begin
      write_count[i_bid]--;
      ctx_writes[i_bid[5:3]]--;
    end

    // Busy runs of the address channels
    if (i_arvalid && ar_idle > BUSY_GAP) ar_run_start = cycle;
    ar_idle = i_arvalid ? 0 : ar_idle + 1;
    if (i_awvalid && aw_idle > BUSY_GAP) aw_run_start = cycle;
    aw_idle = i_awvalid ? 0 : aw_idle + 1;

    for (int c = 0; c < NUM_CTX; c++) bucket_bytes[c] = 0;
    if (asw_tb_probe_pkg::boost_visible) track_episodes();
    if (i_arvalid && i_arready) begin
      check_burst(1'b0, i_arid, i_arlen, ar_run_start);
      ctx = int'(i_arid[5:3]);
      ctx_reads[ctx]++;
      read_lens[i_arid].push_back(int'(i_arlen));
    end
    if (i_awvalid && i_awready) begin
      check_burst(1'b1, i_awid, i_awlen, aw_run_start);
      ctx = int'(i_awid[5:3]);
      ctx_writes[ctx]++;
      write_count[i_awid]++;
    end
    for (int c = 0; c < NUM_CTX; c++) bucket_step(c, bucket_bytes[c]);

    boost_history[cycle%HISTORY] = boost_now();
  endfunction

  initial begin
    for (int c = 0; c < NUM_CTX; c++) begin
      bucket_worst[c]  = 0;
      bucket_excess[c] = 0;
      bucket_failed[c] = 1'b0;
      bucket_seen[c]   = 1'b0;
      bucket_bytes[c]  = 0;
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      most_excess[u] = 0;
      most_excess_bound[u] = 0;
      most_excess_ctx[u] = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        episode_excess[u][c] = 0;
        episode_write_excess[u][c] = 0;
        episode_rise[u][c] = 0;
        episode_failed[u][c] = 1'b0;
        episode_ran[u][c] = 1'b0;
        episode_stream[u][c] = 1'b0;
      end
    end
    clear_state();
    forever begin
      @(posedge i_clk);
      cycle++;
      if (!i_rst_n) begin
        clear_state();
        boost_history[cycle%HISTORY] = '0;
        continue;
      end
      step();
    end
  end

endmodule
