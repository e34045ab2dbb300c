// Flow unit and gradient unit against the flow model, on a port-level memory
module tb_asw_flow_path;

  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_flow_pkg::*;

  // The memory model and the checks update their state in order inside edge blocks
  /* verilator lint_off BLKSEQ */

  localparam string NAME = "tb_asw_flow_path";
  localparam int MEMORY_WORDS = 1 << 18;
  localparam int JOBS = 6;
  localparam int READ_PORTS = 3;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  string scenario;
  string case_dir;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  logic                           start_valid;
  logic                           start_ready;
  seg_start_t                     start;
  logic                           release_valid;
  seg_release_t                   release_info;
  logic                           complete_valid;
  seg_complete_t                  complete;
  flow_job_t     [   NUM_CTX-1:0] flow_job;
  ctx_cfg_t      [   NUM_CTX-1:0] ctx_cfg;
  logic          [   NUM_CTX-1:0] stop;
  logic                           grad_cmd_valid;
  logic                           grad_cmd_ready;
  grad_cmd_t                      grad_cmd;
  logic                           grad_result_valid;
  logic                           grad_result_ready;
  grad_result_t                   grad_result;
  logic                           grad_idle;
  logic          [READ_PORTS-1:0] rd_req_valid;
  logic          [READ_PORTS-1:0] rd_req_ready;
  mem_req_t      [READ_PORTS-1:0] rd_req;
  logic          [READ_PORTS-1:0] rd_cpl_valid;
  rd_cpl_t       [READ_PORTS-1:0] rd_cpl;
  logic                           wr_req_valid;
  logic                           wr_req_ready;
  mem_req_t                       wr_req;
  logic                           wr_beat_valid;
  logic                           wr_beat_ready;
  wr_beat_t                       wr_beat;
  logic                           wr_cpl_valid;
  wr_cpl_t                        wr_cpl;
  logic          [   NUM_CTX-1:0] ctx_busy;
  logic          [   NUM_CTX-1:0] ctx_held;
  logic          [   NUM_CTX-1:0] write_blocked;
  logic                           give_up;
  logic          [READ_PORTS-1:0] read_hold;
  ctx_t                           give_up_ctx;
  logic          [   NUM_CTX-1:0] grad_stop;

  asw_flow u_flow (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start_valid      (start_valid),
      .o_start_ready      (start_ready),
      .i_start            (start),
      .i_preempt          (1'b0),
      .i_give_up          (give_up),
      .o_release_valid    (release_valid),
      .o_release          (release_info),
      .o_complete_valid   (complete_valid),
      .o_complete         (complete),
      .i_flow_job         (flow_job),
      .i_ctx_cfg          (ctx_cfg),
      .i_stop             (stop),
      .o_grad_cmd_valid   (grad_cmd_valid),
      .i_grad_cmd_ready   (grad_cmd_ready),
      .o_grad_cmd         (grad_cmd),
      .i_grad_result_valid(grad_result_valid),
      .o_grad_result_ready(grad_result_ready),
      .i_grad_result      (grad_result),
      .i_grad_idle        (grad_idle),
      .o_rd_req_valid     (rd_req_valid[2]),
      .i_rd_req_ready     (rd_req_ready[2]),
      .o_rd_req           (rd_req[2]),
      .i_rd_cpl_valid     (rd_cpl_valid[2]),
      .i_rd_cpl           (rd_cpl[2]),
      .o_wr_req_valid     (wr_req_valid),
      .i_wr_req_ready     (wr_req_ready),
      .o_wr_req           (wr_req),
      .o_wr_beat_valid    (wr_beat_valid),
      .i_wr_beat_ready    (wr_beat_ready),
      .o_wr_beat          (wr_beat),
      .i_wr_cpl_valid     (wr_cpl_valid),
      .i_wr_cpl           (wr_cpl),
      .i_wr_eligible      (~write_blocked | stop),
      .o_ctx_busy         (ctx_busy),
      .o_ctx_held         (ctx_held),
      .o_grad_stop        (grad_stop)
  );

  asw_grad u_grad (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_cmd_valid         (grad_cmd_valid),
      .o_cmd_ready         (grad_cmd_ready),
      .i_cmd               (grad_cmd),
      .o_result_valid      (grad_result_valid),
      .i_result_ready      (grad_result_ready),
      .o_result            (grad_result),
      .i_stop              (grad_stop),
      .o_idle              (grad_idle),
      .o_irow_rd_req_valid (rd_req_valid[0]),
      .i_irow_rd_req_ready (rd_req_ready[0]),
      .o_irow_rd_req       (rd_req[0]),
      .i_irow_rd_cpl_valid (rd_cpl_valid[0]),
      .i_irow_rd_cpl       (rd_cpl[0]),
      .o_jtile_rd_req_valid(rd_req_valid[1]),
      .i_jtile_rd_req_ready(rd_req_ready[1]),
      .o_jtile_rd_req      (rd_req[1]),
      .i_jtile_rd_cpl_valid(rd_cpl_valid[1]),
      .i_jtile_rd_cpl      (rd_cpl[1])
  );

  // Memory, jobs and expected words
  logic [31:0] memory[MEMORY_WORDS];
  logic [31:0] expected[int];
  int job_ctx[JOBS];
  int job_segments[JOBS];
  longint save_base[JOBS];
  int latency_max;
  int latency_fixed;
  int write_latency_extra;
  bit write_stall;
  bit error_reads;
  longint error_low;
  longint error_high;

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  task automatic load_case();
    int file;
    int ctx;
    int width;
    int height;
    int top;
    int threshold;
    longint i_base;
    longint j_base;
    longint scratch;
    longint field;
    longint pitch;
    longint save;
    int segments;
    int index;
    logic [31:0] word;
    foreach (memory[i]) memory[i] = '0;
    $readmemh({case_dir, "/memory.hex"}, memory);
    file = $fopen({case_dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "no expected.txt in %s", case_dir);
    while ($fscanf(file, "%h %h", index, word) == 2) expected[index] = word;
    $fclose(file);
    file = $fopen({case_dir, "/jobs.txt"}, "r");
    if (file == 0) $fatal(1, "no jobs.txt in %s", case_dir);
    flow_job = '0;
    ctx_cfg  = '0;
    for (int job = 0; job < JOBS; job++) begin
      if ($fscanf(
              file,
              "%d %d %d %d %d %h %h %h %h %h %h %d",
              ctx,
              width,
              height,
              top,
              threshold,
              i_base,
              j_base,
              scratch,
              field,
              pitch,
              save,
              segments
          ) != 12)
        $fatal(1, "jobs.txt: unparsed line %0d", job);
      job_ctx[job] = ctx;
      job_segments[job] = segments;
      save_base[job] = save;
      flow_job[ctx].width = COORD_W'(width);
      flow_job[ctx].height = COORD_W'(height);
      flow_job[ctx].top_level = 2'(top);
      flow_job[ctx].new_pyramid_base = ADDR_W'(i_base);
      flow_job[ctx].old_pyramid_base = ADDR_W'(j_base);
      flow_job[ctx].scratch_base = ADDR_W'(scratch);
      flow_job[ctx].field_base = ADDR_W'(field);
      flow_job[ctx].field_pitch = 32'(pitch);
      ctx_cfg[ctx].save_base = ADDR_W'(save);
      ctx_cfg[ctx].flow_threshold = 16'(threshold);
    end
    $fclose(file);
  endtask

  // Memory port model. Writes reach memory with their completion, so a field
  // or save read that runs ahead of its write response sees old data, and the
  // model's read-order check flags it on the flow unit's port.
  function automatic bit save_in_flight(int job);
    for (int i = 0; i < u_mem.writes.size(); i++) begin
      if (u_mem.writes[i].req.addr == ADDR_W'(save_base[job])) return 1'b1;
    end
    for (int i = 0; i < u_mem.write_done.size(); i++) begin
      if (u_mem.write_done[i].req.addr == ADDR_W'(save_base[job])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit allowed_word(int ctx, int index);
    for (int job = 0; job < JOBS; job++) begin
      if (job_ctx[job] == ctx && index >= int'(save_base[job] >> 2)
          && index < int'(save_base[job] >> 2) + 64)
        return 1'b1;
    end
    return expected.exists(index);
  endfunction

  int save_writes;
  int save_requests;
  int discards;

  class flow_store extends asw_unit_mem_pkg::asw_unit_mem_store;
    virtual function beat_t read_beat(int port, mem_req_t req, int beat);
      beat_t data;
      for (int w = 0; w < 8; w++) begin
        data[w*32+:32] = memory[((req.addr>>2)+8*beat+w)%MEMORY_WORDS];
      end
      return data;
    endfunction

    virtual function void write_beat(mem_req_t req, int beat, wr_beat_t data, cpl_status_e status);
      for (int w = 0; w < 8; w++) begin
        int index;
        index = int'(req.addr >> 2) + 8 * beat + w;
        if (data.strobe[w*4+:4] != '0) begin
          if (!expected.exists(index)) save_writes++;
          if (data.strobe[w*4+:4] != 4'hF) fail("partial word strobe");
          if (!allowed_word(int'(req.ctx), index))
            fail($sformatf(
                 "context %0d writes word %h outside its field, scratch and save area",
                 req.ctx,
                 index
                 ));
          if (status != CPL_DISCARD) memory[index%MEMORY_WORDS] = data.data[w*32+:32];
        end
      end
    endfunction

    virtual function void error(string message);
      fail(message);
    endfunction

    // The AXI engine completes the given-up context's requests at the read ports unissued
    virtual function cpl_status_e accept_read(int port, mem_req_t req);
      if (give_up && req.ctx == give_up_ctx) begin
        discards++;
        return CPL_DISCARD;
      end
      return CPL_OK;
    endfunction

    virtual function cpl_status_e accept_write(mem_req_t req);
      for (int job = 0; job < JOBS; job++) begin
        if (req.addr == ADDR_W'(save_base[job])) save_requests++;
      end
      return CPL_OK;
    endfunction

    virtual function cpl_status_e read_status(int port, mem_req_t req, int beat,
                                              cpl_status_e status);
      if (status == CPL_OK && port == 2 && error_reads && req.addr >= ADDR_W'(error_low)
          && req.addr < ADDR_W'(error_high))
        return CPL_ERROR;
      return status;
    endfunction

    // A stop that comes while the write waits for its completion drops it too
    virtual function cpl_status_e write_status(mem_req_t req, cpl_status_e status);
      return stop[req.ctx] ? CPL_DISCARD : status;
    endfunction
  endclass

  asw_unit_mem #(
      .READ_PORTS (READ_PORTS),
      .ORDER_CHECK(3'b100)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_stop          (stop),
      .i_rd_latency_min(latency_fixed),
      .i_rd_latency_max(latency_fixed + latency_max),
      .i_wr_latency_min(latency_fixed + write_latency_extra),
      .i_wr_latency_max(latency_fixed + write_latency_extra + latency_max),
      .i_ready_percent (80),
      .i_max_reads     (0),
      .i_max_writes    (0),
      .i_reorder       (1'b0),
      .i_raw_hazard    (1'b1),
      .i_rd_hold       (read_hold & {READ_PORTS{!give_up}}),
      .i_wr_hold       (write_stall),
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
    flow_store store;
    store = new;
    u_mem.store = store;
  end

  // Writes of a context whose eligibility is low, and empty beats that close a stopped row
  longint blocked_since[NUM_CTX];
  int other_writes;
  int pads;
  int saves_kept;

  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready) begin
      if (write_blocked[wr_req.ctx] && !stop[wr_req.ctx] && cycle > blocked_since[wr_req.ctx] + 20)
        fail($sformatf("write of context %0d while it is not eligible", wr_req.ctx));
      if (wr_req.ctx != ctx_t'(job_ctx[0]) && write_blocked[job_ctx[0]]) other_writes++;
    end
    if (rst_n && u_flow.u_write.pad_push) pads++;
    if (rst_n && u_flow.u_segment.save_kept) saves_kept++;
  end

  // A held flag needs a write blocked for the hold time
  localparam int HOLD_CYCLES = 512;
  logic [NUM_CTX-1:0] held_before;

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (rst_n && ctx_held[c] && !held_before[c] &&
          (!write_blocked[c] || cycle < blocked_since[c] + HOLD_CYCLES)) begin
        fail($sformatf(
             "context %0d flagged held without a write blocked for %0d cycles", c, HOLD_CYCLES));
      end
    end
    held_before <= rst_n ? ctx_held : '0;
  end

  // Segment bookkeeping
  seg_index_t released[NUM_CTX][$];
  int completions[NUM_CTX];
  seg_status_e last_release;
  bit stop_seen[NUM_CTX];

  bit release_seen;
  int give_ups;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (cycle > 1 && (start_ready || release_valid || complete_valid || grad_cmd_valid
          || |rd_req_valid || wr_req_valid || wr_beat_valid))
        fail("valid or ready output high in reset");
      foreach (released[c]) released[c].delete();
    end else begin
      if (release_valid) begin
        last_release = release_info.status;
        release_seen = 1'b1;
        if (release_info.status == SEG_SUSPENDED) begin
          give_ups++;
          if (release_info.resume_point != '0) fail("given-up row with a resume point above 0");
          if (!grad_idle) fail("given-up row released with the gradient unit busy");
          for (int p = 0; p < READ_PORTS; p++) begin
            if (rd_req_valid[p] && rd_req[p].ctx == release_info.ctx)
              fail($sformatf("given-up row released with a read presented on port %0d", p));
            for (int k = 0; k < u_mem.reads[p].size(); k++) begin
              if (u_mem.reads[p][k].req.ctx == release_info.ctx)
                fail($sformatf("given-up row released with a read in flight on port %0d", p));
            end
          end
        end
        if (release_info.status == SEG_DONE) released[release_info.ctx].push_back(start.index);
      end
      if (complete_valid) begin
        if (released[complete.ctx].size() == 0) begin
          fail($sformatf("completion of context %0d without a released segment", complete.ctx));
        end else begin
          if (complete.index != released[complete.ctx][0])
            fail(
                $sformatf(
                "completion of segment %0d, expected %0d", complete.index, released[complete.ctx][0]
                ));
          // A row whose writes meet a stop completes with an error
          if (complete.status != SEG_DONE && !(stop_seen[complete.ctx] && complete.status == SEG_ERROR))
            fail($sformatf("segment %0d completed with status %0d", complete.index, complete.status
                 ));
          void'(released[complete.ctx].pop_front());
          completions[complete.ctx]++;
        end
      end
    end
  end

  // One segment through the start handshake to its release. With a delay of
  // 0 or more, give-up rises that many cycles after the handshake unless the
  // row has been released by then. The scheduler drops give-up in the cycle
  // after it sees the release.
  task automatic offer_segment(int ctx, int index, bit resume, int give_up_delay,
                               output seg_status_e status);
    @(negedge clk);
    start_valid = 1'b1;
    start.ctx = ctx_t'(ctx);
    start.index = seg_index_t'(index);
    start.resume = resume;
    start.resume_point = '0;
    release_seen = 1'b0;
    do @(posedge clk); while (!start_ready);
    @(negedge clk);
    start_valid = 1'b0;
    if (give_up_delay >= 0) begin
      for (int k = 0; k < give_up_delay && !release_seen; k++) @(negedge clk);
      if (!release_seen) raise_give_up(ctx);
    end
    while (!release_seen) @(negedge clk);
    give_up = 1'b0;
    status  = last_release;
  endtask

  task automatic start_segment(int ctx, int index, bit resume, seg_status_e expect_status);
    seg_status_e status;
    offer_segment(ctx, index, resume, -1, status);
    if (status != expect_status)
      fail($sformatf("context %0d segment %0d released with status %0d", ctx, index, status));
  endtask

  task automatic run_segment(int ctx, int index, seg_status_e expect_status);
    start_segment(ctx, index, 1'b0, expect_status);
  endtask

  task automatic resume_segment(int ctx, int index, seg_status_e expect_status);
    start_segment(ctx, index, 1'b1, expect_status);
  endtask

  task automatic raise_give_up(int ctx);
    give_up_ctx = ctx_t'(ctx);
    give_up = 1'b1;
  endtask

  // Sweep k of the running row, with results on their way
  task automatic wait_sweep(int k);
    do
      @(negedge clk);
    while (!(u_flow.sweep && u_flow.issue_sweep_r == 2'(k) && u_flow.in_flight != '0 &&
             32'(u_flow.in_flight) * 2 >= 32'(u_flow.row_blocks)));
  endtask

  function automatic bit restore_in_flight(int job);
    for (int k = 0; k < u_mem.reads[2].size(); k++) begin
      if (u_mem.reads[2][k].req.addr == ADDR_W'(save_base[job])) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_completions(int ctx, int count);
    while (completions[ctx] < count) @(negedge clk);
  endtask

  task automatic check_job(int job);
    int mismatches;
    mismatches = 0;
    foreach (expected[index]) begin
      if (int'(index) >= JOB_BASE(
              job
          ) && int'(index) < JOB_BASE(
              job + 1
          ) && memory[index] !== expected[index]) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf(
               "job %0d word %h: %h, expected %h", job, index, memory[index], expected[index]));
      end
    end
    $display("job %0d checked, %0d words differ", job, mismatches);
  endtask

  task automatic check_finished(int job);
    wait_completions(job_ctx[job], job_segments[job]);
    check_job(job);
  endtask

  function automatic int JOB_BASE(int job);
    return job * 'h8000;
  endfunction

  task automatic clear_fields();
    foreach (expected[index]) memory[index] = 32'hDEAD_BEEF;
  endtask

  task automatic clear_job(int job);
    foreach (expected[index]) begin
      if (int'(index) >= JOB_BASE(job) && int'(index) < JOB_BASE(job + 1))
        memory[index] = 32'hDEAD_BEEF;
    end
  endtask

  // Context stop, then context reset once its work has drained
  task automatic stop_context(int ctx);
    stop[ctx] = 1'b1;
    stop_seen[ctx] = 1'b1;
  endtask

  task automatic reset_context(int ctx);
    while (ctx_busy[ctx] || !grad_idle) @(negedge clk);
    repeat (100) @(negedge clk);
    stop[ctx] = 1'b0;
    completions[ctx] = 0;
    stop_seen[ctx] = 1'b0;
    released[ctx].delete();
  endtask

  // Rows 0 to 3 of a job, whose context loses write eligibility in row 3 once
  // its field reads are on their way, so the row ends with its writes held
  task automatic leave_held(int job);
    for (int s = 0; s < 3; s++) run_segment(job_ctx[job], s, SEG_DONE);
    fork
      run_segment(job_ctx[job], 3, SEG_DONE);
      begin
        do @(negedge clk); while (!(start_valid && start_ready));
        do @(negedge clk); while (u_mem.reads[2].size() == 0);
        write_blocked[job_ctx[job]] = 1'b1;
        blocked_since[job_ctx[job]] = cycle;
      end
    join
  endtask

  // One row whose context loses write eligibility once its sweeps begin, so
  // all of its writes are held, then the wait for the held flag
  task automatic end_row_held(int job, int index);
    fork
      run_segment(job_ctx[job], index, SEG_DONE);
      begin
        do @(negedge clk); while (!(start_valid && start_ready));
        do @(negedge clk); while (!u_flow.sweep);
        write_blocked[job_ctx[job]] = 1'b1;
        blocked_since[job_ctx[job]] = cycle;
      end
    join
    while (!ctx_held[job_ctx[job]]) @(negedge clk);
  endtask

  task automatic release_writes(int job);
    write_blocked[job_ctx[job]] = 1'b0;
    while (ctx_held[job_ctx[job]]) @(negedge clk);
  endtask

  function automatic int read_requests();
    int count = 0;
    for (int p = 0; p < READ_PORTS; p++) count += u_mem.requests[p];
    return count;
  endfunction

  // The job's last row is stopped or given up in its last sweep, once beats of
  // an open burst are queued
  task automatic cut_last_row(int job, seg_status_e status);
    int last;
    last = job_segments[job] - 1;
    for (int s = 0; s < last; s++) run_segment(job_ctx[job], s, SEG_DONE);
    fork
      run_segment(job_ctx[job], last, status);
      begin
        do @(negedge clk); while (u_flow.u_write.burst_beats_r == '0);
        if (status == SEG_STOPPED) stop_context(job_ctx[job]);
        else raise_give_up(job_ctx[job]);
      end
    join
  endtask

  // Rows 0 to 2 of the first job, then the second job's first row with writes
  // of 4,000 cycles. Once the first job's save is in flight, either the first
  // context is stopped or the second job's row is given up.
  task automatic slow_save_switch(bit give_up_row);
    int saves;
    for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
    write_latency_extra = 4000;
    saves = save_requests;
    fork
      run_segment(job_ctx[1], 0, give_up_row ? SEG_SUSPENDED : SEG_DONE);
      begin
        while (save_requests == saves) @(negedge clk);
        if (give_up_row) wait_sweep(0);
        if (!save_in_flight(0)) fail("the save write was not in flight");
        if (give_up_row) raise_give_up(job_ctx[1]);
        else stop_context(job_ctx[0]);
      end
    join
  endtask

  // A restore that waits for its own save write is stopped or given up
  task automatic cut_waiting_restore(int job, int index, seg_status_e status);
    fork
      run_segment(job_ctx[job], index, status);
      begin
        do @(negedge clk); while (!(start_valid && start_ready));
        repeat (400) @(negedge clk);
        if (!save_in_flight(job)) fail("the save write was not in flight");
        if (release_seen) fail("the restore did not wait for the save write");
        if (status == SEG_STOPPED) stop_context(job_ctx[job]);
        else raise_give_up(job_ctx[job]);
      end
    join
  endtask

  // Segments of two jobs in turns of two rows, from the given next segments
  task automatic alternate(int job_a, int next_a, int job_b, int next_b);
    while (next_a < job_segments[job_a] || next_b < job_segments[job_b]) begin
      for (int k = 0; k < 2 && next_a < job_segments[job_a]; k++) begin
        run_segment(job_ctx[job_a], next_a, SEG_DONE);
        next_a++;
      end
      for (int k = 0; k < 2 && next_b < job_segments[job_b]; k++) begin
        run_segment(job_ctx[job_b], next_b, SEG_DONE);
        next_b++;
      end
    end
  endtask

  // Level-0 row of the wide job, timed from its start to its release
  longint row_start;
  int j_fills;
  int i_reads;

  always @(posedge clk) begin
    if (rst_n && rd_req_valid[1] && rd_req_ready[1]) j_fills++;
    if (rst_n && rd_req_valid[0] && rd_req_ready[0]) i_reads++;
  end

  task automatic timed_segment(int job, int index, output longint cycles, output int fills,
                               output int rows);
    int fills_before;
    int reads_before;
    fills_before = j_fills;
    reads_before = i_reads;
    row_start = cycle;
    run_segment(job_ctx[job], index, SEG_DONE);
    cycles = cycle - row_start;
    fills  = j_fills - fills_before;
    rows   = i_reads - reads_before;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: %s %s", NAME, scenario);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    start_valid = 1'b0;
    start = '0;
    stop = '0;
    latency_max = 200;
    latency_fixed = 4;
    write_latency_extra = 0;
    write_stall = 1'b0;
    write_blocked = '0;
    other_writes = 0;
    pads = 0;
    saves_kept = 0;
    foreach (blocked_since[c]) blocked_since[c] = 0;
    j_fills = 0;
    i_reads = 0;
    error_reads = 1'b0;
    completions = '{default: 0};
    stop_seen = '{default: 0};
    save_writes = 0;
    save_requests = 0;
    discards = 0;
    give_ups = 0;
    give_up = 1'b0;
    give_up_ctx = '0;
    read_hold = '0;
    if (!$value$plusargs("test=%s", scenario)) scenario = "plain";
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case directory");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_case();
    clear_fields();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (scenario)
      "plain": begin
        // Jobs 0 and 1, then the smallest frame, whose upper levels are one block wide
        for (int job = 0; job < JOBS; job++) begin
          if (job == 2 || job == 5) continue;
          for (int s = 0; s < job_segments[job]; s++) run_segment(job_ctx[job], s, SEG_DONE);
          wait_completions(job_ctx[job], job_segments[job]);
          check_job(job);
        end
      end
      "switch": begin
        // Segments alternate between the two jobs, so every start switches context
        for (int s = 0; s < job_segments[0] || s < job_segments[1]; s++) begin
          for (int job = 0; job < 2; job++) begin
            if (s < job_segments[job]) run_segment(job_ctx[job], s, SEG_DONE);
          end
        end
        for (int job = 0; job < 2; job++) begin
          wait_completions(job_ctx[job], job_segments[job]);
          check_job(job);
        end
        if (save_writes == 0) fail("no save area was written");
        $display("%0d save area words written", save_writes);
      end
      "stop_switch": begin
        // The second job's context is stopped while its start is saving the first job
        int saves;
        for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
        saves = save_requests;
        fork
          run_segment(job_ctx[1], 0, SEG_STOPPED);
          begin
            while (save_requests == saves) @(negedge clk);
            stop[job_ctx[1]] = 1'b1;
            stop_seen[job_ctx[1]] = 1'b1;
          end
        join
        while (ctx_busy[job_ctx[1]] || !grad_idle) @(negedge clk);
        repeat (100) @(negedge clk);
        stop[job_ctx[1]] = 1'b0;
        completions[job_ctx[1]] = 0;
        stop_seen[job_ctx[1]] = 1'b0;
        released[job_ctx[1]].delete();

        // The first job resumes from its save area, and the second runs from the start
        for (int s = 3; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        for (int s = 0; s < job_segments[1]; s++) run_segment(job_ctx[1], s, SEG_DONE);
        for (int job = 0; job < 2; job++) begin
          wait_completions(job_ctx[job], job_segments[job]);
          check_job(job);
        end
      end
      "read_error": begin
        // Field reads of the first job's scratch area answer with errors: its first row
        // below the top level ends SEG_ERROR, then the context is stopped as a fault would
        error_low   = longint'(flow_job[job_ctx[0]].scratch_base);
        error_high  = longint'(flow_job[job_ctx[0]].field_base);
        error_reads = 1'b1;
        for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
        run_segment(job_ctx[0], 3, SEG_ERROR);
        stop[job_ctx[0]] = 1'b1;
        stop_seen[job_ctx[0]] = 1'b1;
        while (ctx_busy[job_ctx[0]] || !grad_idle) @(negedge clk);
        repeat (100) @(negedge clk);
        stop[job_ctx[0]] = 1'b0;
        error_reads = 1'b0;
        wait_completions(job_ctx[0], 3);
        completions[job_ctx[0]] = 0;
        stop_seen[job_ctx[0]]   = 1'b0;
        released[job_ctx[0]].delete();
        clear_fields();
        for (int s = 0; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        wait_completions(job_ctx[0], job_segments[0]);
        check_job(0);
      end
      "stop": begin
        // Stop the first job's context in mid-segment with reads in flight
        for (int s = 0; s < 5; s++) run_segment(job_ctx[0], s, SEG_DONE);
        fork
          run_segment(job_ctx[0], 5, SEG_STOPPED);
          begin
            // Wait for the segment to start and its row reads to be on their way
            do @(negedge clk); while (!(start_valid && start_ready));
            do @(negedge clk); while (u_mem.reads[0].size() == 0 && u_mem.reads[2].size() == 0);
            repeat (5) @(negedge clk);
            if (u_mem.outstanding_reads() == 0) fail("no read in flight at the stop");
            stop[job_ctx[0]] = 1'b1;
            stop_seen[job_ctx[0]] = 1'b1;
          end
        join
        while (ctx_busy[job_ctx[0]] || !grad_idle) @(negedge clk);
        repeat (400) @(negedge clk);
        stop[job_ctx[0]] = 1'b0;
        completions[job_ctx[0]] = 0;
        stop_seen[job_ctx[0]] = 1'b0;
        released[job_ctx[0]].delete();
        for (int s = 0; s < job_segments[1]; s++) run_segment(job_ctx[1], s, SEG_DONE);
        clear_fields();
        for (int s = 0; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        for (int job = 0; job < 2; job++) wait_completions(job_ctx[job], job_segments[job]);
        check_job(0);
      end
      "leave_blocked": begin
        // The first job's context loses write eligibility in mid-row and leaves
        // the unit with its writes held. The second job must run to its end on
        // the unit meanwhile, and the first resumes once it may write again.
        leave_held(0);
        for (int s = 0; s < job_segments[1]; s++) run_segment(job_ctx[1], s, SEG_DONE);
        check_finished(1);
        if (!ctx_busy[job_ctx[0]]) fail("the first job's writes were no longer held");
        if (ctx_held != NUM_CTX'(1) << job_ctx[0]) begin
          fail($sformatf("held flags %b, expected the first job's context alone", ctx_held));
        end
        if (other_writes == 0) fail("no write of the second job while the first was held");
        $display("%0d writes of the second job while the first job's writes were held",
                 other_writes);
        // The scheduler leaves a held context out until its lane has drained
        release_writes(0);
        for (int s = 4; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        check_finished(0);
        if (ctx_held != '0) fail("held flag still set after the lane drained");
      end
      "lanes_held": begin
        // Both write lanes hold a context that may not write: the first job's
        // from mid-row, the second job's from its first row. A third job's
        // first row must wait until one of them may write again.
        leave_held(0);
        write_blocked[job_ctx[1]] = 1'b1;
        blocked_since[job_ctx[1]] = cycle;
        run_segment(job_ctx[1], 0, SEG_DONE);
        fork
          run_segment(job_ctx[3], 0, SEG_DONE);
          begin
            repeat (3000) @(negedge clk);
            if (release_seen) fail("the third job's row ran with both lanes held");
            write_blocked[job_ctx[1]] = 1'b0;
          end
        join
        for (int s = 1; s < job_segments[3]; s++) run_segment(job_ctx[3], s, SEG_DONE);
        for (int s = 1; s < job_segments[1]; s++) run_segment(job_ctx[1], s, SEG_DONE);
        release_writes(0);
        for (int s = 4; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        check_finished(0);
        check_finished(1);
        check_finished(3);
      end
      "stop_sweep": begin
        // Stop the first job's context in the last sweep of its last row, once
        // beats of an open burst are queued, then run the second job on the unit
        cut_last_row(0, SEG_STOPPED);
        reset_context(job_ctx[0]);
        if (pads == 0) fail("the stop found no open burst to close");
        for (int s = 0; s < job_segments[1]; s++) run_segment(job_ctx[1], s, SEG_DONE);
        check_finished(1);
        clear_job(0);
        for (int s = 0; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        check_finished(0);
      end
      "reset": begin
        // Block reset in mid-traffic, then a start in the first cycle after it
        for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
        fork
          run_segment(job_ctx[0], 3, SEG_DONE);
        join_none
        do @(negedge clk); while (u_mem.outstanding_reads() == 0);
        repeat (20) @(negedge clk);
        if (u_mem.outstanding_reads() + u_mem.writes.size() == 0)
          fail("nothing in flight at the reset");
        disable fork;
        start_valid = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        completions = '{default: 0};
        clear_fields();

        // Segment 0 is offered in the first cycle after reset and must be taken there
        start_valid = 1'b1;
        start.ctx = ctx_t'(job_ctx[0]);
        start.index = '0;
        release_seen = 1'b0;
        rst_n = 1'b1;
        @(posedge clk);
        if (!start_ready) fail("start not taken in the first cycle after reset");
        while (!start_ready) @(posedge clk);
        @(negedge clk);
        start_valid = 1'b0;
        while (!release_seen) @(negedge clk);
        for (int s = 1; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        wait_completions(job_ctx[0], job_segments[0]);
        check_job(0);
      end
      "perf": begin
        // Level-0 rows 128 blocks wide under a fixed 200-cycle latency
        longint first;
        int iterations;
        int level0_rows;
        latency_max   = 0;
        latency_fixed = 200;
        level0_rows   = (int'(flow_job[job_ctx[2]].height) + 3) / 4;
        for (int s = 0; s < job_segments[2]; s++) begin
          if (s == job_segments[2] - level0_rows) first = cycle;
          run_segment(job_ctx[2], s, SEG_DONE);
        end
        iterations = 3 * ((int'(flow_job[job_ctx[2]].width) + 3) / 4) * level0_rows;
        $display(
            "PERF flow level 0: %0d block iterations in %0d cycles, %.4f a clock (target 0.125)",
            iterations, cycle - first, real'(iterations) / real'(cycle - first));
        if (real'(iterations) / real'(cycle - first) < 0.125)
          fail("fewer than one block iteration every 8 clocks at level 0");
        wait_completions(job_ctx[2], job_segments[2]);
        check_job(2);
      end
      "interleave": begin
        // Two best-effort jobs share the unit two rows at a time. A deadline job
        // arrives after the first row of the first job's second turn and runs to
        // its end, then the turns go on.
        run_segment(job_ctx[0], 0, SEG_DONE);
        run_segment(job_ctx[0], 1, SEG_DONE);
        run_segment(job_ctx[1], 0, SEG_DONE);
        run_segment(job_ctx[1], 1, SEG_DONE);
        run_segment(job_ctx[0], 2, SEG_DONE);
        for (int s = 0; s < job_segments[3]; s++) run_segment(job_ctx[3], s, SEG_DONE);
        run_segment(job_ctx[0], 3, SEG_DONE);
        alternate(1, 2, 0, 4);
        check_finished(0);
        check_finished(1);
        check_finished(3);
      end
      "restore_in_flight": begin
        // Writes take 4,000 cycles, so the first job's save is still in flight
        // when it gets the unit back, and its restore waits for the response
        for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
        write_latency_extra = 4000;
        run_segment(job_ctx[1], 0, SEG_DONE);
        if (!save_in_flight(0)) fail("the save write was no longer in flight at the restore");
        run_segment(job_ctx[0], 3, SEG_DONE);
        write_latency_extra = 0;
        alternate(1, 1, 0, 4);
        check_finished(0);
        check_finished(1);
      end
      "abort_switch": begin
        // The first job's context is stopped while its save write is in flight,
        // then reset. Its saved position is gone, and its next job starts afresh.
        slow_save_switch(1'b0);
        write_latency_extra = 0;
        reset_context(job_ctx[0]);
        run_segment(job_ctx[0], 3, SEG_ERROR);
        clear_job(0);
        alternate(0, 0, 1, 1);

        check_finished(0);
        check_finished(1);

        // A context stopped while its restore waits for its own save write is
        // released SEG_STOPPED, and its job then runs again from the start
        for (int s = 0; s < 2; s++) run_segment(job_ctx[3], s, SEG_DONE);
        write_latency_extra = 4000;
        run_segment(job_ctx[2], 0, SEG_DONE);
        cut_waiting_restore(3, 2, SEG_STOPPED);
        write_latency_extra = 0;
        reset_context(job_ctx[3]);
        clear_job(3);
        alternate(3, 0, 2, 1);
        check_finished(2);
        check_finished(3);
      end
      "stop_incoming": begin
        // The write port is held, so the first job's save is still queued in the
        // unit when the second context is stopped in its first row. The first job's
        // restore must wait until the save has been written.
        for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
        write_stall = 1'b1;
        fork
          run_segment(job_ctx[1], 0, SEG_STOPPED);
          begin
            do @(negedge clk); while (!u_flow.save_valid);
            stop_context(job_ctx[1]);
          end
        join
        fork
          run_segment(job_ctx[0], 3, SEG_DONE);
          begin
            repeat (600) @(negedge clk);
            if (release_seen) fail("the restore did not wait for the queued save");
            write_stall = 1'b0;
          end
        join
        reset_context(job_ctx[1]);
        alternate(0, 4, 1, 0);
        check_finished(0);
        check_finished(1);
      end
      "giveup_sweeps": begin
        // Rows of the wide job are given up in sweeps 0, 1 and 2 with results on
        // their way, and each is redone with resume set. Then a row whose reads
        // are stalled at the ports from its start is given up after 1,024
        // cycles, and the requests waiting there complete as discards.
        int reads_at_give_up;
        reads_at_give_up = 0;
        for (int s = 0; s < job_segments[2]; s++) begin
          if (s == 4) begin
            fork
              run_segment(job_ctx[2], s, SEG_SUSPENDED);
              begin
                do @(negedge clk); while (!(start_valid && start_ready));
                read_hold = '1;
                repeat (1024) @(negedge clk);
                raise_give_up(job_ctx[2]);
              end
            join
            read_hold = '0;
            resume_segment(job_ctx[2], s, SEG_DONE);
          end else if (s >= 1 && s <= 3) begin
            fork
              run_segment(job_ctx[2], s, SEG_SUSPENDED);
              begin
                wait_sweep(s - 1);
                reads_at_give_up += u_mem.outstanding_reads();
                raise_give_up(job_ctx[2]);
              end
            join
            resume_segment(job_ctx[2], s, SEG_DONE);
          end else begin
            run_segment(job_ctx[2], s, SEG_DONE);
          end
        end
        check_finished(2);
        if (give_ups != 4) fail($sformatf("%0d rows given up, expected 4", give_ups));
        if (reads_at_give_up == 0) fail("no read in flight at any give-up");
        if (discards == 0) fail("no request was discarded at the ports");
        $display("%0d reads in flight at the give-ups, %0d requests discarded", reads_at_give_up,
                 discards);
      end
      "giveup_open_burst": begin
        // The last row is given up in its last sweep with beats of an open burst
        // queued. The burst is closed with an empty beat, and the redo writes the
        // same words again.
        cut_last_row(0, SEG_SUSPENDED);
        if (pads == 0) fail("the give-up found no open burst to close");
        resume_segment(job_ctx[0], job_segments[0] - 1, SEG_DONE);
        check_finished(0);
      end
      "giveup_save": begin
        // Writes take 4,000 cycles. The second job's first row is given up while
        // the first job's save write is in flight, then the first job's restore
        // is given up while it waits for that write. Both rows are redone.
        slow_save_switch(1'b1);
        cut_waiting_restore(0, 3, SEG_SUSPENDED);
        write_latency_extra = 0;
        resume_segment(job_ctx[1], 0, SEG_DONE);
        resume_segment(job_ctx[0], 3, SEG_DONE);
        alternate(1, 1, 0, 4);
        check_finished(0);
        check_finished(1);
      end
      "giveup_reads": begin
        // A level's first row is given up while its coarse field read is in
        // flight, and after a switch a restore while its save block read is
        for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
        fork
          run_segment(job_ctx[0], 3, SEG_SUSPENDED);
          begin
            do @(negedge clk); while (u_mem.reads[2].size() == 0);
            raise_give_up(job_ctx[0]);
          end
        join
        resume_segment(job_ctx[0], 3, SEG_DONE);
        run_segment(job_ctx[1], 0, SEG_DONE);
        fork
          run_segment(job_ctx[0], 4, SEG_SUSPENDED);
          begin
            do @(negedge clk); while (!restore_in_flight(0));
            raise_give_up(job_ctx[0]);
          end
        join
        resume_segment(job_ctx[0], 4, SEG_DONE);
        alternate(1, 1, 0, 5);
        check_finished(0);
        check_finished(1);
        if (give_ups != 2) fail($sformatf("%0d rows given up, expected 2", give_ups));
      end
      "giveup_other": begin
        // A level-0 row of the wide job is given up in its last sweep while its
        // writes are held. A deadline job then arrives, the boost lets the writes
        // go while give-up is still high, and the give-up completes. Another
        // job's rows run before the redo, which restores the row from the save area.
        for (int s = 0; s < 3; s++) run_segment(job_ctx[2], s, SEG_DONE);
        fork
          run_segment(job_ctx[2], 3, SEG_SUSPENDED);
          begin
            wait_sweep(2);
            write_blocked[job_ctx[2]] = 1'b1;
            blocked_since[job_ctx[2]] = cycle;
            do @(negedge clk); while (u_flow.u_write.lane_count_r == '0);
            raise_give_up(job_ctx[2]);
            repeat (3) @(negedge clk);
            write_blocked[job_ctx[2]] = 1'b0;
          end
        join
        for (int s = 0; s < 2; s++) run_segment(job_ctx[1], s, SEG_DONE);
        resume_segment(job_ctx[2], 3, SEG_DONE);
        alternate(1, 2, 2, 4);
        check_finished(1);
        check_finished(2);
      end
      "giveup_abort": begin
        // A stop while a row is being given up wins, and so does a stop in the
        // cycle of the give-up. The job then runs again from its start.
        latency_fixed = 300;
        for (int s = 0; s < 5; s++) run_segment(job_ctx[0], s, SEG_DONE);
        fork
          run_segment(job_ctx[0], 5, SEG_STOPPED);
          begin
            wait_sweep(1);
            raise_give_up(job_ctx[0]);
            repeat (2) @(negedge clk);
            if (release_seen) fail("the give-up released before its reads drained");
            stop_context(job_ctx[0]);
          end
        join
        reset_context(job_ctx[0]);
        clear_job(0);
        for (int s = 0; s < 2; s++) run_segment(job_ctx[0], s, SEG_DONE);
        fork
          run_segment(job_ctx[0], 2, SEG_STOPPED);
          begin
            wait_sweep(0);
            raise_give_up(job_ctx[0]);
            stop_context(job_ctx[0]);
          end
        join
        reset_context(job_ctx[0]);
        latency_fixed = 4;
        clear_job(0);
        for (int s = 0; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        check_finished(0);
      end
      "giveup_random": begin
        // Three jobs take the unit in random order, and half of the starts are
        // given up at a random time, so give-ups meet every step of a row, of a
        // switch and of a restore. A quarter of the given-up starts also lose
        // write eligibility, so held writes suspend restores and level starts
        // too. As the scheduler does, a context with held writes is not started,
        // and a start without a give-up finds every context eligible.
        int job_list[3] = '{0, 1, 2};
        int next[3] = '{0, 0, 0};
        bit redo[3] = '{0, 0, 0};
        int left;
        seg_status_e status;
        left = 3;
        while (left > 0) begin
          int pick;
          int job;
          bit all_held;
          all_held = 1'b1;
          for (int k = 0; k < 3; k++) begin
            if (next[k] < job_segments[job_list[k]] && !ctx_held[job_ctx[job_list[k]]])
              all_held = 1'b0;
          end
          if (all_held) begin
            write_blocked = '0;
            while (ctx_held != '0) @(negedge clk);
          end
          do
          pick = $urandom_range(2);
          while (next[pick] >= job_segments[job_list[pick]] || ctx_held[job_ctx[job_list[pick]]]);
          job = job_list[pick];
          if ($urandom_range(1) == 1) begin
            if ($urandom_range(3) == 0 && !write_blocked[job_ctx[job]]) begin
              write_blocked[job_ctx[job]] = 1'b1;
              blocked_since[job_ctx[job]] = cycle;
            end
            offer_segment(job_ctx[job], next[pick], redo[pick], $urandom_range(400), status);
          end else begin
            write_blocked = '0;
            offer_segment(job_ctx[job], next[pick], redo[pick], -1, status);
            if (status != SEG_DONE) fail("a row without a give-up was not released SEG_DONE");
          end
          if (status == SEG_DONE) begin
            next[pick]++;
            redo[pick] = 1'b0;
            if (next[pick] == job_segments[job]) left--;
          end else if (status == SEG_SUSPENDED) begin
            redo[pick] = 1'b1;
          end else begin
            fail(
                $sformatf(
                "context %0d segment %0d released with status %0d", job_ctx[job], next[pick], status
                ));
            left = 0;
          end
        end
        write_blocked = '0;
        for (int k = 0; k < 3; k++) check_finished(job_list[k]);
        $display("%0d rows given up or suspended for held writes, %0d requests discarded",
                 give_ups, discards);
        $display("%0d switches found the given-up row in its save area already", saves_kept);
        if (give_ups < 5) fail("fewer than 5 rows given up");
      end
      "giveup_save_push": begin
        // The second job's first row is given up in the cycle in which its switch
        // queues the first job's save beat. The save is written once, and the redo
        // of the row finds the first job saved already.
        int saves;
        for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
        saves = save_requests;
        fork
          run_segment(job_ctx[1], 0, SEG_SUSPENDED);
          begin
            do @(negedge clk); while (u_flow.u_segment.state_r != u_flow.u_segment.S_SAVE);
            raise_give_up(job_ctx[1]);
            if (!u_flow.u_segment.save_push) fail("the save was not queued as give-up rose");
          end
        join
        resume_segment(job_ctx[1], 0, SEG_DONE);
        if (save_requests - saves != 1)
          fail($sformatf("%0d save writes up to the redo, expected 1", save_requests - saves));
        alternate(1, 1, 0, 3);
        check_finished(0);
        check_finished(1);
      end
      "giveup_end": begin
        // Give-up rises in the cycle in which the row's last result arrives, so the
        // row ends as it would have, and the job goes on
        for (int s = 0; s < 3; s++) run_segment(job_ctx[0], s, SEG_DONE);
        fork
          run_segment(job_ctx[0], 3, SEG_DONE);
          begin
            do @(negedge clk); while (!(u_flow.sweep && u_flow.sweep_done));
            raise_give_up(job_ctx[0]);
          end
        join
        for (int s = 4; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        check_finished(0);
        if (give_ups != 0) fail("a row that reached its end was given up");
      end
      "held_level": begin
        // The top level's last row ends with its writes held. The next level's
        // first row is released at once without a read, another job runs, the
        // restore of the row is released in the same way, and the row is redone
        // once the writes have gone out. A deadline context in the same place
        // waits for its writes instead.
        int requests_before;
        for (int s = 0; s < 2; s++) run_segment(job_ctx[0], s, SEG_DONE);
        end_row_held(0, 2);
        requests_before = read_requests();
        run_segment(job_ctx[0], 3, SEG_SUSPENDED);
        if (read_requests() != requests_before) fail("the held row read before its release");
        for (int s = 0; s < job_segments[1]; s++) run_segment(job_ctx[1], s, SEG_DONE);
        check_finished(1);

        // The restore after the switch waits for the same held writes and is
        // released at once, without reading the save area
        requests_before = read_requests();
        resume_segment(job_ctx[0], 3, SEG_SUSPENDED);
        if (read_requests() != requests_before) fail("the held restore read before its release");
        release_writes(0);
        resume_segment(job_ctx[0], 3, SEG_DONE);
        for (int s = 4; s < job_segments[0]; s++) run_segment(job_ctx[0], s, SEG_DONE);
        check_finished(0);

        ctx_cfg[job_ctx[3]].deadline_class = 1'b1;
        end_row_held(3, 0);
        fork
          run_segment(job_ctx[3], 1, SEG_DONE);
          begin
            repeat (1000) @(negedge clk);
            if (release_seen) fail("the deadline row did not wait for its held writes");
            write_blocked[job_ctx[3]] = 1'b0;
          end
        join
        for (int s = 2; s < job_segments[3]; s++) run_segment(job_ctx[3], s, SEG_DONE);
        check_finished(3);
      end
      "switch_cost": begin
        // Level-0 rows of the 1080-wide job under a fixed 200-cycle latency,
        // once uninterrupted and once with a full-width row of another
        // context before each, which evicts most of the job's J lines as the
        // other contexts of the block would. At the reset values a flow turn
        // at this width is one level-0 row, because the row moves more than
        // FLOW_QUANTUM and runs longer than the 4,096 cycles of a weight-1
        // turn, and a switch must cost less than 5% of it.
        longint cycles;
        int fills;
        int rows;
        int first;
        longint continued_cycles;
        longint switched_cycles;
        int continued_fills;
        int switched_fills;
        int continued_rows;
        int switched_rows;
        int measured;
        int other;
        longint cost;
        longint turn;
        latency_max = 0;
        latency_fixed = 200;
        first = job_segments[4] - (int'(flow_job[job_ctx[4]].height) + 3) / 4;
        continued_cycles = 0;
        continued_fills = 0;
        continued_rows = 0;
        measured = 0;
        for (int s = 0; s < job_segments[4]; s++) begin
          timed_segment(4, s, cycles, fills, rows);
          if (s > first) begin
            continued_cycles += cycles;
            continued_fills += fills;
            continued_rows += rows;
            measured++;
          end
        end
        check_finished(4);
        clear_job(4);
        completions[job_ctx[4]] = 0;

        switched_cycles = 0;
        switched_fills = 0;
        switched_rows = 0;
        other = 0;
        for (int s = 0; s < job_segments[4]; s++) begin
          if (s > first) begin
            run_segment(job_ctx[5], other, SEG_DONE);
            other++;
          end
          timed_segment(4, s, cycles, fills, rows);
          if (s > first) begin
            switched_cycles += cycles;
            switched_fills += fills;
            switched_rows += rows;
          end
        end
        for (int s = other; s < job_segments[5]; s++) run_segment(job_ctx[5], s, SEG_DONE);
        check_finished(4);
        check_finished(5);
        cost = (switched_cycles - continued_cycles) / measured;
        turn = continued_cycles / measured;
        $display("PERF flow level-0 row, 270 blocks: %0d cycles continued, %0d after a switch",
                 continued_cycles / measured, switched_cycles / measured);
        $display("PERF flow level-0 row: J fills %0d continued, %0d after a switch",
                 continued_fills / measured, switched_fills / measured);
        $display("PERF flow level-0 row: I row reads %0d continued, %0d after a switch",
                 continued_rows / measured, switched_rows / measured);
        $display("PERF flow switch cost at level 0: %0d cycles a switch over %0d switches",
                 cost, measured);
        $display("PERF flow switch cost: %0.1f%% of a level-0 turn of %0d cycles",
                 100.0 * real'(cost) / real'(turn), turn);
        if (cost * 20 >= turn)
          fail($sformatf(
               "a switch costs %0d cycles, %0.1f%% of a level-0 turn of %0d cycles, not under 5%%",
               cost,
               100.0 * real'(cost) / real'(turn),
               turn
               ));
      end
      default: fail({"unknown scenario ", scenario});
    endcase

    repeat (20) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED: %s %s", NAME, scenario);
      $finish;
    end else begin
      $display("TEST FAILED: %s %s", NAME, scenario);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
