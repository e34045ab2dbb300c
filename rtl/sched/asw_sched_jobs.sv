// Job bookkeeping of one scheduler unit. For every context we keep the job's
// next segment, a suspended strip's resume point, the completions still owed
// and the done handshake with the command processor. On the warp unit each
// strip release also steps the context's strip deadline by the strip interval.
module asw_sched_jobs
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_sched_pkg::*;
#(
    parameter int UNIT = UNIT_WARP
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  job_info_t     [NUM_CTX-1:0] i_job_info,
    input  logic          [NUM_CTX-1:0] i_stop,
    input  logic                        i_accept,
    input  ctx_t                        i_start_ctx,
    input  logic                        i_release_valid,
    input  seg_status_e                 i_release_status,
    input  seg_index_t                  i_release_resume_point,
    input  logic                        i_release_given_up,
    input  ctx_t                        i_run_ctx,
    input  logic                        i_complete_valid,
    input  seg_complete_t               i_complete,
    input  logic          [NUM_CTX-1:0] i_on_unit,
    input  logic          [NUM_CTX-1:0] i_displaced,
    input  logic          [NUM_CTX-1:0] i_done_ack,
    output logic          [NUM_CTX-1:0] o_open,
    output seg_index_t    [NUM_CTX-1:0] o_index,
    output logic          [NUM_CTX-1:0] o_suspended,
    output seg_index_t    [NUM_CTX-1:0] o_resume_point,
    output logic          [NUM_CTX-1:0] o_ended,
    output logic          [NUM_CTX-1:0] o_wait_low,
    output logic          [NUM_CTX-1:0] o_redo,
    output logic          [NUM_CTX-1:0] o_done_pending,
    output logic          [NUM_CTX-1:0] o_done_error,
    output time_t         [NUM_CTX-1:0] o_deadline,
    output logic          [NUM_CTX-1:0] o_step_busy
);

  localparam bit IS_WARP = (UNIT == int'(UNIT_WARP));
  localparam bit IS_SCAT = (UNIT == int'(UNIT_SCAT));
  localparam int STEP_W = 16;
  localparam int STEPS = TIME_W / STEP_W;
  localparam int INTERVAL_STEPS = 32 / STEP_W;

  // Per-context job state
  logic       [NUM_CTX-1:0]                    open_r;
  seg_index_t [NUM_CTX-1:0]                    index_r;
  logic       [NUM_CTX-1:0]                    suspended_r;
  seg_index_t [NUM_CTX-1:0]                    resume_point_r;
  logic       [NUM_CTX-1:0][OUTSTANDING_W-1:0] outstanding_r;
  logic       [NUM_CTX-1:0]                    ended_r;
  logic       [NUM_CTX-1:0]                    error_r;
  logic       [NUM_CTX-1:0]                    last_done_r;
  logic       [NUM_CTX-1:0]                    done_pending_r;
  logic       [NUM_CTX-1:0]                    done_error_r;
  logic       [NUM_CTX-1:0]                    wait_low_r;
  logic       [NUM_CTX-1:0]                    redo_r;

  // Warp strip deadlines, stepped by the strip interval 16 bits a cycle
  time_t      [NUM_CTX-1:0]                    deadline_r;
  logic       [NUM_CTX-1:0][        STEPS-1:0] step_r;
  logic       [NUM_CTX-1:0]                    step_carry_r;

  // Release kinds
  logic                                        release_done;
  logic                                        release_suspended;
  logic                                        release_failed;

  assign release_done = i_release_valid && (i_release_status == SEG_DONE);
  assign release_suspended = i_release_valid && (i_release_status == SEG_SUSPENDED);
  assign release_failed = i_release_valid &&
      ((i_release_status == SEG_STOPPED) || (i_release_status == SEG_ERROR));

  // Job bookkeeping
  logic [NUM_CTX-1:0] job_end;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      job_end[c] = open_r[c] && !i_on_unit[c] && (outstanding_r[c] == '0) &&
          (last_done_r[c] || ended_r[c] || i_stop[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      index_r <= '0;
      suspended_r <= '0;
      resume_point_r <= '0;
      outstanding_r <= '0;
      ended_r <= '0;
      error_r <= '0;
      last_done_r <= '0;
      done_pending_r <= '0;
      done_error_r <= '0;
      wait_low_r <= '0;
      redo_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic released;
        logic completed;
        released  = i_release_valid && (i_run_ctx == CTX_W'(c));
        completed = i_complete_valid && (i_complete.ctx == CTX_W'(c));

        if (i_accept && (i_start_ctx == CTX_W'(c))) begin
          open_r[c] <= 1'b1;
          suspended_r[c] <= 1'b0;
        end

        if (released && release_done) begin
          index_r[c] <= index_r[c] + 1'b1;
        end else if (i_displaced[c]) begin
          index_r[c] <= '0;
        end

        // A given-up scatter job restarts from row 0 like a displaced one
        if (released && release_suspended && IS_SCAT) begin
          index_r[c] <= '0;
        end else if (released && release_suspended) begin
          suspended_r[c] <= 1'b1;
          resume_point_r[c] <= i_release_resume_point;
        end

        // A redo stays marked until it is released other than suspended, so a
        // warp redo suspended for a deadline strip is still the redo when it
        // resumes. On the scatter the mark lasts until the job ends.
        if (released && i_release_given_up) begin
          redo_r[c] <= 1'b1;
        end else if (released && !IS_SCAT && !release_suspended) begin
          redo_r[c] <= 1'b0;
        end

        if (released && release_failed) begin
          ended_r[c] <= 1'b1;
          error_r[c] <= 1'b1;
        end

        if (completed && (i_complete.status != SEG_DONE)) begin
          error_r[c] <= 1'b1;
        end
        if (completed && i_job_info[c].valid &&
            (i_complete.index == i_job_info[c].num_segments - 1'b1)) begin
          last_done_r[c] <= 1'b1;
        end

        case ({
          released && release_done, completed
        })
          2'b10:   outstanding_r[c] <= outstanding_r[c] + 1'b1;
          2'b01:   outstanding_r[c] <= outstanding_r[c] - 1'b1;
          default: ;
        endcase

        if (job_end[c]) begin
          open_r[c] <= 1'b0;
          index_r[c] <= '0;
          suspended_r[c] <= 1'b0;
          ended_r[c] <= 1'b0;
          error_r[c] <= 1'b0;
          last_done_r[c] <= 1'b0;
          done_pending_r[c] <= 1'b1;
          done_error_r[c] <= error_r[c] || i_stop[c];
          wait_low_r[c] <= 1'b1;
          redo_r[c] <= 1'b0;
        end else begin
          if (i_done_ack[c]) begin
            done_pending_r[c] <= 1'b0;
          end
          if (!i_job_info[c].valid) begin
            wait_low_r[c] <= 1'b0;
          end
        end
      end
    end
  end

  // Strip deadline steps, one 16-bit slice a cycle with the carry in between.
  // The context is no candidate meanwhile, and the four cycles end before the
  // choice after the release.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        step_r[c] <= {
          step_r[c][STEPS-2:0],
          IS_WARP && i_release_valid && release_done && (i_run_ctx == CTX_W'(c))
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_accept && (i_start_ctx == CTX_W'(c)) && !open_r[c]) begin
        deadline_r[c] <= i_job_info[c].deadline;
      end else begin
        for (int k = 0; k < STEPS; k++) begin
          if (step_r[c][k]) begin
            logic [STEP_W-1:0] addend;
            addend = (k < INTERVAL_STEPS) ? i_job_info[c].strip_interval[k*STEP_W+:STEP_W] : '0;
            {step_carry_r[c], deadline_r[c][k*STEP_W+:STEP_W]} <=
                {1'b0, deadline_r[c][k*STEP_W+:STEP_W]} + {1'b0, addend} +
                (STEP_W + 1)'((k != 0) && step_carry_r[c]);
          end
        end
      end
    end
  end

  // Outputs
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_deadline[c]  = (IS_WARP && open_r[c]) ? deadline_r[c] : i_job_info[c].deadline;
      o_step_busy[c] = step_r[c] != '0;
    end
  end

  assign o_open         = open_r;
  assign o_index        = index_r;
  assign o_suspended    = suspended_r;
  assign o_resume_point = resume_point_r;
  assign o_ended        = ended_r;
  assign o_wait_low     = wait_low_r;
  assign o_redo         = redo_r;
  assign o_done_pending = done_pending_r;
  assign o_done_error   = done_error_r;

`ifndef SYNTHESIS
  a_complete_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_complete_valid |-> outstanding_r[i_complete.ctx] != '0);

  a_outstanding_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_done |-> outstanding_r[i_run_ctx] != '1);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_job_assert
    // The command processor drops its jobs in the cycle in which reset is asserted,
    // so both checks also look at the reset itself.
    a_job_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && open_r[c] && !i_stop[c] |-> i_job_info[c].valid);

    a_job_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && open_r[c] && $past(
        open_r[c]
    ) && !i_stop[c] |-> $stable(
        i_job_info[c].deadline
    ) && $stable(
        i_job_info[c].num_segments
    ));

    a_segments_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_job_info[c].valid |-> i_job_info[c].num_segments != '0);
  end
`endif

endmodule
