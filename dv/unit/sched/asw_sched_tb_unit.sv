// Behavioural unit for the scheduler testbench

// Behavioural state is updated in order within the clock edge.
/* verilator lint_off BLKSEQ */
module asw_sched_tb_unit
  import asw_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter int UNIT = 3
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start_valid,
    output logic                             start_ready,
    input  seg_start_t                       start,
    input  logic                             preempt,
    input  logic                             give_up,
    output logic                             release_valid,
    output seg_release_t                     release_info,
    output logic                             complete_valid,
    output seg_complete_t                    complete,
    input  logic          [NUM_CTX-1:0]      stop,
    input  logic          [NUM_CTX-1:0]      stream_job,
    input  logic          [NUM_CTX-1:0]      stall,
    output logic          [NUM_CTX-1:0][7:0] bytes_step,
    output logic          [NUM_CTX-1:0]      draining,
    output logic          [NUM_CTX-1:0]      waiting,
    output logic          [NUM_CTX-1:0]      issued
);

  // Knobs, written by the testbench before reset ends
  int min_rows = 1;
  int max_rows = 8;
  int row_cycles = 8;
  int ready_delay = 2;
  int complete_min = 5;
  int complete_max = 60;
  int byte_rate = 32;
  int error_per_mille = 0;
  int stop_delay = 1;
  int drain_min = 0;
  int drain_max = 0;
  int give_up_delay = 3;
  // Start ready held low, as by a unit that waits for earlier work to drain
  bit hold_ready = 0;
  // Byte rate of one context, or -1 for the unit's own
  int ctx_rate[NUM_CTX] = '{default: -1};

  // Segment in progress
  bit running;
  ctx_t run_ctx;
  seg_index_t run_index;
  int rows_total;
  int rows_done;
  int row_cycle;
  int stop_count;
  bit offer_seen;
  int ready_count;
  int errors;
  int give_up_wait;
  int give_ups;

  // Cycles left until a released context's beats have drained
  int drain_left[NUM_CTX];
  bit released_now;

  // Suspended strips, one per context
  bit susp_valid[NUM_CTX];
  seg_index_t susp_index[NUM_CTX];
  int susp_rows_done[NUM_CTX];
  int susp_rows_total[NUM_CTX];

  // Completions owed, in release order
  typedef struct {
    ctx_t       ctx;
    seg_index_t index;
    longint     due;
  } owed_t;
  owed_t owed[$];
  longint now;
  longint last_due;
  longint delay;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_ready <= 1'b0;
      release_valid <= 1'b0;
      complete_valid <= 1'b0;
      bytes_step <= '0;
      draining <= '0;
      waiting <= '0;
      issued <= '0;
      give_up_wait = 0;
      give_ups = 0;
      running = 0;
      offer_seen = 0;
      owed.delete();
      now = 0;
      last_due = 0;
      errors = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        susp_valid[c] = 0;
        drain_left[c] = 0;
      end
    end else begin
      now++;
      released_now = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (drain_left[c] > 0) drain_left[c]--;
      end
      release_valid <= 1'b0;
      complete_valid <= 1'b0;
      bytes_step <= '0;
      waiting <= '0;
      issued <= '0;

      // Start handshake
      if (start_valid && start_ready) begin
        start_ready <= 1'b0;
        offer_seen = 0;
        running = 1;
        run_ctx = start.ctx;
        run_index = start.index;
        row_cycle = 0;
        stop_count = 0;
        give_up_wait = 0;
        if (start.resume) begin
          // A resume offered just before a stop is still taken, after the stop dropped its record
          if (!stop[start.ctx] && (!susp_valid[start.ctx] || susp_index[start.ctx] != start.index ||
              int'(start.resume_point) != susp_rows_done[start.ctx])) begin
            $error("unit %0d: resume of ctx %0d index %0d at %0d does not match the suspension",
                   UNIT, start.ctx, start.index, start.resume_point);
            errors++;
          end
          rows_done = int'(start.resume_point);
          rows_total = susp_rows_total[start.ctx];
          susp_valid[start.ctx] = 0;
        end else begin
          if (susp_valid[start.ctx]) begin
            $error("unit %0d: ctx %0d started afresh with a strip suspended", UNIT, start.ctx);
            errors++;
          end
          rows_done  = 0;
          rows_total = $urandom_range(max_rows, min_rows);
        end
      end else if (start_valid && !running) begin
        if (!offer_seen) begin
          offer_seen  = 1;
          ready_count = $urandom_range(ready_delay, 0);
        end
        if (hold_ready) begin
          start_ready <= 1'b0;
        end else if (ready_count == 0) begin
          start_ready <= 1'b1;
        end else begin
          ready_count--;
        end
      end else if (running) begin
        // Work and bytes. A stalled context has a request waiting and moves nothing.
        if (stall[run_ctx]) begin
          waiting[run_ctx] <= 1'b1;
        end else begin
          int step;
          step = $urandom_range(ctx_rate[run_ctx] >= 0 ? ctx_rate[run_ctx] : byte_rate, 0);
          bytes_step[run_ctx] <= 8'(step);
          waiting[run_ctx] <= 1'b1;
          issued[run_ctx] <= step != 0;
          row_cycle++;
        end
        if (stop[run_ctx]) begin
          stop_count++;
        end
        if (give_up) give_up_wait++;
        if (stop_count > stop_delay) begin
          release_valid <= 1'b1;
          release_info.ctx <= run_ctx;
          release_info.status <= SEG_STOPPED;
          release_info.resume_point <= '0;
          running = 0;
          released_now = 1;
        end else if (give_up_wait > give_up_delay) begin
          // Given up: the warp redoes its row in progress, the others their
          // segment, and the scatter its job from row 0
          release_valid <= 1'b1;
          release_info.ctx <= run_ctx;
          release_info.status <= SEG_SUSPENDED;
          release_info.resume_point <= (UNIT == int'(UNIT_WARP)) ? seg_index_t'(rows_done) : '0;
          running = 0;
          released_now = 1;
          give_ups++;
          if (UNIT != int'(UNIT_SCAT)) begin
            susp_valid[run_ctx] = 1;
            susp_index[run_ctx] = run_index;
            susp_rows_done[run_ctx] = (UNIT == int'(UNIT_WARP)) ? rows_done : 0;
            susp_rows_total[run_ctx] = rows_total;
          end
        end else if (row_cycle >= row_cycles) begin
          row_cycle = 0;
          rows_done++;
          if (rows_done >= rows_total) begin
            release_valid <= 1'b1;
            release_info.ctx <= run_ctx;
            release_info.resume_point <= '0;
            running = 0;
            released_now = 1;
            if ($urandom_range(999, 0) < error_per_mille) begin
              release_info.status <= SEG_ERROR;
            end else begin
              release_info.status <= SEG_DONE;
              delay = longint'($urandom_range(complete_max, complete_min));
              last_due = (now + delay > last_due) ? now + delay : last_due + 1;
              owed.push_back('{ctx: run_ctx, index: run_index, due: last_due});
            end
          end else if (UNIT == int'(UNIT_WARP) && preempt && !stream_job[run_ctx]) begin
            release_valid <= 1'b1;
            release_info.ctx <= run_ctx;
            release_info.status <= SEG_SUSPENDED;
            release_info.resume_point <= seg_index_t'(rows_done);
            running = 0;
            released_now = 1;
            susp_valid[run_ctx] = 1;
            susp_index[run_ctx] = run_index;
            susp_rows_done[run_ctx] = rows_done;
            susp_rows_total[run_ctx] = rows_total;
          end
        end
      end

      // Beats in flight while a segment runs and for a while after its release
      if (released_now && drain_max > 0) begin
        int tail;
        tail = $urandom_range(drain_max, drain_min);
        if (tail > drain_left[run_ctx]) drain_left[run_ctx] = tail;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        draining[c] <= (running && run_ctx == ctx_t'(c)) || drain_left[c] > 0;
      end

      // A stopped context's suspended strip is dropped by the scheduler
      for (int c = 0; c < NUM_CTX; c++) begin
        if (stop[c]) begin
          susp_valid[c] = 0;
        end
      end

      // Completions in order
      if (owed.size() != 0 && owed[0].due <= now) begin
        complete_valid <= 1'b1;
        complete.ctx <= owed[0].ctx;
        complete.index <= owed[0].index;
        complete.status <= (stop[owed[0].ctx] && $urandom_range(
            1, 0
        ) == 1) ? SEG_STOPPED : SEG_DONE;
        void'(owed.pop_front());
      end
    end
  end

  function automatic bit idle();
    return !running && owed.size() == 0;
  endfunction

endmodule
/* verilator lint_on BLKSEQ */
