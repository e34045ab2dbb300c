// Scheduler unit testbench

// The model and the stubs are behavioural code that updates its own state in
// order within a clock edge, and the scenarios and the random driver take turns
// at the same inputs. Loop indices are ints of which only the low bits index.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
module tb_asw_sched;
  import asw_pkg::*;
  import asw_seg_pkg::*;

  localparam int UNITS = NUM_UNITS;
  localparam int CTXS = NUM_CTX;
  localparam int HIST = 40;
  localparam int SNAPSHOT_AGE = 9;
  localparam int DECISION_AGE = 3;
  localparam int START_BOUND = 26;
  localparam int DONE_BOUND = 80;
  localparam int BUSY_SLACK = 2;
  localparam int CHANNELS = 4;
  localparam int MISS_LATENCY = 9;
  localparam int EARLIEST_START = 12;
  localparam int TURN_CYCLES = 4096;
  localparam int TURN_SLACK = 40;
  localparam int GIVE_UP_CYCLES = 1024;
  localparam int STUCK_SLACK = 4;
  localparam int SETTLE_AT = 10;
  localparam int BE_START_BOUND = 12 + 66 + 16;
  localparam longint RESET_BOUND = 64'd65536;

  // Clock, reset and time
  logic   clk;
  logic   rst_n;
  longint cycle;
  time_t  time_base;
  time_t  now_time;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Scheduler ports
  job_info_t     [   UNITS-1:0][CTXS-1:0]      job_info;
  ctx_cfg_t      [    CTXS-1:0]                ctx_cfg;
  logic          [        23:0]                drr_quantum;
  logic          [        23:0]                flow_quantum;
  logic          [    CTXS-1:0]                stop;
  logic          [    CTXS-1:0][    31:0]      ctx_bytes;
  logic          [CHANNELS-1:0]                stream_grant;
  logic          [    CTXS-1:0]                cfg_load;
  logic          [   UNITS-1:0]                start_valid;
  logic          [   UNITS-1:0]                start_ready;
  seg_start_t    [   UNITS-1:0]                start;
  logic          [   UNITS-1:0]                preempt;
  logic          [   UNITS-1:0]                release_valid;
  seg_release_t  [   UNITS-1:0]                release_info;
  logic          [   UNITS-1:0]                complete_valid;
  seg_complete_t [   UNITS-1:0]                complete;
  logic          [   UNITS-1:0][CTXS-1:0]      unit_boost;
  logic          [    CTXS-1:0]                boost;
  logic                                        job_done_valid;
  job_done_t                                   job_done;
  logic                                        miss_valid;
  ctx_t                                        miss_ctx;
  logic          [    CTXS-1:0]                unit_busy;
  logic          [   UNITS-1:0][CTXS-1:0]      stream_job;
  logic          [   UNITS-1:0][CTXS-1:0][7:0] bytes_step;
  logic          [   UNITS-1:0][CTXS-1:0]      stub_draining;
  logic          [    CTXS-1:0]                drain_force;
  logic          [    CTXS-1:0]                flow_held;
  logic          [   UNITS-1:0][CTXS-1:0]      ctx_draining;
  logic          [   UNITS-1:0]                give_up;
  logic          [   UNITS-1:0][CTXS-1:0]      give_up_ctx;
  logic          [   UNITS-1:0][CTXS-1:0]      unit_waiting;
  logic          [   UNITS-1:0][CTXS-1:0]      unit_issued;
  logic          [    CTXS-1:0]                ctx_blocked;
  logic          [    CTXS-1:0][    31:0]      flow_bytes;
  logic          [    CTXS-1:0]                ctx_stall;

  // A forced drain holds on every unit
  always_comb begin
    for (int u = 0; u < UNITS; u++) ctx_draining[u] = stub_draining[u] | drain_force;
  end

  // Boost of a context on any unit
  always_comb begin
    boost = '0;
    for (int u = 0; u < UNITS; u++) boost |= unit_boost[u];
  end

  asw_sched #(
      .VARIANT(VARIANT_MV)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_time          (now_time),
      .i_job_info      (job_info),
      .i_ctx_cfg       (ctx_cfg),
      .i_drr_quantum   (drr_quantum),
      .i_flow_quantum  (flow_quantum),
      .i_stop          (stop),
      .i_ctx_bytes     (ctx_bytes),
      .o_cfg_load      (cfg_load),
      .o_start_valid   (start_valid),
      .i_start_ready   (start_ready),
      .o_start         (start),
      .o_preempt       (preempt),
      .o_give_up       (give_up),
      .o_give_up_ctx   (give_up_ctx),
      .i_release_valid (release_valid),
      .i_release       (release_info),
      .i_complete_valid(complete_valid),
      .i_complete      (complete),
      .i_ctx_draining  (ctx_draining),
      .i_unit_waiting  (unit_waiting),
      .i_unit_issued   (unit_issued),
      .i_ctx_blocked   (ctx_blocked),
      .i_flow_bytes    (flow_bytes),
      .i_flow_held     (flow_held),
      .o_boost         (unit_boost),
      .o_job_done_valid(job_done_valid),
      .o_job_done      (job_done),
      .o_miss_valid    (miss_valid),
      .o_miss_ctx      (miss_ctx),
      .o_unit_busy     (unit_busy),
      .i_stream_grant  (stream_grant)
  );

  for (genvar u = 0; u < UNITS; u++) begin : g_stub
    always_comb begin
      for (int c = 0; c < CTXS; c++) begin
        stream_job[u][c] = job_info[u][c].to_stream;
      end
    end

    asw_sched_tb_unit #(
        .UNIT(u)
    ) u_stub (
        .clk           (clk),
        .rst_n         (rst_n),
        .start_valid   (start_valid[u]),
        .start_ready   (start_ready[u]),
        .start         (start[u]),
        .preempt       (preempt[u]),
        .give_up       (give_up[u]),
        .release_valid (release_valid[u]),
        .release_info  (release_info[u]),
        .complete_valid(complete_valid[u]),
        .complete      (complete[u]),
        .stop          (stop),
        .stream_job    (stream_job[u]),
        .stall         (ctx_stall),
        .bytes_step    (bytes_step[u]),
        .draining      (stub_draining[u]),
        .waiting       (unit_waiting[u]),
        .issued        (unit_issued[u])
    );
  end

  // Test knobs
  string test_name;
  int seed;
  longint max_cycles;
  int run_cycles;
  bit job_enable[UNITS][CTXS];
  bit generating;
  int gap_max;
  int seg_min[UNITS];
  int seg_max[UNITS];
  int slack_min;
  int dl_seg_max;
  int slack_max;
  int tie_step;
  bit spread_parts;
  int interval_max;
  int stream_per_mille;
  int grant_per_mille;
  int stop_per_million;
  bit check_drr;
  bit debug;
  bit drain_by_stop;
  bit stop_hold[CTXS];

  // Model of the scheduler's bookkeeping
  bit m_open[UNITS][CTXS];
  int m_next[UNITS][CTXS];
  bit m_susp[UNITS][CTXS];
  int m_rp[UNITS][CTXS];
  int m_outstanding[UNITS][CTXS];
  bit m_ended[UNITS][CTXS];
  bit m_error[UNITS][CTXS];
  bit m_last_done[UNITS][CTXS];
  bit m_wait_low[UNITS][CTXS];
  bit m_expect_done[UNITS][CTXS];
  bit m_err_must[UNITS][CTXS];
  bit m_err_may[UNITS][CTXS];
  longint m_expect_since[UNITS][CTXS];
  bit m_running[UNITS];
  ctx_t m_run_ctx[UNITS];
  bit m_run_be[UNITS];
  bit m_run_stream[UNITS];
  longint m_run_accept[UNITS];
  bit m_offer[UNITS];
  bit m_holder_valid[UNITS];
  ctx_t m_holder[UNITS];
  longint m_release_at[UNITS];
  int m_turn[UNITS];
  bit m_lock_dropped[UNITS];
  bit m_skip_valid[UNITS];
  int m_skip_ctx[UNITS];
  bit m_redo[UNITS][CTXS];
  longint m_turn_count[UNITS];
  logic [CTXS-1:0] m_owed[UNITS][CTXS];
  logic [CTXS-1:0] m_owed_unsure[UNITS];
  longint turns_taken[UNITS][CTXS];
  longint run_cycles_of[UNITS][CTXS];
  logic [31:0] m_flow_start;
  bit m_flow_turn;
  int m_stall[UNITS];
  int m_stall_prev[UNITS];
  longint stall_full_at[UNITS];
  longint give_up_at[UNITS];
  logic [UNITS-1:0] prev_give_up;
  longint give_up_rises[UNITS];
  longint given_up[UNITS];
  int m_stuck_for[UNITS];
  longint choice_checks;
  longint choice_open;

  // Shared deficit, mirrored register by register
  longint d_deficit[CTXS];
  longint d_bound[CTXS];
  longint d_gain[CTXS];
  longint d_charge[CTXS];
  logic [31:0] d_bytes_r[CTXS];
  logic [31:0] d_bytes_q[CTXS];
  bit d_class_r[CTXS];
  bit d_stop_r[CTXS];
  bit d_cleared_r[CTXS];
  bit d_credit[CTXS];
  longint d_quantum[4][CTXS];
  longint d_spacing;
  longint d_last_round;
  longint rounds;
  longint d_floor_hits;
  longint d_ceiling_hits;
  longint d_room[CTXS];
  longint d_scaled[CTXS];
  int d_shift[CTXS];
  longint d_order[CTXS];
  logic [CTXS-1:0] hist_credit[HIST];
  longint hist_room[HIST][CTXS];
  logic [CTXS-1:0] hist_dl[HIST][UNITS];
  logic [CTXS-1:0] hist_be[HIST][UNITS];
  time_t hist_deadline[HIST][UNITS][CTXS];
  logic [CTXS-1:0] prev_cfg_load;
  logic [UNITS-1:0] prev_preempt;
  logic [CTXS-1:0] stop_recent[3];
  int free_wait[UNITS];
  int busy_mismatch[CTXS];
  int gap_count[UNITS][CTXS];
  int grant_count[CHANNELS];
  longint bytes_moved[UNITS][CTXS];
  longint expected_miss[CTXS];
  longint observed_miss[CTXS];
  longint starts[UNITS];
  longint suspends;
  longint displacements;
  int resets;
  longint jobs_done;
  longint done_count[UNITS][CTXS];
  longint worst_block[UNITS];
  longint block_since[UNITS];
  bit m_hold_on[UNITS][CTXS];
  bit m_left[UNITS][CTXS];
  longint hold_cycles;
  int errors;

  task automatic fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
  endtask

  // Model rules
  function automatic bit has_work(int u, int c);
    return m_susp[u][c] || (m_next[u][c] < int'(job_info[u][c].num_segments));
  endfunction

  function automatic bit on_unit(int u, int c);
    return (m_running[u] && m_run_ctx[u] == ctx_t'(c)) || (m_offer[u] && start[u].ctx == ctx_t'(c));
  endfunction

  function automatic bit grant_ok(int u, int c);
    if (u != int'(UNIT_WARP) || !job_info[u][c].to_stream) return 1'b1;
    return stream_grant[job_info[u][c].channel];
  endfunction

  function automatic bit available(int u, int c);
    return job_info[u][c].valid && !stop[c] && !m_wait_low[u][c] && !m_expect_done[u][c] &&
        !m_ended[u][c] && has_work(u, c) && !on_unit(u, c) && grant_ok(u, c);
  endfunction

  function automatic bit lock_active(int u);
    int h;
    if (u != int'(UNIT_SCAT) || !m_holder_valid[u]) return 1'b0;
    h = int'(m_holder[u]);
    return m_open[u][h] && !m_ended[u][h] && has_work(u, h) && !stop[h] && !m_lock_dropped[u];
  endfunction

  function automatic bit is_deadline(int c);
    return ctx_cfg[c].deadline_class;
  endfunction

  function automatic time_t segment_deadline(int u, int c, int index);
    time_t offset;
    offset = (u == int'(UNIT_WARP)) ? time_t'(index) * time_t'(job_info[u][c].strip_interval) : '0;
    return job_info[u][c].deadline + offset;
  endfunction

  // Whether deadline candidate a must go before b on unit u, as the choice saw them
  function automatic bit goes_before(int u, int a, int b);
    longint diff;
    bit a_holds;
    bit b_holds;
    diff = longint'(hist_deadline[DECISION_AGE][u][a] - hist_deadline[DECISION_AGE][u][b]);
    a_holds = m_holder_valid[u] && m_holder[u] == ctx_t'(a);
    b_holds = m_holder_valid[u] && m_holder[u] == ctx_t'(b);
    if (diff < 0) return 1'b1;
    if (diff > 0) return 1'b0;
    if (a_holds) return 1'b1;
    if (b_holds) return 1'b0;
    return a < b;
  endfunction

  function automatic int weight_of(int c);
    return (ctx_cfg[c].weight == 0) ? 1 : int'(ctx_cfg[c].weight);
  endfunction

  // Refill quantum of the shared deficit, with its floor
  function automatic longint quantum(int c);
    longint base;
    base = (drr_quantum < 24'd256) ? 256 : longint'(drr_quantum);
    return base * longint'(weight_of(c));
  endfunction

  function automatic longint flow_turn_bytes(int c);
    return longint'(flow_quantum) * longint'(weight_of(c));
  endfunction

  // Best-effort choice of the rules, for one reading of the uncertain flags:
  // the holder, or else the least scaled room below D_MAX with credit, ties in
  // round-robin order from the turn pointer, leaving out every context whose
  // last turn ended by time while one that it owes a turn has credit
  function automatic int rule_choice(logic [CTXS-1:0] candidates, logic [CTXS-1:0] credit,
                                     longint room[CTXS], int turn, bit expired, bit flow_short,
                                     bit starved, logic [CTXS-1:0] owed[CTXS]);
    logic [CTXS-1:0] members;
    logic [CTXS-1:0] ready;
    bit pass_over;
    int choice;
    pass_over = expired && ((candidates & ~(CTXS'(1) << turn)) != '0);
    members   = candidates;
    if (pass_over) members[turn] = 1'b0;
    if (!starved && candidates[turn] && !expired && (credit[turn] || flow_short)) return turn;
    ready  = members & credit;
    choice = -1;
    for (int step = 1; step <= CTXS; step++) begin
      int c;
      c = (turn + step) % CTXS;
      if (ready[c] && (owed[c] & ready) == '0 && (choice < 0 || room[c] < room[choice])) begin
        choice = c;
      end
    end
    return choice;
  endfunction

  // Whether a round-robin start of ctx c at decision cycle age k fits the rules.
  // A debt left by a turn that passed near its time limit is taken both ways.
  function automatic bit drr_fits(int u, int c, logic [CTXS-1:0] candidates,
                                  logic [CTXS-1:0] credit, longint room[CTXS], bit starved_may);
    int turn;
    bit expired_may;
    bit expired_must;
    bit short_may;
    bit short_must;
    longint limit;
    turn = m_turn[u];
    limit = longint'(weight_of(turn)) * TURN_CYCLES;
    expired_must = m_turn_count[u] >= limit + 2;
    expired_may = m_turn_count[u] >= limit - 2;
    short_may = 0;
    short_must = 0;
    if (u == int'(UNIT_FLOW)) begin
      longint moved;
      moved = longint'(flow_bytes[turn] - m_flow_start);
      short_must = m_flow_turn && moved < flow_turn_bytes(turn);
      short_may = short_must;
    end
    for (int mask = 0; mask < (1 << CTXS); mask++) begin
      logic [CTXS-1:0] owed[CTXS];
      if ((CTXS'(mask) & ~m_owed_unsure[u]) != '0) continue;
      for (int o = 0; o < CTXS; o++) begin
        owed[o] = (m_owed_unsure[u][o] && !mask[o]) ? '0 : m_owed[u][o];
      end
      for (int e = 0; e < 2; e++) begin
        for (int f = 0; f < 2; f++) begin
          for (int v = 0; v < 2; v++) begin
            if (e == 1 && !expired_may || e == 0 && expired_must) continue;
            if (f == 1 && !short_may || f == 0 && short_must) continue;
            if (v == 1 && !starved_may) continue;
            if (rule_choice(
                    candidates, credit, room, turn, e == 1, f == 1, v == 1, owed
                ) == c) begin
              return 1;
            end
          end
        end
      end
    end
    return 0;
  endfunction

  // Start offered: legality, order and choice rules
  task automatic check_start(int u);
    int c;
    c = int'(start[u].ctx);
    starts[u]++;
    if (cycle - m_release_at[u] < longint'(EARLIEST_START)) begin
      fail($sformatf(
           "unit %0d: start offered %0d cycles after the release", u, cycle - m_release_at[u]));
    end
    if (!prev_cfg_load[c]) fail($sformatf("unit %0d: start of ctx %0d without cfg_load", u, c));
    if (!(hist_dl[DECISION_AGE][u][c] || hist_be[DECISION_AGE][u][c])) begin
      fail($sformatf("unit %0d: ctx %0d started but was no candidate", u, c));
    end
    if (int'(start[u].index) != m_next[u][c]) begin
      fail($sformatf(
           "unit %0d: ctx %0d started index %0d, expected %0d", u, c, start[u].index, m_next[u][c]
           ));
    end
    if (start[u].resume != m_susp[u][c]) begin
      fail($sformatf(
           "unit %0d: ctx %0d resume flag %0b, expected %0b", u, c, start[u].resume, m_susp[u][c]));
    end
    if (m_susp[u][c] && int'(start[u].resume_point) != m_rp[u][c]) begin
      fail($sformatf(
           "unit %0d: ctx %0d resume point %0d, expected %0d",
           u,
           c,
           start[u].resume_point,
           m_rp[u][c]
           ));
    end

    if (hist_dl[DECISION_AGE][u][c]) begin
      // Earliest deadline among those the snapshot must have held. A context
      // stopped in the cycle of the choice has left it, so the window runs up to
      // the cycle after the choice.
      for (int o = 0; o < CTXS; o++) begin
        bit steady;
        steady = (o != c);
        for (int h = DECISION_AGE - 2; h <= SNAPSHOT_AGE; h++) begin
          steady &= hist_dl[h][u][o];
        end
        if (steady && goes_before(u, o, c)) begin
          fail($sformatf(
               "unit %0d: ctx %0d (deadline %0h) started before ctx %0d (deadline %0h)",
               u,
               c,
               hist_deadline[DECISION_AGE][u][c],
               o,
               hist_deadline[DECISION_AGE][u][o]
               ));
        end
      end
    end else begin
      if (hist_dl[DECISION_AGE][u] != '0) begin
        fail($sformatf("unit %0d: best-effort ctx %0d started while deadline work waited", u, c));
      end
      if (!lock_active(u)) begin
        logic [CTXS-1:0] candidates;
        logic [CTXS-1:0] credit;
        longint room[CTXS];
        bit starved_may;
        longint first;
        // Credit comes from the deficits of the cycle before the choice, and the
        // order from the room below D_MAX three cycles before it
        candidates = hist_be[DECISION_AGE][u];
        credit = hist_credit[DECISION_AGE-1];
        room = hist_room[DECISION_AGE-1];
        // The choice waited for refill rounds if, in an earlier cycle of its
        // settled wait, no candidate other than the holder had credit
        first = m_release_at[u] + SETTLE_AT;
        starved_may = (cycle - first) > longint'(HIST - 8);
        for (longint j = first; j <= cycle - DECISION_AGE; j++) begin
          int age;
          age = int'(cycle - j);
          if (age + 1 < HIST && age >= DECISION_AGE && hist_dl[age+1][u] == '0 &&
              hist_be[age+1][u] != '0 &&
              ((hist_be[age+1][u] & hist_credit[age] & ~(CTXS'(1) << m_turn[u])) == '0)) begin
            starved_may = 1;
          end
        end
        if (check_drr) begin
          choice_checks++;
          if (!drr_fits(u, c, candidates, credit, room, starved_may)) begin
            fail($sformatf("unit %0d: best-effort choice of ctx %0d against the rules", u, c));
            if (debug) begin
              $display("  turn %0d count %0d starved %0b", m_turn[u], m_turn_count[u], starved_may);
              for (int o = 0; o < CTXS; o++) begin
                $display("  ctx %0d member %0b credit %0b room %0d", o, candidates[o], credit[o],
                         room[o]);
              end
            end
          end
        end
        // A turn that passes on after its time limit owes the others a turn
        for (int o = 0; o < CTXS; o++) m_owed[u][o][c] = 1'b0;
        m_owed[u][c] = '0;
        m_owed_unsure[u][c] = 1'b0;
        if (c != m_turn[u]) begin
          longint turn_limit;
          int h;
          h = m_turn[u];
          turn_limit = longint'(weight_of(h)) * TURN_CYCLES;
          if (m_turn_count[u] >= turn_limit - 2) begin
            m_owed[u][h] = ~((CTXS'(1) << h) | (CTXS'(1) << c));
            m_owed_unsure[u][h] = m_turn_count[u] < turn_limit + 2;
          end
          turns_taken[u][c]++;
          m_turn_count[u] = 0;
          if (u == int'(UNIT_FLOW)) begin
            m_flow_start = flow_bytes[c];
            m_flow_turn  = 1;
          end
        end
        m_turn[u] = c;
      end
    end
  endtask

  // Shared deficit, one clamp of the sum a cycle, compared with the design.
  // Called at every edge, reset included, with the values of the cycle that
  // ends there.
  task automatic deficit_cycle();
    bit accept;
    longint quantum_now[CTXS];
    for (int h = HIST - 1; h > 0; h--) begin
      hist_credit[h] = hist_credit[h-1];
      hist_room[h]   = hist_room[h-1];
    end
    for (int c = 0; c < CTXS; c++) begin
      hist_credit[0][c] = d_credit[c];
      hist_room[0][c]   = d_order[c];
    end
    for (int c = 0; c < CTXS; c++) quantum_now[c] = quantum(c);
    accept = dut.u_deficit.round_accept;

    if (!rst_n) begin
      for (int c = 0; c < CTXS; c++) begin
        d_deficit[c] = 0;
        d_bound[c] = RESET_BOUND;
        d_gain[c] = 0;
        d_charge[c] = 0;
        d_bytes_r[c] = ctx_bytes[c];
        d_bytes_q[c] = ctx_bytes[c];
        d_class_r[c] = 0;
        d_stop_r[c] = 0;
        d_cleared_r[c] = 0;
        d_credit[c] = 0;
        d_shift[c] = 0;
        d_room[c] = RESET_BOUND;
        d_scaled[c] = RESET_BOUND;
        d_order[c] = RESET_BOUND;
      end
      d_spacing = 0;
    end else begin
      // The design's state in this cycle
      for (int c = 0; c < CTXS; c++) begin
        if ($signed(dut.u_deficit.deficit_r[c]) !== d_deficit[c]) begin
          fail($sformatf(
               "deficit of ctx %0d is %0d, model %0d",
               c,
               $signed(
                   dut.u_deficit.deficit_r[c]
               ),
               d_deficit[c]
               ));
          d_deficit[c] = $signed(dut.u_deficit.deficit_r[c]);
        end
        if (dut.u_deficit.o_credit[c] !== d_credit[c]) begin
          fail($sformatf(
               "credit of ctx %0d is %0b, model %0b", c, dut.u_deficit.o_credit[c], d_credit[c]));
        end
        for (int o = 0; o < CTXS; o++) begin
          if (dut.u_deficit.o_ahead[c][o] !== (d_order[c] < d_order[o]) ||
              dut.u_deficit.o_equal[c][o] !== (d_order[c] == d_order[o])) begin
            fail($sformatf(
                 "order of ctx %0d and %0d is ahead %0b equal %0b, model %0d and %0d",
                 c,
                 o,
                 dut.u_deficit.o_ahead[c][o],
                 dut.u_deficit.o_equal[c][o],
                 d_order[c],
                 d_order[o]
                 ));
          end
        end
      end

      // Rounds: asked for by a unit whose choice found no member with credit
      if (accept) begin
        bit asked;
        asked = 0;
        if (d_spacing != 0) fail("refill rounds closer than 4 cycles");
        for (int u = 0; u < UNITS; u++) begin
          logic [CTXS-1:0] others;
          others = hist_be[0][u] & ~(CTXS'(1) << m_turn[u]);
          if (!m_running[u] && !m_offer[u] && !start_valid[u] && hist_be[0][u] != '0 &&
              hist_dl[0][u] == '0 && (others & hist_credit[0]) == '0) begin
            asked = 1;
          end
        end
        if (!asked) fail("refill round that no unit's choice asked for");
        rounds++;
        d_last_round = cycle;
      end
      if ($isunknown(dut.u_deficit.round_accept)) fail("refill round request unknown");

      // Next state
      for (int c = 0; c < CTXS; c++) begin
        longint sum;
        longint next;
        d_order[c] = d_scaled[c];
        d_scaled[c] = d_room[c] >>> d_shift[c];
        d_room[c] = d_bound[c] - d_deficit[c];
        d_shift[c] = $clog2(weight_of(c) + 1) - 1;
        sum = d_deficit[c] + d_gain[c] - d_charge[c];
        if (sum > d_bound[c]) begin
          next = d_bound[c];
          d_ceiling_hits++;
        end else if (sum < -d_bound[c]) begin
          next = -d_bound[c];
          d_floor_hits++;
        end else begin
          next = sum;
        end
        d_credit[c] = d_deficit[c] > 0;
        d_deficit[c] = (d_class_r[c] || d_cleared_r[c]) ? 0 : next;
        d_charge[c] = longint'(32'(d_bytes_r[c] - d_bytes_q[c]));
        d_bytes_q[c] = d_bytes_r[c];
        d_bytes_r[c] = ctx_bytes[c];
        d_gain[c] = (accept && !is_deadline(c) && !stop[c]) ? d_quantum[3][c] : 0;
        if (accept) d_bound[c] = d_quantum[3][c] * 16;
        d_cleared_r[c] = d_stop_r[c] && !stop[c];
        d_stop_r[c] = stop[c];
        d_class_r[c] = is_deadline(c);
      end
      if (accept) d_spacing = 3;
      else if (d_spacing != 0) d_spacing--;
    end
    // The quanta reach the deficit four cycles after the registers
    for (int c = 0; c < CTXS; c++) begin
      d_quantum[3][c] = d_quantum[2][c];
      d_quantum[2][c] = d_quantum[1][c];
      d_quantum[1][c] = d_quantum[0][c];
      d_quantum[0][c] = quantum_now[c];
    end
  endtask

  // Per-cycle model update and checks
  task automatic model_cycle();
    logic [CTXS-1:0] dl_now[UNITS];
    logic [CTXS-1:0] be_now[UNITS];
    bit model_busy[CTXS];
    bit was_running[UNITS];
    ctx_t was_ctx[UNITS];
    bit was_blocked[CTXS];
    logic [CTXS-1:0] was_stop_drain[UNITS];
    bit was_give_up[UNITS];
    bit was_offer_waits[UNITS];

    for (int u = 0; u < UNITS; u++) begin
      was_running[u] = m_running[u];
      was_ctx[u] = m_run_ctx[u];
      was_give_up[u] = give_up[u];
      was_offer_waits[u] = start_valid[u] && !start_ready[u];
      for (int c = 0; c < CTXS; c++) begin
        was_stop_drain[u][c] = stop[c] &&
            (ctx_draining[u][c] || m_open[u][c] || m_expect_done[u][c] || on_unit(u, c));
      end
    end
    for (int c = 0; c < CTXS; c++) was_blocked[c] = ctx_blocked[c] || flow_held[c];

    // Candidates of this cycle
    for (int u = 0; u < UNITS; u++) begin
      bit lock;
      int h;
      lock = lock_active(u);
      h = int'(m_holder[u]);
      for (int c = 0; c < CTXS; c++) begin
        bit avail;
        avail = available(u, c);
        dl_now[u][c] = avail && is_deadline(c) && !(lock && c != h && is_deadline(h));
        be_now[u][c] = avail && !is_deadline(c) && !(lock && c != h) &&
            !(u == int'(UNIT_FLOW) && flow_held[c]);
      end
      // A given-up scatter job sits out the next choice while another waits
      if (m_skip_valid[u] && (be_now[u] & ~(CTXS'(1) << m_skip_ctx[u])) != '0) begin
        be_now[u][m_skip_ctx[u]] = 1'b0;
      end
    end
    for (int h = HIST - 1; h > 0; h--) begin
      hist_dl[h] = hist_dl[h-1];
      hist_be[h] = hist_be[h-1];
    end
    hist_dl[0] = dl_now;
    hist_be[0] = be_now;
    for (int h = HIST - 1; h > 0; h--) hist_deadline[h] = hist_deadline[h-1];
    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < CTXS; c++) hist_deadline[0][u][c] = segment_deadline(u, c, m_next[u][c]);
    end
    for (int h = 2; h > 0; h--) stop_recent[h] = stop_recent[h-1];
    stop_recent[0] = stop;

    // Contested turn cycles and stalled cycles of the running segments
    for (int u = 0; u < UNITS; u++) begin
      int run;
      run = int'(m_run_ctx[u]);
      if (m_running[u]) run_cycles_of[u][run]++;
      if (u != int'(UNIT_SCAT) && m_running[u] && m_run_be[u] && hist_be[1][u] != '0 &&
          run == m_turn[u]) begin
        m_turn_count[u]++;
      end

      // Give-up: only for a best-effort memory segment stalled for 1,024
      // cycles, never as a deadline candidate waits, and a redo only while blocked
      if (give_up[u] != (give_up_ctx[u] != '0) ||
          (give_up[u] && give_up_ctx[u] != (CTXS'(1) << run))) begin
        fail($sformatf("unit %0d: give_up_ctx does not match the running context", u));
      end
      if (give_up[u] && !(m_running[u] && m_run_be[u] && !m_run_stream[u])) begin
        fail($sformatf("unit %0d: give_up without a best-effort memory segment", u));
      end
      if (give_up[u] && !prev_give_up[u]) begin
        give_up_rises[u]++;
        give_up_at[u] = cycle;
        if (m_stall_prev[u] < GIVE_UP_CYCLES) begin
          fail($sformatf("unit %0d: give_up after %0d stalled cycles", u, m_stall_prev[u]));
        end
        if (hist_dl[2][u] != '0) fail($sformatf("unit %0d: give_up while deadline work waits", u));
        if (m_redo[u][run] && !ctx_blocked[run] && !flow_held[run]) begin
          fail($sformatf("unit %0d: redo of ctx %0d given up while not blocked", u, run));
        end
      end
      if (prev_give_up[u] && !give_up[u] && m_release_at[u] != cycle - 1 && m_running[u]) begin
        fail($sformatf("unit %0d: give_up dropped before the release", u));
      end
      m_stall_prev[u] = m_stall[u];
      if (release_valid[u] || !m_running[u] || !m_run_be[u] || !unit_waiting[u][run] ||
          unit_issued[u][run]) begin
        m_stall[u] = 0;
      end else if (m_stall[u] < GIVE_UP_CYCLES) begin
        m_stall[u]++;
        if (m_stall[u] == GIVE_UP_CYCLES) stall_full_at[u] = cycle;
      end

      // A best-effort stream strip that cannot be given up is boosted instead
      // once it is stalled past the count with its context blocked and its
      // turn over. The turn is taken as over only past its time limit, so
      // this checks a subset of the cases that the scheduler boosts.
      if (m_running[u] && m_run_be[u] && m_run_stream[u] && m_stall_prev[u] == GIVE_UP_CYCLES &&
          was_blocked[run] && (hist_be[1][u] & ~(CTXS'(1) << run)) != '0 &&
          run == m_turn[u] && m_turn_count[u] >= longint'(weight_of(run)) * TURN_CYCLES + 2) begin
        m_stuck_for[u]++;
      end else begin
        m_stuck_for[u] = 0;
      end
      if (m_stuck_for[u] > STUCK_SLACK && !unit_boost[u][run]) begin
        fail($sformatf("unit %0d: stuck best-effort stream strip of ctx %0d not boosted", u, run));
      end
    end

    // Jobs that end this cycle
    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < CTXS; c++) begin
        // A stop is taken one cycle late, because the cycle in which the
        // scheduler chooses a context is seen here only through the next start.
        if (m_open[u][c] && !on_unit(
                u, c
            ) && !(start_valid[u] && start[u].ctx == ctx_t'(c)) && m_outstanding[u][c] == 0 &&
                (m_last_done[u][c] || m_ended[u][c] || (stop[c] && stop_recent[1][c]))) begin
          m_open[u][c] = 0;
          m_next[u][c] = 0;
          m_susp[u][c] = 0;
          m_expect_done[u][c] = 1;
          m_err_must[u][c] = m_error[u][c];
          m_err_may[u][c] = m_error[u][c] || stop_recent[0][c] || stop_recent[1][c] ||
              stop_recent[2][c];
          m_expect_since[u][c] = cycle;
          m_ended[u][c] = 0;
          m_error[u][c] = 0;
          m_last_done[u][c] = 0;
          m_wait_low[u][c] = 1;
          m_redo[u][c] = 0;
        end else if (!job_info[u][c].valid) begin
          m_wait_low[u][c] = 0;
        end
      end
    end

    for (int u = 0; u < UNITS; u++) begin
      // Offer, configuration load and acceptance
      if (start_valid[u] && !m_offer[u]) begin
        check_start(u);
        m_offer[u] = 1;
      end
      if (start_valid[u] && start_ready[u]) begin
        int c;
        int h;
        c = int'(start[u].ctx);
        h = int'(m_holder[u]);
        if (u == int'(UNIT_SCAT) && m_holder_valid[u] && h != c && m_open[u][h] &&
            !m_ended[u][h] && has_work(
                u, h
            ) && !stop[h] && !m_lock_dropped[u]) begin
          if (is_deadline(h) || !is_deadline(c)) begin
            fail($sformatf("scatter: ctx %0d displaced the job of ctx %0d", c, h));
          end
          m_next[u][h] = 0;
          displacements++;
        end
        if (m_lock_dropped[u] && h != c) m_next[u][h] = 0;
        m_lock_dropped[u] = 0;
        m_skip_valid[u] = 0;
        m_offer[u] = 0;
        m_running[u] = 1;
        m_run_ctx[u] = ctx_t'(c);
        m_run_be[u] = !is_deadline(c);
        m_run_stream[u] = (u == int'(UNIT_WARP)) && job_info[u][c].to_stream;
        m_run_accept[u] = cycle;
        m_holder_valid[u] = 1;
        m_holder[u] = ctx_t'(c);
        m_open[u][c] = 1;
        m_susp[u][c] = 0;
        if (m_run_stream[u]) begin
          int channel;
          channel = int'(job_info[u][c].channel);
          if (grant_count[channel] == 0) fail($sformatf("stream strip without a grant"));
          else grant_count[channel]--;
        end
      end

      // Preemption and boost
      if (preempt[u] && !(m_running[u] && m_run_be[u] && !m_run_stream[u])) begin
        fail($sformatf("unit %0d: preempt without a best-effort memory segment", u));
      end
      if (preempt[u] && !prev_preempt[u]) begin
        bit deadline_seen;
        deadline_seen = 0;
        for (int h = 1; h <= 3; h++) deadline_seen |= hist_dl[h][u] != '0;
        if (!deadline_seen) begin
          // A turn that ended: by time, or without credit
          bit credit_gone;
          int run;
          run = int'(m_run_ctx[u]);
          credit_gone = 0;
          for (int h = 1; h <= 6; h++) credit_gone |= !hist_credit[h][run];
          if (u == int'(UNIT_SCAT) || hist_be[2][u] == '0) begin
            fail($sformatf("unit %0d: preempt with nothing waiting", u));
          end else if (check_drr && !credit_gone && m_turn_count[u] < longint'(weight_of(
                  run
              )) * TURN_CYCLES - 2) begin
            fail($sformatf("unit %0d: round-robin preempt before the turn ended", u));
          end
        end
      end
      if (m_running[u] && m_run_be[u] && hist_dl[2][u] != '0 && m_run_accept[u] <= cycle - 2) begin
        if (!unit_boost[u][m_run_ctx[u]]) begin
          fail($sformatf("unit %0d: deadline work waits, no boost", u));
        end
        if (!m_run_stream[u] && !preempt[u]) begin
          fail($sformatf("unit %0d: deadline work waits, no preempt", u));
        end
      end
      if (check_drr && generating && u == int'(UNIT_WARP) && m_running[u] && m_run_be[u] &&
          !m_run_stream[u] && m_run_accept[u] <= cycle - 8 && !preempt[u]) begin
        bit ended;
        ended = 1;
        for (int h = 1; h <= 6; h++) begin
          ended &= hist_be[h][u] != '0 && !hist_credit[h][m_run_ctx[u]];
        end
        if (ended) fail("best-effort strip kept the warp unit after its turn ended by credit");
      end
      if (m_running[u] && !m_run_be[u] && hist_dl[0][u] != '0) begin
        if (block_since[u] < 0) block_since[u] = cycle;
      end

      // Blocking by best-effort work
      if (m_running[u] && m_run_be[u] && hist_dl[0][u] != '0) begin
        if (block_since[u] < 0) block_since[u] = cycle;
      end else if (!m_running[u] && hist_dl[0][u] == '0) begin
        block_since[u] = -1;
      end
      if (start_valid[u] && block_since[u] >= 0) begin
        if (cycle - block_since[u] > worst_block[u]) worst_block[u] = cycle - block_since[u];
        block_since[u] = -1;
      end

      // Progress of waiting deadline work on a free unit
      if (!m_running[u] && !m_offer[u] && !start_valid[u] && hist_dl[0][u] != '0) begin
        free_wait[u]++;
        if (free_wait[u] == START_BOUND) begin
          fail($sformatf("unit %0d: deadline work waited %0d cycles on a free unit", u, START_BOUND
               ));
        end
      end else begin
        free_wait[u] = 0;
      end

      // Release
      if (release_valid[u]) begin
        int c;
        c = int'(release_info[u].ctx);
        if (!m_running[u] || m_run_ctx[u] != ctx_t'(c)) fail("release of a segment not running");
        m_running[u] = 0;
        m_release_at[u] = cycle;
        if (release_info[u].status == SEG_SUSPENDED && give_up[u]) begin
          m_redo[u][c] = 1;
          given_up[u]++;
        end else if (u != int'(UNIT_SCAT) && release_info[u].status != SEG_SUSPENDED) begin
          m_redo[u][c] = 0;
        end
        case (release_info[u].status)
          SEG_DONE: begin
            m_next[u][c]++;
            m_outstanding[u][c]++;
          end
          SEG_SUSPENDED: begin
            if (m_run_stream[u]) fail("stream strip suspended");
            if (!m_run_be[u]) fail($sformatf("unit %0d: deadline segment suspended", u));
            if (u == int'(UNIT_SCAT)) begin
              // A given-up scatter job restarts from row 0 and loses its lock
              m_next[u][c] = 0;
              m_lock_dropped[u] = 1;
              m_skip_valid[u] = 1;
              m_skip_ctx[u] = c;
            end else begin
              m_susp[u][c] = 1;
              m_rp[u][c]   = int'(release_info[u].resume_point);
            end
            suspends++;
          end
          default: begin
            m_ended[u][c] = 1;
            m_error[u][c] = 1;
          end
        endcase
      end
      if (prev_preempt[u] && preempt[u] && m_release_at[u] == cycle - 1) begin
        fail($sformatf("unit %0d: preempt still high after the release", u));
      end

      // Completion and deadline check
      if (complete_valid[u]) begin
        int c;
        c = int'(complete[u].ctx);
        if (m_outstanding[u][c] == 0) fail("completion not owed");
        else m_outstanding[u][c]--;
        if (complete[u].status != SEG_DONE) m_error[u][c] = 1;
        if (job_info[u][c].valid && int'(complete[u].index) == int'(job_info[u][c].num_segments) - 1)
          m_last_done[u][c] = 1;
        if (complete[u].status == SEG_DONE && !stop[c] && job_info[u][c].valid) begin
          if (longint'(now_time - segment_deadline(u, c, int'(complete[u].index))) > 0) begin
            expected_miss[c]++;
          end
        end
      end
    end

    // Boost on a unit belongs to a best-effort segment running there, or to a
    // best-effort context that left work on that unit while deadline work waits,
    // another context runs or stops there, its own segment is given up or a start
    // waits there while it is blocked, or did so since the work was left
    for (int c = 0; c < CTXS; c++) begin
      bit held;
      held = 0;
      for (int u = 0; u < UNITS; u++) begin
        bit owner;
        owner = (m_running[u] || m_release_at[u] == cycle) && m_run_ctx[u] == ctx_t'(c) &&
            m_run_be[u];
        if (unit_boost[u][c] && !owner && !m_hold_on[u][c]) begin
          fail($sformatf("boost of ctx %0d on unit %0d without a best-effort segment", c, u));
        end
        if (m_hold_on[u][c] && !unit_boost[u][c]) begin
          fail($sformatf("boost of ctx %0d on unit %0d dropped while it drains", c, u));
        end
        held |= m_hold_on[u][c] && !owner;
      end
      if (held) hold_cycles++;
    end
    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < CTXS; c++) begin
        bit restart;
        restart = start_valid[u] && start_ready[u] && start[u].ctx == ctx_t'(c);
        m_hold_on[u][c] = m_left[u][c] && ctx_draining[u][c] && !is_deadline(c) &&
            (hist_dl[1][u] != '0 ||
             (was_running[u] && was_ctx[u] != ctx_t'(c) && was_blocked[c]) ||
             ((was_stop_drain[u] & ~(CTXS'(1) << c)) != '0 && was_blocked[c]) ||
             (was_give_up[u] && was_ctx[u] == ctx_t'(c) && was_blocked[c]) ||
             (was_offer_waits[u] && was_blocked[c]) ||
             m_hold_on[u][c]) && !restart;
        m_left[u][c] = restart || (was_running[u] && was_ctx[u] == ctx_t'(c)) ||
            (m_left[u][c] && ctx_draining[u][c]);
      end
    end

    // Job reports
    if (job_done_valid) begin
      int u;
      int c;
      u = int'(job_done.unit);
      c = int'(job_done.ctx);
      if (!m_expect_done[u][c]) begin
        fail($sformatf("unexpected job_done for unit %0d ctx %0d", u, c));
      end else begin
        if (m_err_must[u][c] && !job_done.error) fail("job_done without its error");
        if (!m_err_may[u][c] && job_done.error) fail("job_done with a spurious error");
        m_expect_done[u][c] = 0;
        jobs_done++;
        done_count[u][c]++;
      end
    end
    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < CTXS; c++) begin
        if (m_expect_done[u][c] && cycle - m_expect_since[u][c] == longint'(DONE_BOUND)) begin
          fail($sformatf("job_done for unit %0d ctx %0d missing", u, c));
        end
      end
    end

    // Misses
    if (miss_valid) begin
      observed_miss[miss_ctx]++;
      if (observed_miss[miss_ctx] > expected_miss[miss_ctx]) begin
        fail($sformatf("unexpected miss for ctx %0d", miss_ctx));
      end
    end

    // Busy flags
    for (int c = 0; c < CTXS; c++) begin
      model_busy[c] = 0;
      for (int u = 0; u < UNITS; u++) begin
        model_busy[c] |= m_open[u][c] || m_expect_done[u][c] || on_unit(u, c);
      end
      if (model_busy[c] != unit_busy[c]) busy_mismatch[c]++;
      else busy_mismatch[c] = 0;
      if (busy_mismatch[c] == BUSY_SLACK + 1) fail($sformatf("unit_busy of ctx %0d is wrong", c));
    end

    prev_cfg_load = cfg_load;
    prev_preempt  = preempt;
    prev_give_up  = give_up;
  endtask

  // Jobs, stops, grants and byte counters
  task automatic drive_inputs();
    for (int c = 0; c < CTXS; c++) begin
      longint sum;
      sum = 0;
      for (int u = 0; u < UNITS; u++) begin
        sum += longint'(bytes_step[u][c]);
        if (m_running[u] && m_run_ctx[u] == ctx_t'(c) && m_run_be[u]) begin
          bytes_moved[u][c] += longint'(bytes_step[u][c]);
        end
      end
      ctx_bytes[c]  <= ctx_bytes[c] + 32'(sum);
      flow_bytes[c] <= flow_bytes[c] + 32'(bytes_step[int'(UNIT_FLOW)][c]);
    end

    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < CTXS; c++) begin
        if (job_done_valid && int'(job_done.unit) == u && int'(job_done.ctx) == c) begin
          job_info[u][c].valid <= 1'b0;
          gap_count[u][c] = $urandom_range(gap_max, 1);
        end else if (!job_info[u][c].valid && generating && job_enable[u][c] && !stop[c]) begin
          if (gap_count[u][c] > 0) begin
            gap_count[u][c]--;
          end else begin
            offer_job(u, c, random_deadline(), $urandom_range(interval_max, 0),
                      (dl_seg_max > 0 && is_deadline(c)) ? $urandom_range(dl_seg_max, 1
                      ) : $urandom_range(seg_max[u], seg_min[u]),
                      u == int'(UNIT_WARP) && $urandom_range(999, 0) < stream_per_mille,
                      $urandom_range(CHANNELS - 1, 0));
          end
        end
      end
    end

    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (grant_count[ch] < 2 && $urandom_range(999, 0) < grant_per_mille) grant_count[ch]++;
      stream_grant[ch] <= grant_count[ch] != 0;
    end

    // Random stops, released once the context has let go of every unit
    for (int c = 0; c < CTXS; c++) begin
      if (!stop[c] && generating && $urandom_range(999_999, 0) < stop_per_million) begin
        stop[c] <= 1'b1;
        for (int u = 0; u < UNITS; u++) job_info[u][c].valid <= 1'b0;
      end else if (stop[c] && !stop_hold[c] && !unit_busy[c] && $urandom_range(9, 0) == 0) begin
        stop[c] <= 1'b0;
      end
    end
  endtask

  function automatic time_t random_deadline();
    time_t deadline;
    deadline = now_time +
        time_t'(longint'($urandom_range(slack_max - slack_min, 0)) + longint'(slack_min));
    if (spread_parts) begin
      for (int p = 1; p < 4; p++) deadline += time_t'($urandom_range(2, 0)) << (16 * p);
    end
    if (tie_step > 1) deadline &= ~(time_t'(tie_step) - 1);
    return deadline;
  endfunction

  task automatic offer_job(int u, int c, time_t deadline, int interval, int segments, bit to_stream,
                           int channel);
    job_info[u][c].valid <= 1'b1;
    job_info[u][c].deadline <= deadline;
    job_info[u][c].strip_interval <= 32'(interval);
    job_info[u][c].num_segments <= seg_index_t'(segments);
    job_info[u][c].to_stream <= to_stream;
    job_info[u][c].channel <= 2'(channel);
  endtask

  always @(posedge clk) begin
    deficit_cycle();
    if (rst_n) begin
      model_cycle();
      drive_inputs();
    end else if (cycle > 5) begin
      if (start_valid != '0 || cfg_load != '0 || preempt != '0 || boost != '0 || job_done_valid ||
          miss_valid) begin
        fail("valid output high during reset");
      end
    end
    cycle <= cycle + 1;
    now_time <= now_time + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: %s (watchdog at cycle %0d)", test_name, cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  // Waits for directed scenarios
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_start(int u, int c, int limit, output longint at);
    int n;
    n = 0;
    // A best-effort choice can wait up to 66 cycles for refill rounds
    if (!is_deadline(c)) limit += 66;
    while (!(start_valid[u] && start_ready[u] && int'(start[u].ctx) == c)) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("unit %0d: no start of ctx %0d within %0d cycles", u, c, limit));
        at = cycle;
        return;
      end
    end
    at = cycle;
    @(posedge clk);
  endtask

  task automatic wait_release(int u, int c, int limit, output seg_status_e status,
                              output longint at);
    int n;
    n = 0;
    while (!(release_valid[u] && int'(release_info[u].ctx) == c)) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("unit %0d: no release of ctx %0d within %0d cycles", u, c, limit));
        status = SEG_ERROR;
        at = cycle;
        return;
      end
    end
    status = release_info[u].status;
    at = cycle;
    @(posedge clk);
  endtask

  task automatic wait_done(int u, int c, int count, int limit);
    int n;
    n = 0;
    while (done_count[u][c] < longint'(count)) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("unit %0d: job %0d of ctx %0d not done within %0d cycles", u, count, c, limit
             ));
        return;
      end
    end
  endtask

  task automatic expect_boost(int c, int u, int limit);
    int n;
    n = 0;
    while (!unit_boost[u][c]) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("no boost of ctx %0d within %0d cycles", c, limit));
        return;
      end
    end
    if (!preempt[u] && u != int'(UNIT_WARP)) fail("no preempt with the boost");
  endtask

  // Inheritance, suspension, stream strips and grants on the warp unit
  task automatic scenario_inherit();
    longint at;
    longint released;
    seg_status_e status;
    int warp;
    warp = int'(UNIT_WARP);

    // Best-effort strip suspended for a deadline strip
    offer_job(warp, 4, now_time, 0, 2, 0, 0);
    wait_start(warp, 4, 40, at);
    wait_cycles(55);
    offer_job(warp, 0, now_time + 100_000, 0, 1, 0, 0);
    expect_boost(4, warp, 4);
    if (!preempt[warp]) fail("preempt not raised with the boost");
    wait_release(warp, 4, 40, status, released);
    if (status != SEG_SUSPENDED) fail("best-effort strip was not suspended");
    if (boost[4] || preempt[warp]) fail("boost or preempt held after the release");
    wait_start(warp, 0, 20, at);
    if (at - released > 16)
      fail($sformatf("deadline start %0d cycles after release", at - released));
    wait_start(warp, 4, 600, at);
    if (!start[warp].resume) fail("suspended strip not resumed");
    wait_done(warp, 0, 1, 2000);
    wait_done(warp, 4, 1, 4000);

    // Best-effort stream strip keeps the unit and its boost
    grant_count[1] = 1;
    offer_job(warp, 5, now_time, 0, 1, 1, 1);
    wait_start(warp, 5, 40, at);
    wait_cycles(30);
    offer_job(warp, 1, now_time + 50_000, 0, 1, 0, 0);
    expect_boost(5, warp, 4);
    while (!release_valid[warp]) begin
      if (preempt[warp]) fail("preempt raised for a stream strip");
      if (!boost[5]) fail("boost dropped before the stream strip was released");
      @(posedge clk);
    end
    if (release_info[warp].status != SEG_DONE) fail("stream strip not finished");
    @(posedge clk);
    wait_start(warp, 1, 20, at);
    wait_done(warp, 1, 1, 2000);
    wait_done(warp, 5, 1, 2000);

    // A deadline stream strip waits for its grant, and a full channel blocks nobody
    grant_count[2] = 0;
    grant_count[3] = 0;
    offer_job(warp, 0, now_time, 0, 1, 1, 2);
    offer_job(warp, 6, now_time, 0, 1, 1, 3);
    offer_job(warp, 4, now_time, 0, 3, 0, 0);
    wait_start(warp, 4, 40, at);
    wait_cycles(40);
    if (boost[4]) fail("boost without a deadline candidate");
    grant_count[2] = 1;
    expect_boost(4, warp, 8);
    wait_release(warp, 4, 40, status, released);
    wait_start(warp, 0, 20, at);
    wait_done(warp, 0, 2, 2000);
    wait_done(warp, 4, 2, 6000);
    if (done_count[warp][6] != 0 || m_open[warp][6]) fail("stream strip started without a grant");
    grant_count[3] = 1;
    wait_done(warp, 6, 1, 2000);
  endtask

  // Boost of a best-effort context while its beats drain from the warp pipeline
  task automatic scenario_drain();
    longint at;
    longint released;
    seg_status_e status;
    int warp;
    longint done_before[CTXS];
    warp = int'(UNIT_WARP);
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[warp][c];

    // A suspended strip keeps its boost past the deadline strip's start, until it runs again
    drain_force[4] = 1'b1;
    offer_job(warp, 4, now_time, 0, 2, 0, 0);
    wait_start(warp, 4, 40, at);
    wait_cycles(55);
    offer_job(warp, 0, now_time + 100_000, 0, 1, 0, 0);
    expect_boost(4, warp, 4);
    wait_release(warp, 4, 40, status, released);
    if (status != SEG_SUSPENDED) fail("best-effort strip was not suspended");
    if (preempt[warp]) fail("preempt held after the release");
    wait_start(warp, 0, 20, at);
    repeat (100) begin
      if (!boost[4]) fail("boost dropped while the suspended strip drains");
      @(posedge clk);
    end
    wait_start(warp, 4, 2000, at);
    if (boost[4]) fail("boost kept after the context started again");
    drain_force[4] = 1'b0;
    wait_done(warp, 0, int'(done_before[0]) + 1, 2000);
    wait_done(warp, 4, int'(done_before[4]) + 1, 4000);

    // A strip that finishes while a deadline strip waits keeps its boost until drained
    setup_stub(warp, 1, 1, 60, 0, 16, 0);
    drain_force[5] = 1'b1;
    offer_job(warp, 5, now_time, 0, 1, 0, 0);
    wait_start(warp, 5, 40, at);
    wait_cycles(20);
    offer_job(warp, 1, now_time + 50_000, 0, 1, 0, 0);
    expect_boost(5, warp, 4);
    wait_release(warp, 5, 80, status, released);
    if (status != SEG_DONE) fail("one-row strip was not finished");
    wait_start(warp, 1, 30, at);
    wait_cycles(50);
    if (!boost[5]) fail("boost dropped while the finished strip drains");
    drain_force[5] = 1'b0;
    wait_cycles(2);
    if (boost[5]) fail("boost kept after the drain");
    wait_done(warp, 1, int'(done_before[1]) + 1, 2000);
    wait_done(warp, 5, int'(done_before[5]) + 1, 2000);

    // A deadline strip that arrives while a finished best-effort strip drains boosts it
    drain_force[6] = 1'b1;
    offer_job(warp, 6, now_time, 0, 1, 0, 0);
    wait_start(warp, 6, 40, at);
    wait_release(warp, 6, 100, status, released);
    wait_cycles(5);
    if (boost[6]) fail("boost without deadline work waiting");
    offer_job(warp, 2, now_time + 50_000, 0, 1, 0, 0);
    wait_cycles(4);
    if (!boost[6]) fail("draining best-effort context not boosted for a waiting deadline strip");
    wait_start(warp, 2, 30, at);
    wait_cycles(20);
    if (!boost[6]) fail("boost dropped while the finished strip drains");
    drain_force[6] = 1'b0;
    wait_cycles(2);
    if (boost[6]) fail("boost kept after the drain");
    wait_done(warp, 2, int'(done_before[2]) + 1, 2000);
    wait_done(warp, 6, int'(done_before[6]) + 1, 2000);

    // Nothing in flight at the release, and a deadline context that drains, get no boost
    setup_stub(warp, 40, 40, 10, 0, 16, 0);
    drain_force[1] = 1'b1;
    offer_job(warp, 7, now_time, 0, 1, 0, 0);
    wait_start(warp, 7, 40, at);
    wait_cycles(55);
    offer_job(warp, 0, now_time + 100_000, 0, 1, 0, 0);
    expect_boost(7, warp, 4);
    wait_release(warp, 7, 40, status, released);
    if (boost[7]) fail("boost held after the release with nothing in flight");
    wait_done(warp, 0, int'(done_before[0]) + 2, 2000);
    wait_done(warp, 7, int'(done_before[7]) + 1, 4000);
    if (boost[1]) fail("boost of a deadline context");
    drain_force[1] = 1'b0;
    if (hold_cycles == 0) fail("no boost held for a drain");
  endtask

  // Boost of a finished best-effort strip's leftovers while another context runs
  task automatic scenario_drain_other();
    longint at;
    longint released;
    seg_status_e status;
    int warp;
    longint done_before[CTXS];
    warp = int'(UNIT_WARP);
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[warp][c];

    // No boost while nothing else runs on the unit
    setup_stub(warp, 1, 1, 60, 0, 16, 0);
    drain_force[6] = 1'b1;
    offer_job(warp, 6, now_time, 0, 1, 0, 0);
    wait_start(warp, 6, 40, at);
    wait_release(warp, 6, 100, status, released);
    if (status != SEG_DONE) fail("one-row strip was not finished");
    repeat (100) begin
      if (unit_boost[warp][6]) fail("boost of leftovers with nothing else running");
      @(posedge clk);
    end

    // A start of another context does not boost the leftovers of a context that is
    // only slow
    setup_stub(warp, 4, 4, 60, 0, 16, 0);
    offer_job(warp, 5, now_time, 0, 1, 0, 0);
    wait_start(warp, 5, 100, at);
    repeat (100) begin
      if (unit_boost[warp][6]) fail("boost of leftovers of a context that is not blocked");
      @(posedge clk);
    end
    wait_done(warp, 5, int'(done_before[5]) + 1, 2000);

    // Once blocked, a best-effort start of another context boosts the leftovers until
    // they drain
    ctx_blocked[6] <= 1'b1;
    offer_job(warp, 5, now_time, 0, 1, 0, 0);
    wait_start(warp, 5, 100, at);
    expect_boost(6, warp, 4);
    wait_release(warp, 5, 400, status, released);
    wait_cycles(20);
    if (!unit_boost[warp][6]) fail("boost dropped while the leftovers drain");
    if (unit_boost[warp][5]) fail("boost of the other context without leftovers");
    drain_force[6] = 1'b0;
    wait_cycles(2);
    if (unit_boost[warp][6]) fail("boost kept after the drain");
    ctx_blocked[6] <= 1'b0;
    wait_done(warp, 5, int'(done_before[5]) + 2, 2000);
    wait_done(warp, 6, int'(done_before[6]) + 1, 2000);

    // The boost ends when the draining context starts again
    drain_force[4] = 1'b1;
    ctx_blocked[4] <= 1'b1;
    offer_job(warp, 4, now_time, 0, 1, 0, 0);
    wait_start(warp, 4, 100, at);
    wait_done(warp, 4, int'(done_before[4]) + 1, 2000);
    offer_job(warp, 7, now_time, 0, 1, 0, 0);
    wait_start(warp, 7, 100, at);
    expect_boost(4, warp, 4);
    wait_done(warp, 7, int'(done_before[7]) + 1, 2000);
    wait_cycles(2);
    if (!unit_boost[warp][4]) fail("boost dropped while the leftovers drain");
    offer_job(warp, 4, now_time, 0, 1, 0, 0);
    wait_start(warp, 4, 200, at);
    wait_cycles(2);
    if (unit_boost[warp][4]) fail("boost kept after the context started again");
    drain_force[4] = 1'b0;
    ctx_blocked[4] <= 1'b0;
    wait_done(warp, 4, int'(done_before[4]) + 2, 2000);
    if (hold_cycles == 0) fail("no boost held for a drain");
  endtask

  // A blocked context's leftovers are boosted while a start waits for the unit,
  // its own next strip included, which the unit takes only once they drain
  task automatic scenario_drain_own_start();
    longint at;
    longint released;
    seg_status_e status;
    int warp;
    warp = int'(UNIT_WARP);
    setup_stub(warp, 2, 2, 60, 0, 16, 0);

    offer_job(warp, 4, now_time, 0, 2, 0, 0);
    wait_start(warp, 4, 40, at);
    wait_cycles(20);
    drain_force[4] = 1'b1;
    g_stub[3].u_stub.hold_ready = 1;
    ctx_blocked[4] <= 1'b1;
    wait_release(warp, 4, 400, status, released);
    if (status != SEG_DONE) fail("first strip not finished");
    while (!start_valid[warp]) @(posedge clk);
    if (start[warp].ctx != 3'd4) fail("next start not of context 4");
    expect_boost(4, warp, 4);
    wait_cycles(500);
    if (!unit_boost[warp][4]) fail("boost dropped while the own start waits for the drain");
    drain_force[4] = 1'b0;
    g_stub[3].u_stub.hold_ready = 0;
    wait_start(warp, 4, 40, at);
    wait_cycles(2);
    if (unit_boost[warp][4]) fail("boost kept after the context started again");
    ctx_blocked[4] <= 1'b0;
    wait_done(warp, 4, 1, 4000);

    // The same for a start of another context
    offer_job(warp, 5, now_time, 0, 1, 0, 0);
    wait_start(warp, 5, 40, at);
    wait_cycles(20);
    drain_force[5] = 1'b1;
    ctx_blocked[5] <= 1'b1;
    g_stub[3].u_stub.hold_ready = 1;
    wait_release(warp, 5, 400, status, released);
    offer_job(warp, 6, now_time, 0, 1, 0, 0);
    while (!start_valid[warp]) @(posedge clk);
    expect_boost(5, warp, 4);
    if (unit_boost[warp][6]) fail("boost of the waiting start's context");
    drain_force[5] = 1'b0;
    g_stub[3].u_stub.hold_ready = 0;
    ctx_blocked[5] <= 1'b0;
    wait_start(warp, 6, 40, at);
    wait_done(warp, 6, 1, 4000);
  endtask

  // Boost of a blocked context's leftovers while an aborted context drains behind
  // them and no segment runs on the unit
  task automatic scenario_drain_stop();
    longint at;
    longint released;
    seg_status_e status;
    int warp;
    int n;
    longint done_before[CTXS];
    warp = int'(UNIT_WARP);
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[warp][c];

    // Context 6 leaves work behind while it is only slow
    setup_stub(warp, 4, 4, 60, 0, 16, 0);
    drain_force[6] = 1'b1;
    offer_job(warp, 6, now_time, 0, 1, 0, 0);
    wait_start(warp, 6, 40, at);
    wait_release(warp, 6, 400, status, released);
    if (status != SEG_DONE) fail("strip of ctx 6 was not finished");

    // Context 5 runs next and is aborted in mid-strip
    offer_job(warp, 5, now_time, 0, 1, 0, 0);
    wait_start(warp, 5, 100, at);
    wait_cycles(20);
    drain_force[5] = 1'b1;
    stop_hold[5] = 1;
    stop[5] <= 1'b1;
    job_info[warp][5].valid <= 1'b0;
    wait_release(warp, 5, 100, status, released);
    if (status != SEG_STOPPED) fail("aborted strip of ctx 5 was not stopped");
    repeat (50) begin
      if (unit_boost[warp][6]) fail("boost of leftovers of a context that is not blocked");
      @(posedge clk);
    end

    // Blocked now, context 6 is boosted for the stopped drain alone
    ctx_blocked[6] <= 1'b1;
    expect_boost(6, warp, 4);
    wait_cycles(50);
    if (!unit_boost[warp][6]) fail("boost dropped while the leftovers drain");
    if (unit_boost[warp][5]) fail("boost of the stopped context");
    drain_force[6] = 1'b0;
    wait_cycles(2);
    if (unit_boost[warp][6]) fail("boost kept after the drain");

    // Its drain over, the stopped context lets go of the unit
    drain_force[5] = 1'b0;
    n = 0;
    while (unit_busy[5] && n < 2000) begin
      @(posedge clk);
      n++;
    end
    if (unit_busy[5]) fail("stopped ctx 5 still busy 2,000 cycles after its drain");
    stop_hold[5] = 0;
    stop[5] <= 1'b0;
    ctx_blocked[6] <= 1'b0;
    wait_done(warp, 6, int'(done_before[6]) + 1, 2000);
    if (hold_cycles == 0) fail("no boost held for a drain");
  endtask

  // Boost of a displaced best-effort scatter job while its requests drain
  task automatic scenario_drain_scatter();
    longint at;
    longint released;
    seg_status_e status;
    int scat;
    int warp;
    longint done_before[CTXS];
    scat = int'(UNIT_SCAT);
    warp = int'(UNIT_WARP);
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[scat][c];

    // The displaced job keeps its boost past the deadline job's start, until drained
    drain_force[4] = 1'b1;
    offer_job(scat, 4, now_time, 0, 8, 0, 0);
    wait_start(scat, 4, 40, at);
    wait_cycles(5);
    offer_job(scat, 0, now_time + 10_000, 0, 3, 0, 0);
    expect_boost(4, scat, 4);
    wait_release(scat, 4, 100, status, released);
    if (status != SEG_DONE) fail("displaced row was not finished");
    wait_start(scat, 0, 20, at);
    repeat (100) begin
      if (!boost[4]) fail("boost dropped while the displaced scatter job drains");
      @(posedge clk);
    end
    drain_force[4] = 1'b0;
    wait_cycles(2);
    if (boost[4]) fail("boost kept after the scatter drain");
    wait_done(scat, 0, int'(done_before[0]) + 1, 4000);
    wait_done(scat, 4, int'(done_before[4]) + 1, 10_000);

    // With its drain never ending, the boost lasts until the displaced job restarts
    drain_force[5] = 1'b1;
    offer_job(scat, 5, now_time, 0, 8, 0, 0);
    wait_start(scat, 5, 40, at);
    wait_cycles(5);
    offer_job(scat, 1, now_time + 10_000, 0, 2, 0, 0);
    expect_boost(5, scat, 4);
    wait_release(scat, 5, 100, status, released);
    wait_start(scat, 1, 30, at);
    wait_start(scat, 5, 2000, at);
    if (start[scat].index != 0) fail("displaced scatter job did not restart at row 0");
    wait_cycles(2);
    if (boost[5]) fail("boost kept after the displaced scatter job restarted");
    drain_force[5] = 1'b0;
    wait_done(scat, 1, int'(done_before[1]) + 1, 4000);
    wait_done(scat, 5, int'(done_before[5]) + 1, 10_000);

    // Work left on the warp unit earns no boost for deadline work on the scatter
    offer_job(warp, 6, now_time, 0, 1, 0, 0);
    wait_done(warp, 6, int'(done_count[warp][6]) + 1, 4000);
    drain_force[6] = 1'b1;
    offer_job(scat, 7, now_time, 0, 8, 0, 0);
    wait_start(scat, 7, 40, at);
    wait_cycles(5);
    offer_job(scat, 2, now_time + 10_000, 0, 2, 0, 0);
    expect_boost(7, scat, 4);
    repeat (60) begin
      if (boost[6]) fail("boost from another unit's drain");
      @(posedge clk);
    end
    drain_force[6] = 1'b0;
    wait_done(scat, 2, int'(done_before[2]) + 1, 4000);
    wait_done(scat, 7, int'(done_before[7]) + 1, 10_000);
    if (hold_cycles == 0) fail("no boost held for a drain");

    // A context that runs on two units is boosted only on the one that deadline work waits for
    drain_force[4] = 1'b1;
    offer_job(warp, 4, now_time, 0, 2, 0, 0);
    wait_start(warp, 4, 40, at);
    offer_job(scat, 4, now_time, 0, 8, 0, 0);
    wait_start(scat, 4, 100, at);
    wait_cycles(5);
    offer_job(scat, 2, now_time + 10_000, 0, 2, 0, 0);
    expect_boost(4, scat, 4);
    repeat (40) begin
      if (unit_boost[warp][4]) fail("boost on the warp unit for deadline work on the scatter");
      @(posedge clk);
    end
    drain_force[4] = 1'b0;
    wait_done(scat, 2, int'(done_before[2]) + 2, 4000);
    wait_done(scat, 4, int'(done_before[4]) + 2, 10_000);
    wait_done(warp, 4, int'(done_count[warp][4]) + 1, 10_000);
  endtask

  // Scatter jobs: lock, displacement and restart
  task automatic scenario_scatter();
    longint at;
    longint released;
    int limit;
    seg_status_e status;
    int scat;
    scat = int'(UNIT_SCAT);

    // A best-effort job keeps the unit against another best-effort job
    offer_job(scat, 4, now_time, 0, 8, 0, 0);
    wait_start(scat, 4, 40, at);
    wait_cycles(5);
    offer_job(scat, 5, now_time, 0, 2, 0, 0);
    wait_release(scat, 4, 100, status, released);
    wait_cycles(60);
    if (m_open[scat][5]) fail("second best-effort job interleaved with a locked job");

    // A deadline job displaces it at the end of its row
    offer_job(scat, 0, now_time + 10_000, 0, 3, 0, 0);
    expect_boost(4, scat, 4);
    wait_release(scat, 4, 100, status, released);
    wait_start(scat, 0, 20, at);
    if (start[scat].index != 0) fail("deadline scatter job did not start at row 0");
    wait_start(scat, 4, 400, at);
    if (start[scat].index != 0 || start[scat].resume) begin
      fail($sformatf("displaced job restarted at row %0d", start[scat].index));
    end
    wait_done(scat, 0, 1, 4000);
    wait_done(scat, 4, 1, 10_000);
    wait_done(scat, 5, 1, 10_000);

    // A deadline job waits for a whole deadline job, even with an earlier deadline
    offer_job(scat, 1, now_time + 20_000, 0, 5, 0, 0);
    wait_start(scat, 1, 40, at);
    wait_release(scat, 1, 400, status, released);
    offer_job(scat, 2, now_time - 5, 0, 2, 0, 0);
    limit = 0;
    while (!m_open[scat][2]) begin
      if (m_open[scat][1] && has_work(scat, 1) && start_valid[scat] && start[scat].ctx == 2) begin
        fail("deadline scatter job displaced another deadline job");
      end
      @(posedge clk);
      limit++;
      if (limit > 4000) begin
        fail("waiting deadline scatter job never started");
        break;
      end
    end
    if (m_next[scat][1] != 5 && m_open[scat][1]) fail("deadline job started before the lock ended");
    wait_done(scat, 1, 1, 4000);
    wait_done(scat, 2, 1, 4000);
  endtask

  // Deadline check at the exact boundary: the same job is run three times,
  // with its deadline equal to, one before and one after its completion time.
  task automatic scenario_late();
    longint offered;
    longint took;
    longint completed;
    int pyr;
    pyr = int'(UNIT_PYR);
    // A deadline context, because a best-effort start waits for as many
    // refill rounds as its deficit needs and the trials must repeat exactly

    for (int trial = 0; trial < 4; trial++) begin
      time_t  deadline;
      longint misses_before;
      wait_cycles(100);
      offered = cycle;
      misses_before = expected_miss[2];
      deadline = (trial == 0) ? now_time + 100_000 : now_time + time_t'(took + longint'(trial) - 2);
      offer_job(pyr, 2, deadline, 0, 1, 0, 0);
      while (!complete_valid[pyr]) @(posedge clk);
      completed = cycle;
      @(posedge clk);
      if (trial == 0) begin
        took = completed - offered;
      end else if (completed - offered != took) begin
        fail("completion time not repeatable, the boundary was not exercised");
      end else if ((expected_miss[2] - misses_before) != ((trial == 1) ? 1 : 0)) begin
        fail($sformatf(
             "trial %0d: deadline check at the boundary gave %0d misses",
             trial,
             expected_miss[2] - misses_before
             ));
      end else if (trial == 1) begin
        // The miss is reported 9 cycles after the completion
        wait_cycles(MISS_LATENCY - 1);
        if (!miss_valid || miss_ctx != 2) fail("miss not reported 9 cycles after the completion");
      end
      wait_done(pyr, 2, trial + 1, 400);
    end
    wait_cycles(20);
    if (observed_miss[2] != 1) fail($sformatf("%0d misses reported, 1 expected", observed_miss[2]));
  endtask

  // Best-effort turns that end by time: a context too slow to use up its
  // quantum gives way once it has held the unit for its weight times the turn
  // length while another best-effort context waited
  task automatic scenario_turn();
    longint at;
    longint offered;
    longint released;
    longint limit;
    seg_status_e status;
    int flow;
    int warp;
    longint done_before[CTXS];
    flow  = int'(UNIT_FLOW);
    warp  = int'(UNIT_WARP);

    // Flow unit, weight 1 each way
    limit = longint'(TURN_CYCLES + 2 * 400 + TURN_SLACK);
    offer_job(flow, 4, now_time, 0, 12, 0, 0);
    wait_start(flow, 4, 40, at);
    wait_cycles(1000);
    offered = cycle;
    offer_job(flow, 5, now_time, 0, 12, 0, 0);
    wait_start(flow, 5, int'(limit), at);
    if (at - offered < longint'(TURN_CYCLES)) begin
      fail($sformatf("flow turn of ctx 4 ended after %0d cycles, before its length", at - offered));
    end
    offered = at;
    wait_start(flow, 4, int'(limit), at);
    if (at - offered < longint'(TURN_CYCLES)) begin
      fail($sformatf("flow turn of ctx 5 ended after %0d cycles, before its length", at - offered));
    end
    stop[4] <= 1'b1;
    stop[5] <= 1'b1;
    job_info[flow][4].valid <= 1'b0;
    job_info[flow][5].valid <= 1'b0;
    wait_cycles(2);
    while (unit_busy[4] || unit_busy[5]) @(posedge clk);
    stop[4] <= 1'b0;
    stop[5] <= 1'b0;
    wait_cycles(2);

    // Weight 2 holds the turn twice as long
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[flow][c];
    ctx_cfg[4].weight <= 8'd2;
    offer_job(flow, 4, now_time, 0, 20, 0, 0);
    wait_start(flow, 4, 40, at);
    wait_cycles(500);
    offered = cycle;
    offer_job(flow, 5, now_time, 0, 4, 0, 0);
    wait_start(flow, 5, int'(limit) + TURN_CYCLES, at);
    if (at - offered < longint'(2 * TURN_CYCLES)) begin
      fail($sformatf("weight-2 turn ended after %0d cycles", at - offered));
    end
    stop[4] <= 1'b1;
    job_info[flow][4].valid <= 1'b0;
    wait_done(flow, 5, int'(done_before[5]) + 1, 10_000);
    while (unit_busy[4]) @(posedge clk);
    stop[4] <= 1'b0;
    ctx_cfg[4].weight <= 8'd1;
    wait_cycles(2);

    // A throttled warp strip is suspended at its row boundary
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[warp][c];
    offer_job(warp, 4, now_time, 0, 1, 0, 0);
    wait_start(warp, 4, 40, at);
    wait_cycles(500);
    offered = cycle;
    offer_job(warp, 5, now_time, 0, 1, 0, 0);
    wait_release(warp, 4, TURN_CYCLES + 300 + TURN_SLACK, status, released);
    if (status != SEG_SUSPENDED) fail("throttled warp strip was not suspended");
    if (released - offered < longint'(TURN_CYCLES)) begin
      fail($sformatf("warp turn ended after %0d cycles, before its length", released - offered));
    end
    wait_start(warp, 5, 40, at);
    wait_start(warp, 4, TURN_CYCLES + 300 + 2 * TURN_SLACK, at);
    if (!start[warp].resume) fail("suspended warp strip not resumed");
    wait_done(warp, 5, int'(done_before[5]) + 1, 20_000);
    wait_done(warp, 4, int'(done_before[4]) + 1, 20_000);
  endtask

  // A context far ahead in deficit wins the next turn on the warp unit. Ctx 3
  // sits idle at D_MAX while ctx 4 and 5 share the unit, and it is offered a
  // strip while ctx 4 runs and ctx 5, next in round-robin order, waits with
  // credit.
  task automatic scenario_ahead();
    longint at;
    int warp;
    int next;
    bit offered;
    warp = int'(UNIT_WARP);
    offer_job(warp, 4, now_time, 0, 400, 0, 0);
    offer_job(warp, 5, now_time, 0, 400, 0, 0);
    wait_deficit(3, 16 * quantum(3), 60_000);

    offered = 0;
    for (int attempt = 0; attempt < 40 && !offered; attempt++) begin
      wait_start(warp, 4, 20_000, at);
      if (d_credit[5] && d_deficit[5] < d_deficit[3]) begin
        offer_job(warp, 3, now_time, 0, 1, 0, 0);
        offered = 1;
      end
    end
    if (!offered) fail("ctx 5 never had credit while ctx 4 started");

    // The holder may keep the unit, and the turn must then pass to ctx 3
    next = 4;
    while (offered && next == 4) begin
      while (!(start_valid[warp] && start_ready[warp])) @(posedge clk);
      next = int'(start[warp].ctx);
      @(posedge clk);
    end
    if (offered && next != 3) begin
      fail($sformatf("ctx %0d won the turn over ctx 3, which was far ahead in deficit", next));
    end

    stop[4] <= 1'b1;
    stop[5] <= 1'b1;
    job_info[warp][4].valid <= 1'b0;
    job_info[warp][5].valid <= 1'b0;
    wait_cycles(2);
    while (unit_busy[4] || unit_busy[5]) @(posedge clk);
    stop[4] <= 1'b0;
    stop[5] <= 1'b0;
    wait_cycles(2);
  endtask

  // A slow context beside two fast ones on the warp unit. Ctx 4 moves about
  // half a byte a cycle, so its turns end by time, and ctx 5 and 6 use up their
  // credit in a few hundred cycles. Ctx 4 must get one turn for every turn of
  // each of the others, within one, and hold the unit no longer than a timed
  // turn and a row a turn, while ctx 5 and 6 move equal bytes.
  task automatic scenario_slow();
    int warp;
    longint fast_turns;
    longint slow_limit;
    longint total;
    warp = int'(UNIT_WARP);
    g_stub[0].u_stub.ctx_rate[4] = 1;
    g_stub[1].u_stub.ctx_rate[4] = 1;
    g_stub[2].u_stub.ctx_rate[4] = 1;
    g_stub[3].u_stub.ctx_rate[4] = 1;
    offer_job(warp, 4, now_time, 0, 1000, 0, 0);
    offer_job(warp, 5, now_time, 0, 1000, 0, 0);
    offer_job(warp, 6, now_time, 0, 1000, 0, 0);
    wait_cycles(20_000);
    for (int c = 4; c <= 6; c++) begin
      turns_taken[warp][c]   = 0;
      run_cycles_of[warp][c] = 0;
      bytes_moved[warp][c]   = 0;
    end
    wait_cycles(200_000);

    total = 0;
    for (int c = 4; c <= 6; c++) total += run_cycles_of[warp][c];
    for (int c = 4; c <= 6; c++) begin
      $display("sched_drr_slow: ctx %0d: %0d turns, %0d cycles (%.1f%% of the unit), %0d bytes", c,
               turns_taken[warp][c], run_cycles_of[warp][c],
               100.0 * real'(run_cycles_of[warp][c]) / real'(total), bytes_moved[warp][c]);
    end
    fast_turns = turns_taken[warp][5] < turns_taken[warp][6] ? turns_taken[warp][5] :
        turns_taken[warp][6];
    if (turns_taken[warp][4] > fast_turns + 1) begin
      fail(
          $sformatf(
          "slow ctx 4 took %0d turns against %0d of each fast one", turns_taken[warp][4], fast_turns
          ));
    end
    if (turns_taken[warp][4] + 1 < fast_turns) begin
      fail($sformatf(
           "slow ctx 4 took only %0d turns against %0d of each fast one",
           turns_taken[warp][4],
           fast_turns
           ));
    end
    slow_limit = (turns_taken[warp][4] + 1) * longint'(TURN_CYCLES + 300 + TURN_SLACK);
    if (run_cycles_of[warp][4] > slow_limit) begin
      fail($sformatf(
           "slow ctx 4 held the unit %0d cycles in %0d turns",
           run_cycles_of[warp][4],
           turns_taken[warp][4]
           ));
    end
    if (bytes_moved[warp][5] - bytes_moved[warp][6] > 2 * RESET_BOUND + 16_384 ||
        bytes_moved[warp][6] - bytes_moved[warp][5] > 2 * RESET_BOUND + 16_384) begin
      fail("fast ctx 5 and 6 moved unequal bytes");
    end

    stop[4] <= 1'b1;
    stop[5] <= 1'b1;
    stop[6] <= 1'b1;
    for (int c = 4; c <= 6; c++) job_info[warp][c].valid <= 1'b0;
    wait_cycles(2);
    while (unit_busy[4] || unit_busy[5] || unit_busy[6]) @(posedge clk);
    stop[4] <= 1'b0;
    stop[5] <= 1'b0;
    stop[6] <= 1'b0;
    wait_cycles(2);
  endtask

  task automatic scenario_held();
    longint at;
    longint released;
    seg_status_e status;
    int flow;
    longint done_before[CTXS];
    flow = int'(UNIT_FLOW);

    // A held best-effort context gives the unit up at its boundary
    offer_job(flow, 4, now_time, 0, 12, 0, 0);
    wait_start(flow, 4, 40, at);
    wait_cycles(100);
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[flow][c];
    offer_job(flow, 5, now_time, 0, 2, 0, 0);
    flow_held[4] <= 1'b1;
    wait_release(flow, 4, 2000, status, released);
    wait_start(flow, 5, START_BOUND, at);

    // Alone and held, it is not started until the flag falls
    wait_done(flow, 5, int'(done_before[5]) + 1, 10_000);
    wait_cycles(1000);
    flow_held[4] <= 1'b0;
    wait_start(flow, 4, START_BOUND, at);

    // A held deadline context still gets the unit
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[flow][c];
    flow_held[1] <= 1'b1;
    offer_job(flow, 1, now_time + 100_000, 0, 1, 0, 0);
    wait_start(flow, 1, 2000, at);
    wait_done(flow, 1, int'(done_before[1]) + 1, 10_000);
    flow_held[1] <= 1'b0;
    stop[4] <= 1'b1;
    job_info[flow][4].valid <= 1'b0;
    wait_cycles(2);
    while (unit_busy[4]) @(posedge clk);
    stop[4] <= 1'b0;
  endtask

  // Deficit bounds, rounds, weights, the quantum floor, and abort and reset
  // of a context at either bound. The deficit model checks every value.
  task automatic scenario_bounds();
    longint at;
    int warp;
    int pyr;
    warp = int'(UNIT_WARP);
    pyr  = int'(UNIT_PYR);

    // A context running alone falls to D_MIN, and idle ones rise to D_MAX
    offer_job(warp, 4, now_time, 0, 400, 0, 0);
    wait_start(warp, 4, 40, at);
    wait_deficit(6, 4096, 20_000);
    wait_deficit(4, -4096, 20_000);

    // Abort at D_MIN keeps the deficit and gains no round, reset clears it
    stop_hold[4] = 1;
    stop_hold[6] = 1;
    stop[4] <= 1'b1;
    job_info[warp][4].valid <= 1'b0;
    wait_cycles(2);
    while (unit_busy[4]) @(posedge clk);
    check_abort_reset(4, -4096, "D_MIN");

    // Abort at D_MAX, then reset
    stop[6] <= 1'b1;
    offer_job(warp, 4, now_time, 0, 400, 0, 0);
    check_abort_reset(6, 4096, "D_MAX");

    // The owed context goes first and shares equally once it has spent D_MAX
    wait_deficit(5, 4096, 20_000);
    offer_job(warp, 5, now_time, 0, 400, 0, 0);
    wait_start(warp, 5, 2000, at);
    offer_job(warp, 6, now_time, 0, 400, 0, 0);
    wait_cycles(6000);

    // A weight change takes effect at the next round, weight 0 counts as 1
    ctx_cfg[4].weight <= 8'd3;
    ctx_cfg[7].weight <= 8'd0;
    offer_job(pyr, 7, now_time, 0, 400, 0, 0);
    offer_job(pyr, 3, now_time, 0, 400, 0, 0);
    wait_start(pyr, 7, 2000, at);
    wait_cycles(6000);
    if (dut.u_deficit.bound_r[4] != 40'(3 * 4096) || dut.u_deficit.bound_r[7] != 40'(4096)) begin
      fail("bounds not taken from the weights at a round");
    end

    // A quantum below 256 acts as 256
    drr_quantum <= 24'd0;
    wait_cycles(6000);
    if (dut.u_deficit.bound_r[5] != 40'(4096)) fail("quantum 0 not held at its floor");
    drr_quantum <= 24'd256;
    wait_cycles(2000);
    if (d_floor_hits == 0 || d_ceiling_hits == 0) fail("deficit bounds not clamped");

    // End all jobs
    for (int c = 3; c < CTXS; c++) begin
      stop[c] <= 1'b1;
      for (int u = 0; u < UNITS; u++) job_info[u][c].valid <= 1'b0;
    end
    wait_cycles(2);
    while (unit_busy[3] || unit_busy[4] || unit_busy[5] || unit_busy[6] || unit_busy[7]) begin
      @(posedge clk);
    end
    for (int c = 3; c < CTXS; c++) stop[c] <= 1'b0;
    for (int c = 0; c < CTXS; c++) stop_hold[c] = 0;

    // Charges of at most one byte a cycle reach the floor through every value
    // above it, so a clamp one byte early would show
    setup_stub(pyr, 400, 400, 40, 0, 1, 0);
    wait_cycles(20);
    offer_job(pyr, 3, now_time, 0, 2, 0, 0);
    wait_start(pyr, 3, 200, at);
    wait_deficit(3, -4096, 40_000);
    stop[3] <= 1'b1;
    job_info[pyr][3].valid <= 1'b0;
    wait_cycles(2);
    while (unit_busy[3]) @(posedge clk);
  endtask

  function automatic longint deficit_of(int c);
    return longint'($signed(dut.u_deficit.deficit_r[c]));
  endfunction

  // A stopped context keeps its deficit and gains no round, and its reset
  // clears it (a round may follow at once)
  task automatic check_abort_reset(int c, longint held, string bound);
    wait_cycles(600);
    if (deficit_of(c) != held) begin
      fail($sformatf("aborted context at %s did not keep its deficit (%0d)", bound, deficit_of(c)));
    end
    stop[c] <= 1'b0;
    wait_cycles(4);
    if (deficit_of(c) < 0 || deficit_of(c) > quantum(c)) begin
      fail($sformatf("reset of a context at %s did not clear it", bound));
    end
  endtask

  task automatic wait_deficit(int c, longint value, int limit);
    int n;
    n = 0;
    while ($signed(
        dut.u_deficit.deficit_r[c]
    ) != value) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("deficit of ctx %0d did not reach %0d within %0d cycles", c, value, limit));
        return;
      end
    end
  endtask

  // A blocked context whose own warp strip is given up is boosted until the
  // release, so that its earlier work, which holds the discard gate, drains.
  // The stub holds the release as long as the gate would.
  task automatic scenario_drain_give_up();
    longint at;
    longint released;
    seg_status_e status;
    int warp;
    longint done_before[CTXS];
    warp = int'(UNIT_WARP);
    for (int c = 0; c < CTXS; c++) done_before[c] = done_count[warp][c];

    // Blocked while its strip is given up
    g_stub[3].u_stub.give_up_delay = 1_000_000;
    offer_job(warp, 6, now_time, 0, 1, 0, 0);
    wait_start(warp, 6, 40, at);
    wait_cycles(700);
    ctx_stall[6] <= 1'b1;
    ctx_blocked[6] <= 1'b1;
    offer_job(warp, 7, now_time, 0, 1, 0, 0);
    expect_give_up(warp, TURN_CYCLES + GIVE_UP_CYCLES + 200);
    expect_boost(6, warp, 4);
    repeat (200) begin
      if (!unit_boost[warp][6]) fail("boost dropped while the give-up waits");
      if (unit_boost[warp][7]) fail("boost of the waiting context");
      @(posedge clk);
    end
    g_stub[3].u_stub.give_up_delay = 3;
    wait_release(warp, 6, 40, status, released);
    if (status != SEG_SUSPENDED) fail("given-up warp strip not suspended");
    ctx_stall[6] <= 1'b0;
    ctx_blocked[6] <= 1'b0;
    wait_done(warp, 7, int'(done_before[7]) + 1, 40_000);
    wait_done(warp, 6, int'(done_before[6]) + 1, 40_000);

    // Not boosted for its give-up while it is only slow
    g_stub[3].u_stub.give_up_delay = 1_000_000;
    offer_job(warp, 6, now_time, 0, 1, 0, 0);
    wait_start(warp, 6, 40, at);
    wait_cycles(700);
    ctx_stall[6] <= 1'b1;
    offer_job(warp, 7, now_time, 0, 1, 0, 0);
    expect_give_up(warp, TURN_CYCLES + GIVE_UP_CYCLES + 200);
    repeat (200) begin
      if (unit_boost[warp][6]) fail("boost of a given-up context that is not blocked");
      @(posedge clk);
    end
    g_stub[3].u_stub.give_up_delay = 3;
    wait_release(warp, 6, 40, status, released);
    if (status != SEG_SUSPENDED) fail("given-up warp strip not suspended");
    ctx_stall[6] <= 1'b0;
    wait_done(warp, 7, int'(done_before[7]) + 2, 40_000);
    wait_done(warp, 6, int'(done_before[6]) + 2, 40_000);
  endtask

  // Stalled best-effort segments given up on every unit
  // Ctx 6's warp strip stalls in mid-strip, is given up for ctx 7 and is
  // started again as a redo once ctx 7's strip has run
  task automatic give_up_warp_strip();
    longint at;
    longint released;
    seg_status_e status;
    int warp;
    warp = int'(UNIT_WARP);
    offer_job(warp, 6, now_time, 0, 1, 0, 0);
    wait_start(warp, 6, 40, at);
    wait_cycles(700);
    ctx_stall[6] <= 1'b1;
    offer_job(warp, 7, now_time, 0, 1, 0, 0);
    expect_give_up(warp, TURN_CYCLES + GIVE_UP_CYCLES + 200);
    wait_release(warp, 6, 40, status, released);
    if (status != SEG_SUSPENDED) fail("given-up warp strip not suspended");
    ctx_stall[6] <= 1'b0;
    wait_start(warp, 7, 40, at);
    wait_start(warp, 6, 40_000, at);
  endtask

  task automatic scenario_giveup();
    longint at;
    longint released;
    seg_status_e status;
    int pyr;
    int flow;
    int warp;
    pyr  = int'(UNIT_PYR);
    flow = int'(UNIT_FLOW);
    warp = int'(UNIT_WARP);

    // Pyramid: stalled after its turn ended, given up exactly once the count is full
    offer_job(pyr, 4, now_time, 0, 2, 0, 0);
    wait_start(pyr, 4, 40, at);
    offer_job(pyr, 5, now_time, 0, 3, 0, 0);
    while (!preempt[pyr]) @(posedge clk);
    ctx_stall[4] <= 1'b1;
    expect_give_up(pyr, GIVE_UP_CYCLES + 20);
    @(posedge clk);
    if (give_up_at[pyr] != stall_full_at[pyr] + 2) begin
      fail($sformatf(
           "pyramid give-up %0d cycles after the count was full",
           give_up_at[pyr] - stall_full_at[pyr]
           ));
    end
    wait_release(pyr, 4, 40, status, released);
    if (status != SEG_SUSPENDED) fail("given-up pyramid strip not suspended");
    ctx_stall[4] <= 1'b0;
    wait_start(pyr, 5, 40, at);

    // Its redo is not given up again unless its context is blocked
    wait_start(pyr, 4, 20_000, at);
    if (!start[pyr].resume || start[pyr].resume_point != 0) fail("pyramid redo not resumed at 0");
    ctx_stall[4] <= 1'b1;
    wait_cycles(TURN_CYCLES + GIVE_UP_CYCLES + 800);
    if (give_up[pyr]) fail("redo given up while its context is not blocked");
    ctx_blocked[4] <= 1'b1;
    expect_give_up(pyr, 8);
    wait_release(pyr, 4, 40, status, released);
    ctx_blocked[4] <= 1'b0;
    ctx_stall[4]   <= 1'b0;
    wait_done(pyr, 5, 1, 40_000);
    wait_done(pyr, 4, 1, 40_000);

    // Not while a deadline candidate waits: the context is boosted instead
    offer_job(pyr, 4, now_time, 0, 1, 0, 0);
    wait_start(pyr, 4, 40, at);
    offer_job(pyr, 5, now_time, 0, 1, 0, 0);
    ctx_stall[4] <= 1'b1;
    wait_cycles(300);
    offer_job(pyr, 1, now_time + 100_000, 0, 1, 0, 0);
    repeat (TURN_CYCLES + GIVE_UP_CYCLES + 800) begin
      if (give_up[pyr]) fail("give-up while a deadline candidate waits");
      @(posedge clk);
    end
    if (!unit_boost[pyr][4]) fail("stalled context not boosted for the deadline candidate");
    ctx_stall[4] <= 1'b0;
    wait_done(pyr, 1, 1, 40_000);
    wait_done(pyr, 4, 2, 40_000);
    wait_done(pyr, 5, 2, 40_000);

    // Flow row given up and redone from its start
    offer_job(flow, 4, now_time, 0, 4, 0, 0);
    wait_start(flow, 4, 40, at);
    ctx_stall[4] <= 1'b1;
    offer_job(flow, 5, now_time, 0, 2, 0, 0);
    expect_give_up(flow, TURN_CYCLES + GIVE_UP_CYCLES + 200);
    wait_release(flow, 4, 40, status, released);
    if (status != SEG_SUSPENDED) fail("given-up flow row not suspended");
    ctx_stall[4] <= 1'b0;
    wait_start(flow, 5, 40, at);
    wait_start(flow, 4, 40_000, at);
    if (!start[flow].resume || start[flow].resume_point != 0) fail("flow redo not resumed at 0");
    wait_done(flow, 5, 1, 40_000);
    wait_done(flow, 4, 1, 40_000);

    // Warp strip given up at its row in progress
    give_up_warp_strip();
    if (!start[warp].resume || start[warp].resume_point == 0) fail("warp redo not at its row");
    wait_done(warp, 7, 1, 40_000);
    wait_done(warp, 6, 1, 40_000);

    // A redo suspended for a deadline strip is still the redo when it resumes
    give_up_warp_strip();
    offer_job(warp, 1, now_time, 0, 1, 0, 0);
    wait_release(warp, 6, 2000, status, released);
    if (status != SEG_SUSPENDED) fail("redo not suspended for the deadline strip");
    wait_start(warp, 1, 40, at);
    offer_job(warp, 3, now_time, 0, 4, 0, 0);
    wait_start(warp, 6, 60_000, at);
    ctx_stall[6] <= 1'b1;
    repeat (TURN_CYCLES + GIVE_UP_CYCLES + 800) begin
      if (give_up[warp]) fail("resumed redo given up while its context is not blocked");
      @(posedge clk);
    end
    ctx_stall[6] <= 1'b0;
    wait_done(warp, 1, 1, 40_000);
    wait_done(warp, 6, 2, 40_000);
    wait_done(warp, 7, 2, 40_000);
    wait_done(warp, 3, 1, 80_000);

    // A stream strip is never given up
    grant_count[1] = 1;
    offer_job(warp, 5, now_time, 0, 1, 1, 1);
    wait_start(warp, 5, 40, at);
    ctx_stall[5] <= 1'b1;
    offer_job(warp, 4, now_time, 0, 1, 0, 0);
    repeat (TURN_CYCLES + GIVE_UP_CYCLES + 800) begin
      if (give_up[warp]) fail("stream strip given up");
      @(posedge clk);
    end
    ctx_stall[5] <= 1'b0;
    wait_done(warp, 5, 1, 40_000);
    wait_done(warp, 4, 1, 40_000);

    if (given_up[pyr] != 2 || given_up[flow] != 1 || given_up[warp] != 2) begin
      fail("give-ups not as many as expected");
    end
  endtask

  // Depth rows: a stalled best-effort row is given up once its turn has ended and
  // redone from its start, a redo is given up again only while its context is
  // blocked, and a deadline depth job gets a boost rather than a give-up
  task automatic scenario_dep_giveup();
    longint at;
    longint released;
    seg_status_e status;
    int dep;
    dep = int'(UNIT_DEP);

    offer_job(dep, 4, now_time, 0, 2, 0, 0);
    wait_start(dep, 4, 40, at);
    offer_job(dep, 5, now_time, 0, 3, 0, 0);
    while (!preempt[dep]) @(posedge clk);
    ctx_stall[4] <= 1'b1;
    expect_give_up(dep, GIVE_UP_CYCLES + 20);
    @(posedge clk);
    if (give_up_at[dep] != stall_full_at[dep] + 2) begin
      fail($sformatf(
           "depth give-up %0d cycles after the count was full", give_up_at[dep] - stall_full_at[dep]
           ));
    end
    if (!give_up_ctx[dep][4] || give_up_ctx[dep] != 8'h10) fail("depth give-up context");
    wait_release(dep, 4, 40, status, released);
    if (status != SEG_SUSPENDED) fail("given-up depth row not suspended");
    ctx_stall[4] <= 1'b0;
    wait_start(dep, 5, 40, at);

    wait_start(dep, 4, 40_000, at);
    if (!start[dep].resume || start[dep].resume_point != 0) fail("depth redo not resumed at 0");
    ctx_stall[4] <= 1'b1;
    wait_cycles(TURN_CYCLES + GIVE_UP_CYCLES + 800);
    if (give_up[dep]) fail("depth redo given up while its context is not blocked");
    ctx_blocked[4] <= 1'b1;
    expect_give_up(dep, 8);
    wait_release(dep, 4, 40, status, released);
    ctx_blocked[4] <= 1'b0;
    ctx_stall[4]   <= 1'b0;
    wait_done(dep, 5, 1, 60_000);
    wait_done(dep, 4, 1, 60_000);

    offer_job(dep, 4, now_time, 0, 1, 0, 0);
    wait_start(dep, 4, 40, at);
    offer_job(dep, 5, now_time, 0, 1, 0, 0);
    ctx_stall[4] <= 1'b1;
    wait_cycles(300);
    offer_job(dep, 2, now_time + 100_000, 0, 1, 0, 0);
    repeat (TURN_CYCLES + GIVE_UP_CYCLES + 800) begin
      if (give_up[dep]) fail("depth give-up while a deadline candidate waits");
      @(posedge clk);
    end
    if (!unit_boost[dep][4]) fail("stalled depth context not boosted for the deadline job");
    for (int u = 0; u < UNITS; u++) begin
      if (u != dep && unit_boost[u][4]) fail("depth boost raised on another unit");
    end
    ctx_stall[4] <= 1'b0;
    wait_done(dep, 2, 1, 60_000);
    wait_done(dep, 4, 2, 60_000);
    wait_done(dep, 5, 2, 60_000);

    if (given_up[dep] != 2) fail("depth give-ups not as many as expected");
  endtask

  // A best-effort stream strip whose context is blocked is boosted once its
  // turn has ended and it has stalled for the give-up count, and keeps the
  // boost until its release. One that is only slow is not boosted.
  task automatic scenario_stream_stuck();
    longint at;
    longint released;
    seg_status_e status;
    int warp;
    longint stalled_at;
    warp = int'(UNIT_WARP);

    // Blocked: boosted a few cycles after the count is full, never given up
    grant_count[1] = 1;
    offer_job(warp, 5, now_time, 0, 1, 1, 1);
    wait_start(warp, 5, 40, at);
    offer_job(warp, 4, now_time, 0, 1, 0, 0);
    wait_cycles(TURN_CYCLES + 200);
    if (unit_boost[warp][5]) fail("stream strip boosted before it stalled");
    ctx_stall[5]   <= 1'b1;
    ctx_blocked[5] <= 1'b1;
    stalled_at = cycle;
    while (!unit_boost[warp][5]) begin
      if (give_up[warp]) fail("stream strip given up");
      if (release_valid[warp]) fail("stream strip released while stalled");
      if (cycle - stalled_at > GIVE_UP_CYCLES + 40) begin
        fail("blocked stream strip not boosted");
        break;
      end
      @(posedge clk);
    end
    if (unit_boost[warp][5] && cycle - stall_full_at[warp] > STUCK_SLACK) begin
      fail($sformatf("stream strip boosted %0d cycles after the count was full",
                     cycle - stall_full_at[warp]));
    end
    repeat (500) begin
      if (!unit_boost[warp][5]) fail("boost of the stuck stream strip dropped");
      if (give_up[warp] || preempt[warp]) fail("stream strip given up or preempted");
      @(posedge clk);
    end

    // Unblocked, it keeps the boost until the release and then drops it
    ctx_stall[5]   <= 1'b0;
    ctx_blocked[5] <= 1'b0;
    while (!(release_valid[warp] && int'(release_info[warp].ctx) == 5)) begin
      if (!unit_boost[warp][5]) fail("boost dropped before the stream strip was released");
      if (cycle - stalled_at > 40_000) begin
        fail("stream strip not released");
        break;
      end
      @(posedge clk);
    end
    status = release_info[warp].status;
    if (status != SEG_DONE) fail("stuck stream strip not finished");
    wait_cycles(4);
    if (unit_boost[warp][5] && !m_hold_on[warp][5]) fail("boost kept after the release");
    wait_done(warp, 5, 1, 40_000);
    wait_done(warp, 4, 1, 40_000);

    // Only slow: stalled as long, never boosted
    grant_count[1] = 1;
    offer_job(warp, 5, now_time, 0, 1, 1, 1);
    wait_start(warp, 5, 40, at);
    offer_job(warp, 4, now_time, 0, 1, 0, 0);
    wait_cycles(TURN_CYCLES + 200);
    ctx_stall[5] <= 1'b1;
    repeat (GIVE_UP_CYCLES + 800) begin
      if (unit_boost[warp][5]) fail("boost of a slow stream strip that is not blocked");
      if (give_up[warp]) fail("stream strip given up");
      @(posedge clk);
    end
    ctx_stall[5] <= 1'b0;
    wait_done(warp, 5, 2, 40_000);
    wait_done(warp, 4, 2, 40_000);
    if (given_up[warp] != 0) fail("stream strip given up");
  endtask

  // A best-effort scatter job's turn ends when another one is offered, even
  // under the lock, and its give-up restarts it from row 0 after the other job
  task automatic scenario_scatter_giveup();
    longint at;
    longint released;
    seg_status_e status;
    int scat;
    scat = int'(UNIT_SCAT);

    // Scatter job given up after two rows, restarted from row 0 after the other job
    offer_job(scat, 4, now_time, 0, 8, 0, 0);
    wait_start(scat, 4, 40, at);
    wait_release(scat, 4, 200, status, released);
    wait_release(scat, 4, 200, status, released);
    ctx_stall[4] <= 1'b1;
    offer_job(scat, 5, now_time, 0, 3, 0, 0);
    expect_give_up(scat, GIVE_UP_CYCLES + 200);
    wait_release(scat, 4, 40, status, released);
    if (status != SEG_SUSPENDED) fail("given-up scatter row not suspended");
    ctx_stall[4] <= 1'b0;
    wait_start(scat, 5, 40, at);
    wait_start(scat, 4, 40_000, at);
    if (start[scat].index != 0 || start[scat].resume) fail("given-up scatter job not restarted");
    wait_done(scat, 5, 1, 40_000);
    wait_done(scat, 4, 1, 40_000);
    if (given_up[scat] != 1) fail("scatter give-ups not as many as expected");
  endtask

  task automatic expect_give_up(int u, int limit);
    int n;
    n = 0;
    while (!give_up[u]) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("unit %0d: no give-up within %0d cycles", u, limit));
        return;
      end
    end
  endtask

  // Test setup
  task automatic setup_defaults();
    max_cycles = 200_000;
    run_cycles = 50_000;
    gap_max = 200;
    slack_min = -2000;
    slack_max = 40_000;
    tie_step = 0;
    spread_parts = 0;
    dl_seg_max = 0;
    interval_max = 3000;
    stream_per_mille = 0;
    grant_per_mille = 0;
    stop_per_million = 0;
    check_drr = 1;
    drain_by_stop = 0;
    drr_quantum = 24'h1000;
    flow_quantum = 24'h4000;
    time_base = 64'd1000;
    for (int u = 0; u < UNITS; u++) begin
      seg_min[u] = 1;
      seg_max[u] = 6;
      for (int c = 0; c < CTXS; c++) job_enable[u][c] = 0;
    end
    for (int c = 0; c < CTXS; c++) begin
      ctx_cfg[c] = '0;
      ctx_cfg[c].weight = 8'd1;
      ctx_cfg[c].deadline_class = c < 3;
    end
  endtask

  task automatic setup_stub(int u, int min_rows, int max_rows, int row_cycles, int ready_delay,
                            int byte_rate, int error_per_mille);
    case (u)
      0: begin
        g_stub[0].u_stub.min_rows = min_rows;
        g_stub[0].u_stub.max_rows = max_rows;
        g_stub[0].u_stub.row_cycles = row_cycles;
        g_stub[0].u_stub.ready_delay = ready_delay;
        g_stub[0].u_stub.byte_rate = byte_rate;
        g_stub[0].u_stub.error_per_mille = error_per_mille;
      end
      1: begin
        g_stub[1].u_stub.min_rows = min_rows;
        g_stub[1].u_stub.max_rows = max_rows;
        g_stub[1].u_stub.row_cycles = row_cycles;
        g_stub[1].u_stub.ready_delay = ready_delay;
        g_stub[1].u_stub.byte_rate = byte_rate;
        g_stub[1].u_stub.error_per_mille = error_per_mille;
      end
      2: begin
        g_stub[2].u_stub.min_rows = min_rows;
        g_stub[2].u_stub.max_rows = max_rows;
        g_stub[2].u_stub.row_cycles = row_cycles;
        g_stub[2].u_stub.ready_delay = ready_delay;
        g_stub[2].u_stub.byte_rate = byte_rate;
        g_stub[2].u_stub.error_per_mille = error_per_mille;
      end
      3: begin
        g_stub[3].u_stub.min_rows = min_rows;
        g_stub[3].u_stub.max_rows = max_rows;
        g_stub[3].u_stub.row_cycles = row_cycles;
        g_stub[3].u_stub.ready_delay = ready_delay;
        g_stub[3].u_stub.byte_rate = byte_rate;
        g_stub[3].u_stub.error_per_mille = error_per_mille;
      end
      default: begin
        g_stub[4].u_stub.min_rows = min_rows;
        g_stub[4].u_stub.max_rows = max_rows;
        g_stub[4].u_stub.row_cycles = row_cycles;
        g_stub[4].u_stub.ready_delay = ready_delay;
        g_stub[4].u_stub.byte_rate = byte_rate;
        g_stub[4].u_stub.error_per_mille = error_per_mille;
      end
    endcase
  endtask

  task automatic setup_test();
    int other;
    setup_defaults();
    for (int u = 0; u < UNITS; u++) setup_stub(u, 1, 8, 8, 2, 32, 0);
    if (test_name inside {"edf", "edf_wrap", "edf_parts", "stop", "reset", "random"}) begin
      g_stub[UNIT_PYR].u_stub.drain_min  = 0;
      g_stub[UNIT_PYR].u_stub.drain_max  = 300;
      g_stub[UNIT_FLOW].u_stub.drain_min = 0;
      g_stub[UNIT_FLOW].u_stub.drain_max = 300;
      g_stub[UNIT_SCAT].u_stub.drain_min = 0;
      g_stub[UNIT_SCAT].u_stub.drain_max = 300;
      g_stub[UNIT_WARP].u_stub.drain_min = 0;
      g_stub[UNIT_WARP].u_stub.drain_max = 300;
      g_stub[UNIT_DEP].u_stub.drain_min = 0;
      g_stub[UNIT_DEP].u_stub.drain_max = 300;
    end
    case (test_name)
      "edf", "edf_wrap": begin
        // Deadlines in coarse steps for ties, and a time base near the wrap.
        // The edf run ends just before the wrap, and the edf_wrap run goes
        // across it with work in flight.
        time_base = (test_name == "edf") ? 64'hFFFF_FFFF_FFFF_0000 : 64'hFFFF_FFFF_FFFF_FFFF - 64'd20_000;
        tie_step = 4096;
        slack_min = -8192;
        slack_max = 65_536;
        for (int u = 0; u < UNITS; u++) begin
          for (int c = 0; c < CTXS; c++) job_enable[u][c] = 1;
        end
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 5;
        run_cycles = (test_name == "edf") ? 60_000 : 40_000;
      end
      "edf_parts": begin
        // Deadlines that differ in every 16-bit part, with ties in each part, so
        // that the order of the upper parts decides as often as the lowest
        spread_parts = 1;
        tie_step = 4096;
        slack_min = 0;
        slack_max = 8192;
        for (int u = 0; u < UNITS; u++) begin
          for (int c = 0; c < CTXS; c++) job_enable[u][c] = 1;
        end
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 5;
        run_cycles = 40_000;
      end
      "drr", "drr_flow": begin
        // Unequal and equal weights on the warp unit and on the pyramid or,
        // with its own quantum, the flow unit
        check_drr = 1;
        drain_by_stop = 1;
        run_cycles = 300_000;
        max_cycles = 340_000;
        drr_quantum = 24'd2048;
        flow_quantum = 24'd8192;
        dl_seg_max = 3;
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = 0;
        ctx_cfg[0].deadline_class = 1;
        ctx_cfg[1].weight = 1;
        ctx_cfg[2].weight = 1;
        ctx_cfg[3].weight = 1;
        ctx_cfg[4].weight = 2;
        ctx_cfg[5].weight = 4;
        ctx_cfg[6].weight = 3;
        ctx_cfg[7].weight = 0;
        for (int c = 2; c < 6; c++) job_enable[int'(UNIT_WARP)][c] = 1;
        job_enable[int'(UNIT_WARP)][0] = 1;
        other = (test_name == "drr_flow") ? int'(UNIT_FLOW) : int'(UNIT_PYR);
        job_enable[other][1] = 1;
        job_enable[other][6] = 1;
        job_enable[other][7] = 1;
        seg_min[int'(UNIT_WARP)] = 60_000;
        seg_max[int'(UNIT_WARP)] = 60_000;
        seg_min[other] = 60_000;
        seg_max[other] = 60_000;
        setup_stub(int'(UNIT_WARP), 16, 64, 16, 2, 32, 0);
        setup_stub(other, 4, 40, 8, 2, 32, 0);
        gap_max = 3000;
      end
      "inherit", "scatter", "late", "drain", "drain_scatter", "drain_other", "drain_stop",
          "drain_own_start": begin
        // Small quantum, so that only the lock keeps a best-effort scatter job
        run_cycles  = 0;
        max_cycles  = 60_000;
        drr_quantum = 24'd256;
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 3;
        setup_stub(int'(UNIT_WARP), 40, 40, 10, 0, 16, 0);
        setup_stub(int'(UNIT_SCAT), 1, 1, 20, 1, 64, 0);
        setup_stub(int'(UNIT_PYR), 3, 3, 10, 0, 16, 0);
        g_stub[0].u_stub.complete_min = 17;
        g_stub[0].u_stub.complete_max = 17;
      end
      "drr_shared", "dep_drr": begin
        // Contexts of equal weight spread over different units share bytes. In
        // dep_drr one runs on the depth unit alone, three on the depth unit and
        // another unit, and one on the warp unit only.
        check_drr = 1;
        drain_by_stop = 1;
        run_cycles = 300_000;
        max_cycles = 340_000;
        drr_quantum = 24'd2048;
        flow_quantum = 24'd8192;
        dl_seg_max = 3;
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 3;
        if (test_name == "drr_shared") begin
          job_enable[int'(UNIT_WARP)][0] = 1;
          job_enable[int'(UNIT_WARP)][3] = 1;
          job_enable[int'(UNIT_PYR)][3]  = 1;
          job_enable[int'(UNIT_WARP)][4] = 1;
          job_enable[int'(UNIT_PYR)][5]  = 1;
          job_enable[int'(UNIT_FLOW)][5] = 1;
          job_enable[int'(UNIT_FLOW)][6] = 1;
          job_enable[int'(UNIT_WARP)][7] = 1;
          job_enable[int'(UNIT_FLOW)][7] = 1;
        end else begin
          job_enable[int'(UNIT_DEP)][0] = 1;
          job_enable[int'(UNIT_WARP)][1] = 1;
          job_enable[int'(UNIT_DEP)][3] = 1;
          job_enable[int'(UNIT_DEP)][4] = 1;
          job_enable[int'(UNIT_WARP)][4] = 1;
          job_enable[int'(UNIT_DEP)][5] = 1;
          job_enable[int'(UNIT_PYR)][5] = 1;
          job_enable[int'(UNIT_WARP)][6] = 1;
          job_enable[int'(UNIT_PYR)][7] = 1;
          job_enable[int'(UNIT_DEP)][7] = 1;
        end
        for (int u = 0; u < UNITS; u++) begin
          seg_min[u] = 60_000;
          seg_max[u] = 60_000;
        end
        setup_stub(int'(UNIT_WARP), 16, 64, 16, 2, 32, 0);
        setup_stub(int'(UNIT_PYR), 4, 40, 8, 2, 32, 0);
        setup_stub(int'(UNIT_FLOW), 4, 40, 8, 2, 32, 0);
        setup_stub(int'(UNIT_DEP), 1, 1, 200, 2, 32, 0);
        gap_max = 3000;
      end
      "dep_edf": begin
        // Deadline depth jobs with ties, and best-effort depth jobs behind them,
        // beside random pyramid work
        tie_step = 4096;
        slack_min = -8192;
        slack_max = 65_536;
        for (int c = 0; c < CTXS; c++) begin
          job_enable[int'(UNIT_DEP)][c] = 1;
          job_enable[int'(UNIT_PYR)][c] = c % 2;
          ctx_cfg[c].deadline_class = c < 5;
        end
        g_stub[UNIT_DEP].u_stub.drain_max = 300;
        setup_stub(int'(UNIT_DEP), 1, 6, 10, 3, 32, 0);
        run_cycles = 60_000;
      end
      "quantum_zero": begin
        // A DRR_QUANTUM of 0 acts as 256, with random best-effort work on every unit
        check_drr = 1;
        run_cycles = 60_000;
        drr_quantum = 24'd0;
        flow_quantum = 24'd0;
        for (int u = 0; u < UNITS; u++) begin
          setup_stub(u, 1, 12, 6, 3, 32, 0);
          for (int c = 0; c < CTXS; c++) job_enable[u][c] = 1;
        end
        for (int c = 0; c < CTXS; c++) begin
          ctx_cfg[c].deadline_class = c < 2;
          ctx_cfg[c].weight = 8'(c % 3);
        end
      end
      "drr_bounds": begin
        check_drr   = 1;
        run_cycles  = 0;
        max_cycles  = 200_000;
        drr_quantum = 24'd256;
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 3;
        // Strips of about 4 KB, so a context alone spends past D_MIN
        setup_stub(int'(UNIT_WARP), 64, 64, 16, 1, 16, 0);
        setup_stub(int'(UNIT_PYR), 8, 8, 16, 1, 16, 0);
      end
      "giveup", "scatter_giveup", "drain_give_up", "stream_stuck", "dep_giveup": begin
        check_drr    = 1;
        run_cycles   = 0;
        max_cycles   = 300_000;
        drr_quantum  = 24'h10000;
        flow_quantum = 24'd8192;
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 3;
        setup_stub(int'(UNIT_PYR), 20, 20, 400, 0, 2, 0);
        setup_stub(int'(UNIT_FLOW), 2, 2, 4000, 0, 2, 0);
        setup_stub(int'(UNIT_WARP), 30, 30, 300, 0, 2, 0);
        setup_stub(int'(UNIT_SCAT), 1, 1, 20, 0, 2, 0);
        setup_stub(int'(UNIT_DEP), 1, 1, 8000, 0, 2, 0);
      end
      "drr_slow": begin
        // Strips of 30 rows of 300 cycles, and a 4 KiB quantum
        run_cycles  = 0;
        max_cycles  = 260_000;
        drr_quantum = 24'd4096;
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 3;
        setup_stub(int'(UNIT_WARP), 30, 30, 300, 0, 16, 0);
      end
      "drr_ahead": begin
        // Strips of about 2 KB against a 4 KiB quantum, so rounds come often
        run_cycles  = 0;
        max_cycles  = 120_000;
        drr_quantum = 24'd4096;
        setup_stub(int'(UNIT_WARP), 8, 8, 16, 0, 32, 0);
      end
      "turn", "held": begin
        // Slow segments and quanta too large to be used up within a turn
        run_cycles   = 0;
        max_cycles   = 120_000;
        drr_quantum  = 24'h10000;
        flow_quantum = 24'd8192;
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 3;
        setup_stub(int'(UNIT_FLOW), 2, 2, 400, 0, 1, 0);
        setup_stub(int'(UNIT_WARP), 30, 30, 300, 0, 1, 0);
      end
      "stop": begin
        // Stops in mid-segment and while starts are offered, and failed segments
        for (int u = 0; u < UNITS; u++) begin
          setup_stub(u, 1, 10, 8, 6, 32, 5);
          for (int c = 0; c < CTXS; c++) job_enable[u][c] = 1;
        end
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = (c % 2) == 0;
        stop_per_million = 300;
        stream_per_mille = 200;
        grant_per_mille = 20;
        run_cycles = 60_000;
      end
      "reset": begin
        for (int u = 0; u < UNITS; u++) begin
          setup_stub(u, 1, 12, 6, 3, 32, 0);
          for (int c = 0; c < CTXS; c++) job_enable[u][c] = 1;
        end
        for (int c = 0; c < CTXS; c++) ctx_cfg[c].deadline_class = c < 4;
        stream_per_mille = 200;
        grant_per_mille = 10;
        run_cycles = 40_000;
      end
      default: begin
        test_name = "random";
        for (int u = 0; u < UNITS; u++) begin
          setup_stub(u, 1, 12, 6, 3, 32, 1);
          for (int c = 0; c < CTXS; c++) job_enable[u][c] = $urandom_range(3, 0) != 0;
        end
        for (int c = 0; c < CTXS; c++) begin
          ctx_cfg[c].deadline_class = 1'($urandom_range(1, 0));
          ctx_cfg[c].weight = 8'($urandom_range(4, 0));
        end
        stream_per_mille = 300;
        grant_per_mille = 10;
        stop_per_million = 40;
        drr_quantum = 24'd512;
        flow_quantum = 24'd2048;
        run_cycles = 120_000;
        max_cycles = 200_000;
      end
    endcase
  endtask

  // Model state after a reset
  task automatic init_model();
    for (int c = 0; c < CTXS; c++) begin
      expected_miss[c] = 0;
      observed_miss[c] = 0;
      busy_mismatch[c] = 0;
    end
    for (int h = 0; h < 3; h++) stop_recent[h] = '0;
    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < CTXS; c++) begin
        m_hold_on[u][c] = 0;
        m_left[u][c] = 0;
      end
    end
    for (int ch = 0; ch < CHANNELS; ch++) grant_count[ch] = 0;
    prev_give_up = '0;
    m_flow_start = '0;
    m_flow_turn  = 0;
    for (int h = 0; h < HIST; h++) begin
      hist_credit[h] = '0;
      for (int c = 0; c < CTXS; c++) hist_room[h][c] = RESET_BOUND;
    end
    for (int h = 0; h < HIST; h++) begin
      for (int u = 0; u < UNITS; u++) begin
        hist_dl[h][u] = '0;
        hist_be[h][u] = '0;
      end
    end
    for (int u = 0; u < UNITS; u++) begin
      m_running[u] = 0;
      m_offer[u] = 0;
      m_holder_valid[u] = 0;
      m_holder[u] = '0;
      m_run_ctx[u] = '0;
      m_run_be[u] = 0;
      m_run_stream[u] = 0;
      m_release_at[u] = -10;
      m_turn[u] = CTXS - 1;
      m_turn_count[u] = 0;
      m_owed_unsure[u] = '0;
      for (int c = 0; c < CTXS; c++) begin
        m_owed[u][c] = '0;
        turns_taken[u][c] = 0;
        run_cycles_of[u][c] = 0;
      end
      m_lock_dropped[u] = 0;
      m_skip_valid[u] = 0;
      m_skip_ctx[u] = 0;
      m_stall[u] = 0;
      m_stall_prev[u] = 0;
      m_stuck_for[u] = 0;
      free_wait[u] = 0;
      starts[u] = 0;
      worst_block[u] = 0;
      block_since[u] = -1;
      for (int c = 0; c < CTXS; c++) begin
        m_open[u][c] = 0;
        m_next[u][c] = 0;
        m_susp[u][c] = 0;
        m_rp[u][c] = 0;
        m_outstanding[u][c] = 0;
        m_ended[u][c] = 0;
        m_error[u][c] = 0;
        m_last_done[u][c] = 0;
        m_wait_low[u][c] = 0;
        m_expect_done[u][c] = 0;
        m_redo[u][c] = 0;
        gap_count[u][c] = $urandom_range(gap_max, 0);
        bytes_moved[u][c] = 0;
        done_count[u][c] = 0;
      end
    end

  endtask

  // Shares of one unit among the contexts that run only there. Contexts of
  // equal weight must stay within 10% of each other. Weighted shares are only
  // reported, because rounds asked for by another unit keep the waiting
  // contexts at D_MAX while the holder spends its own rounds.
  task automatic check_shares();
    for (int u = 0; u < UNITS; u++) begin
      longint total;
      longint weights;
      total   = 0;
      weights = 0;
      for (int c = 0; c < CTXS; c++) begin
        if (job_enable[u][c] && !ctx_cfg[c].deadline_class) begin
          total += bytes_moved[u][c];
          weights += longint'(weight_of(c));
        end
      end
      if (total == 0) continue;
      for (int c = 0; c < CTXS; c++) begin
        if (job_enable[u][c] && !ctx_cfg[c].deadline_class) begin
          $display("unit %0d ctx %0d weight %0d: %0d bytes, share %.4f, weighted share %.4f", u, c,
                   ctx_cfg[c].weight, bytes_moved[u][c], real'(bytes_moved[u][c]) / real'(total),
                   real'(weight_of(c)) / real'(weights));
          for (int o = 0; o < CTXS; o++) begin
            if (o != c && job_enable[u][o] && !ctx_cfg[o].deadline_class && weight_of(
                    o
                ) == weight_of(
                    c
                ) && bytes_moved[u][o] > bytes_moved[u][c] && real
                    '(bytes_moved[u][o] - bytes_moved[u][c]) > 0.1 * real'(bytes_moved[u][o])) begin
              fail($sformatf(
                   "unit %0d: ctx %0d and %0d of equal weight differ by more than 10%%", u, c, o));
            end
          end
        end
      end
    end
  endtask

  // Bytes of each best-effort context over all units, by weight
  task automatic check_totals();
    longint total;
    longint weights;
    longint moved[CTXS];
    longint most;
    longint least;
    total = 0;
    weights = 0;
    most = 0;
    least = -1;
    for (int c = 0; c < CTXS; c++) begin
      moved[c] = 0;
      for (int u = 0; u < UNITS; u++) moved[c] += bytes_moved[u][c];
      if (!ctx_cfg[c].deadline_class) begin
        total += moved[c];
        weights += longint'(weight_of(c));
      end
    end
    if (total == 0) return;
    for (int c = 0; c < CTXS; c++) begin
      if (!ctx_cfg[c].deadline_class) begin
        real share;
        real expected;
        longint scaled;
        share = real'(moved[c]) / real'(total);
        expected = real'(weight_of(c)) / real'(weights);
        scaled = moved[c] / longint'(weight_of(c));
        if (scaled > most) most = scaled;
        if (least < 0 || scaled < least) least = scaled;
        $display("ctx %0d weight %0d: %0d bytes on all units, share %.4f, expected %.4f", c,
                 ctx_cfg[c].weight, moved[c], share, expected);
        if (share < expected * 0.9 || share > expected * 1.1) begin
          fail($sformatf("ctx %0d share %.4f outside 10%% of %.4f", c, share, expected));
        end
      end
    end
    $display("%s: spread of bytes per weight %.1f%% of the most", test_name,
             100.0 * real'(most - least) / real'(most));
  endtask

  function automatic bit all_idle();
    for (int u = 0; u < UNITS; u++) begin
      if (m_running[u] || m_offer[u] || start_valid[u]) return 0;
      for (int c = 0; c < CTXS; c++) begin
        if (m_open[u][c] || m_expect_done[u][c]) return 0;
      end
    end
    return 1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    setup_test();
    test_name = {"sched_", test_name};

    rst_n = 1'b0;
    cycle = 0;
    now_time = time_base;
    errors = 0;
    generating = 0;
    stop = '0;
    drain_force = '0;
    flow_held = '0;
    ctx_stall = '0;
    for (int c = 0; c < CTXS; c++) stop_hold[c] = 0;
    ctx_blocked = '0;
    flow_bytes = '0;
    rounds = 0;
    d_floor_hits = 0;
    d_ceiling_hits = 0;
    choice_checks = 0;
    for (int u = 0; u < UNITS; u++) begin
      give_up_rises[u] = 0;
      given_up[u] = 0;
    end
    for (int c = 0; c < CTXS; c++) begin
      d_quantum[0][c] = 0;
      d_quantum[1][c] = 0;
      d_quantum[2][c] = 0;
      d_quantum[3][c] = 0;
    end
    hold_cycles = 0;
    stream_grant = '0;
    job_info = '0;
    prev_cfg_load = '0;
    prev_preempt = '0;
    suspends = 0;
    resets = 0;
    displacements = 0;
    jobs_done = 0;
    for (int c = 0; c < CTXS; c++) ctx_bytes[c] = 32'hFFFF_0000 + 32'($urandom_range(65535, 0));
    init_model();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "sched_inherit": begin
        scenario_inherit();
        scenario_drain();
      end
      "sched_drain": scenario_drain();
      "sched_drain_scatter": scenario_drain_scatter();
      "sched_drain_other": scenario_drain_other();
      "sched_drain_stop": scenario_drain_stop();
      "sched_drain_own_start": scenario_drain_own_start();
      "sched_drain_give_up": scenario_drain_give_up();
      "sched_scatter": scenario_scatter();
      "sched_late": scenario_late();
      "sched_turn": scenario_turn();
      "sched_held": scenario_held();
      "sched_drr_ahead": scenario_ahead();
      "sched_drr_slow": scenario_slow();
      "sched_drr_bounds": scenario_bounds();
      "sched_giveup": scenario_giveup();
      "sched_scatter_giveup": scenario_scatter_giveup();
      "sched_stream_stuck": scenario_stream_stuck();
      "sched_dep_giveup": scenario_dep_giveup();
      "sched_reset": begin
        // Resets in mid-traffic, each followed by a job in its first free cycle
        generating = 1;
        for (int r = 0; r < 4; r++) begin
          wait_cycles($urandom_range(run_cycles / 4, 1000));
          rst_n <= 1'b0;
          stop <= '0;
          job_info <= '0;
          wait_cycles($urandom_range(4, 1));
          init_model();
          for (int ch = 0; ch < CHANNELS; ch++) grant_count[ch] = 0;
          rst_n <= 1'b1;
          offer_job(int'(UNIT_WARP), 0, now_time + 1000, 100, 2, 0, 0);
          offer_job(int'(UNIT_PYR), 5, now_time, 0, 2, 0, 0);
          resets++;
        end
        wait_cycles(2000);
        generating = 0;
      end
      default: begin
        generating = 1;
        wait_cycles(run_cycles);
        generating = 0;
        if (drain_by_stop) begin
          if (test_name inside {"sched_drr_shared", "sched_dep_drr"}) check_totals();
          else check_shares();
          stop <= '1;
          for (int u = 0; u < UNITS; u++) begin
            for (int c = 0; c < CTXS; c++) job_info[u][c].valid <= 1'b0;
          end
        end
      end
    endcase

    // Drain
    while (!all_idle()) @(posedge clk);
    wait_cycles(40);
    if (test_name == "sched_edf_wrap" && now_time >= time_base) fail("time base did not wrap");
    for (int c = 0; c < CTXS; c++) begin
      if (observed_miss[c] != expected_miss[c]) begin
        fail($sformatf(
             "ctx %0d: %0d misses reported, %0d expected", c, observed_miss[c], expected_miss[c]));
      end
    end
    $display("%s: starts %0d %0d %0d %0d %0d, jobs %0d, suspends %0d, displaced %0d, resets %0d",
             test_name, starts[0], starts[1], starts[2], starts[3], starts[4], jobs_done, suspends,
             displacements, resets);
    $display("%s: worst deadline wait behind other work %0d %0d %0d %0d %0d cycles", test_name,
             worst_block[0], worst_block[1], worst_block[2], worst_block[3], worst_block[4]);
    $display("%s: %0d cycles of boost held for a drain", test_name, hold_cycles);
    $display("%s: %0d refill rounds, %0d floor and %0d ceiling clamps, %0d choices checked",
             test_name, rounds, d_floor_hits, d_ceiling_hits, choice_checks);
    $display("%s: give-ups %0d %0d %0d %0d %0d", test_name, given_up[0], given_up[1], given_up[2],
             given_up[3], given_up[4]);
    for (int c = 0; c < CTXS; c++) begin
      if (expected_miss[c] != 0) $display("%s: ctx %0d misses %0d", test_name, c, expected_miss[c]);
    end

    if (errors == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVEN */
/* verilator lint_on BLKSEQ */
