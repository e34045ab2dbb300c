// Segment control of the depth unit. A start names a block row, and we work
// out the job's constants and the row's two addresses before running it. Once
// the row's last read is requested we set up the next row in the other row
// slot and read ahead for it, so that a start of that row joins reads in
// flight and any other start drops them. A row is released once its writes
// are acknowledged.
module asw_dep_ctrl
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_dep_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Segment port
    input  logic          i_start_valid,
    output logic          o_start_ready,
    // A given-up row is redone from its start, so the resume fields are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_start_t    i_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          i_preempt,
    input  logic          i_give_up,
    output logic          o_release_valid,
    output seg_release_t  o_release,
    output logic          o_complete_valid,
    output seg_complete_t o_complete,

    input depth_job_t [NUM_CTX-1:0] i_depth_job,
    input logic       [NUM_CTX-1:0] i_stop,

    // Datapath
    output dep_job_t o_job,
    output logic     o_abort,
    output logic     o_plan_start,
    output dep_row_t o_plan_row,
    output logic     o_plan_active,
    output logic     o_plan_hold,
    input  logic     i_plan_done,
    output logic     o_track_load,
    output logic     o_slot_claim,
    output logic     o_claim_slot,
    output logic     o_row_start,
    output dep_row_t o_row,

    input logic       i_read_presented,
    input logic       i_reads_idle,
    input logic       i_busy,
    input logic       i_read_error,
    input logic       i_read_discard,
    input logic       i_row_written,
    input logic       i_flushed,
    input logic [1:0] i_slot_idle,
    input logic [1:0] i_slot_error,

    output ctx_t o_traffic_ctx,
    output logic o_segment_held,
    output logic o_ahead_held
);

  localparam int SETUP_STEPS = BLOCKS_W + 2;
  localparam int STEP_W = $clog2(SETUP_STEPS + 1);

  typedef enum logic [2:0] {
    CTRL_IDLE  = 3'd0,
    CTRL_DROP  = 3'd1,
    CTRL_SETUP = 3'd2,
    CTRL_RUN   = 3'd3,
    CTRL_ABORT = 3'd4
  } ctrl_state_e;

  // Position of the leading one of A, which is normalized once a job
  function automatic logic [5:0] leading_one(logic [31:0] value);
    logic [5:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) position = 6'(bit_index);
    end
    return position;
  endfunction

  // Surfaces and A's mantissa are set up apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dep_job_t job_constants(depth_job_t job);
    dep_job_t constants;
    blocks_t  blocks;
    blocks = blocks_t'(((COORD_W + 1)'(job.width) + 13'd7) >> 3);
    constants = '0;
    constants.format = job.format;
    constants.reversed = job.reversed;
    constants.blocks = blocks;
    constants.rows = blocks_t'(((COORD_W + 1)'(job.height) + 13'd7) >> 3);
    constants.bursts = (job.format == DEPTH_D16) ? blocks_t'(({1'b0, blocks} + 1'b1) >> 1) : blocks;
    constants.last_burst_short = job.format == DEPTH_D16 && blocks[0];
    constants.last_columns = 3'(job.width - 1'b1);
    constants.last_rows = 3'(job.height - 1'b1);
    constants.words = word_index_t'(({1'b0, blocks} + 10'd15) >> 4);
    constants.proj_b = job.proj_b;
    constants.proj_negative = job.proj_negative;
    constants.a_zero = job.proj_a == '0;
    constants.a_exponent = leading_one(job.proj_a);
    return constants;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  ctrl_state_e              state_r;
  ctx_t                     ctx_r;
  ctx_t                     traffic_ctx_r;
  seg_index_t               index_r;
  depth_job_t               job_r;
  dep_job_t                 constants_r;
  seg_status_e              status_r;
  logic        [STEP_W-1:0] step_r;
  blocks_t                  multiplier_r;
  logic        [ADDR_W-1:0] src_product_r;
  logic        [ADDR_W-1:0] dst_product_r;
  dep_row_t                 row_r;
  dep_row_t                 ahead_row_r;
  logic                     ahead_r;
  logic                     ahead_dropped_r;
  logic                     row_start_r;
  logic                     fresh_start_r;
  logic                     ahead_start_r;
  logic                     release_valid_r;
  logic                     complete_valid_r;

  logic                     start;
  logic                     joins;
  logic                     stopped;
  logic                     error;
  logic                     drained;
  logic                     tail_done;
  logic                     ahead_go;
  logic                     setting_up;

  assign start = i_start_valid && o_start_ready;
  assign stopped = state_r != CTRL_IDLE && i_stop[ctx_r];
  assign error = i_read_error;
  assign drained = i_reads_idle && !i_busy && i_flushed && i_slot_idle == 2'b11 &&
      !i_read_presented;
  assign tail_done = i_row_written && i_slot_idle[row_r.slot];
  assign setting_up = state_r inside {CTRL_DROP, CTRL_SETUP};
  assign joins = ahead_r && !ahead_dropped_r && i_start.ctx == ctx_r &&
      i_start.index == index_r + 1'b1;
  // A preempted row is followed by another context, so we do not read ahead for it
  assign ahead_go = state_r == CTRL_RUN && !row_start_r && !stopped && !error && !i_preempt &&
      !i_give_up && !ahead_r && !ahead_start_r && i_plan_done &&
      row_r.row + 1'b1 < constants_r.rows;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= CTRL_IDLE;
      ctx_r            <= '0;
      traffic_ctx_r    <= '0;
      index_r          <= '0;
      job_r            <= '0;
      constants_r      <= '0;
      status_r         <= SEG_DONE;
      step_r           <= '0;
      multiplier_r     <= '0;
      src_product_r    <= '0;
      dst_product_r    <= '0;
      row_r            <= '0;
      ahead_row_r      <= '0;
      ahead_r          <= 1'b0;
      ahead_dropped_r  <= 1'b0;
      row_start_r      <= 1'b0;
      fresh_start_r    <= 1'b0;
      ahead_start_r    <= 1'b0;
      release_valid_r  <= 1'b0;
      o_release        <= '0;
      complete_valid_r <= 1'b0;
      o_complete       <= '0;
    end else begin
      row_start_r      <= 1'b0;
      fresh_start_r    <= 1'b0;
      ahead_start_r    <= 1'b0;
      release_valid_r  <= 1'b0;
      complete_valid_r <= release_valid_r && o_release.status == SEG_DONE;

      // The next row, set up from the running one in the other slot
      if (ahead_go) begin
        ahead_r              <= 1'b1;
        ahead_start_r        <= 1'b1;
        ahead_row_r.ctx      <= row_r.ctx;
        ahead_row_r.row      <= row_r.row + 1'b1;
        ahead_row_r.slot     <= !row_r.slot;
        ahead_row_r.src_addr <= row_r.src_addr + ADDR_W'(job_r.src_pitch);
        ahead_row_r.dst_addr <= row_r.dst_addr + ADDR_W'(job_r.dst_pitch);
      end

      // Reads ahead are dropped on a give-up, a stop or a discarded read, also one that comes
      // after the release, because the AXI engine has thrown their data away
      if (start) ahead_dropped_r <= 1'b0;
      else if (i_give_up || i_stop[ctx_r] || i_read_discard) ahead_dropped_r <= 1'b1;

      case (state_r)
        CTRL_IDLE: begin
          if (start && joins) begin
            index_r     <= i_start.index;
            status_r    <= SEG_DONE;
            row_r       <= ahead_row_r;
            ahead_r     <= 1'b0;
            row_start_r <= 1'b1;
            state_r     <= CTRL_RUN;
          end else if (start) begin
            ctx_r    <= i_start.ctx;
            index_r  <= i_start.index;
            job_r    <= i_depth_job[i_start.ctx];
            status_r <= SEG_DONE;
            ahead_r  <= 1'b0;
            state_r  <= CTRL_DROP;
          end
        end

        // Reads made ahead for another row drain before the set-up
        CTRL_DROP: begin
          if (drained) begin
            step_r  <= '0;
            state_r <= CTRL_SETUP;
          end
        end

        // Job constants, then the row's offsets by shift and add over the nine bits of the row
        CTRL_SETUP: begin
          step_r <= step_r + 1'b1;
          if (step_r == '0) begin
            constants_r   <= job_constants(job_r);
            multiplier_r  <= blocks_t'(index_r);
            src_product_r <= '0;
            dst_product_r <= '0;
          end else if (step_r <= STEP_W'(BLOCKS_W)) begin
            src_product_r <= (src_product_r << 1) +
                (multiplier_r[BLOCKS_W-1] ? ADDR_W'(job_r.src_pitch) : '0);
            dst_product_r <= (dst_product_r << 1) +
                (multiplier_r[BLOCKS_W-1] ? ADDR_W'(job_r.dst_pitch) : '0);
            multiplier_r <= multiplier_r << 1;
            if (step_r == STEP_W'(1)) begin
              constants_r.a_mantissa <= (constants_r.a_exponent >= 6'd15) ?
                  16'(job_r.proj_a >> (constants_r.a_exponent - 6'd15)) :
                  16'(job_r.proj_a << (6'd15 - constants_r.a_exponent));
            end
          end else begin
            row_r.ctx      <= ctx_r;
            row_r.row      <= blocks_t'(index_r);
            row_r.slot     <= 1'b0;
            row_r.src_addr <= job_r.src_base + src_product_r;
            row_r.dst_addr <= job_r.dst_base + dst_product_r;
            traffic_ctx_r  <= ctx_r;
            row_start_r    <= 1'b1;
            fresh_start_r  <= 1'b1;
            state_r        <= CTRL_RUN;
          end
        end

        // A row is released only once its writes are acknowledged. Writes still queued in the
        // AXI engine would be discarded by a give-up of the context's next row, and a row
        // released SEG_DONE is never redone. A write error does not end the row, whose
        // completion carries it, unless the stop of the fault comes first.
        CTRL_RUN: begin
          if (stopped) begin
            status_r <= SEG_STOPPED;
            ahead_r  <= 1'b0;
            state_r  <= CTRL_ABORT;
          end else if (error && !row_start_r) begin
            status_r <= SEG_ERROR;
            ahead_r  <= 1'b0;
            state_r  <= CTRL_ABORT;
          end else if (tail_done && !row_start_r && !i_read_presented) begin
            release_valid_r        <= 1'b1;
            o_release.ctx          <= ctx_r;
            o_release.status       <= SEG_DONE;
            o_release.resume_point <= '0;
            o_complete.ctx         <= ctx_r;
            o_complete.index       <= index_r;
            o_complete.status      <= i_slot_error[row_r.slot] ? SEG_ERROR : SEG_DONE;
            state_r                <= CTRL_IDLE;
          end else if (i_give_up) begin
            status_r <= SEG_SUSPENDED;
            ahead_r  <= 1'b0;
            state_r  <= CTRL_ABORT;
          end
        end

        // Nothing new is requested, and every request drains
        CTRL_ABORT: begin
          if (stopped && status_r == SEG_SUSPENDED) status_r <= SEG_STOPPED;
          if (drained) begin
            release_valid_r <= 1'b1;
            o_release.ctx <= ctx_r;
            o_release.status <= (stopped && status_r == SEG_SUSPENDED) ? SEG_STOPPED : status_r;
            o_release.resume_point <= '0;
            state_r <= CTRL_IDLE;
          end
        end

        default: state_r <= CTRL_IDLE;
      endcase

      // A stop or give-up during the set-up ends the row at once
      if (setting_up && (stopped || i_give_up)) begin
        status_r <= stopped ? SEG_STOPPED : SEG_SUSPENDED;
        state_r  <= CTRL_ABORT;
      end
    end
  end

  assign o_start_ready = state_r == CTRL_IDLE && i_rst_n;
  assign o_release_valid = release_valid_r && i_rst_n;
  assign o_complete_valid = complete_valid_r && i_rst_n;

  assign o_job = constants_r;
  assign o_abort = state_r inside {CTRL_DROP, CTRL_ABORT};
  assign o_plan_start = fresh_start_r || ahead_start_r;
  assign o_plan_row = fresh_start_r ? row_r : ahead_row_r;
  assign o_plan_active = state_r == CTRL_RUN;
  assign o_plan_hold = tail_done || (ahead_r && i_preempt) || i_give_up;
  assign o_track_load = fresh_start_r;
  assign o_slot_claim = fresh_start_r || ahead_start_r;
  assign o_claim_slot = fresh_start_r ? row_r.slot : ahead_row_r.slot;
  assign o_row_start = row_start_r;
  assign o_row = row_r;
  assign o_traffic_ctx = traffic_ctx_r;
  assign o_segment_held = state_r != CTRL_IDLE;
  assign o_ahead_held = ahead_r && !ahead_dropped_r;

`ifndef SYNTHESIS
  // Checks
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> state_r == CTRL_IDLE);

  a_release_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid);

  a_complete_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_complete_valid |-> $past(
      o_release_valid && o_release.status == SEG_DONE
  ));

  a_join_next_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && joins |-> ahead_row_r.row == blocks_t'(i_start.index) && ahead_row_r.ctx == ctx_r);

  a_suspended_only_by_give_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != CTRL_ABORT ##1 state_r == CTRL_ABORT && status_r == SEG_SUSPENDED |->
      $past(
      i_give_up
  ));

  a_released_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && o_release.status != SEG_DONE |-> $past(
      drained
  ));

  a_done_row_acknowledged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && o_release.status == SEG_DONE |-> !i_read_presented &&
      i_slot_idle[row_r.slot]);

  a_row_inside_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_plan_start |-> o_plan_row.row < constants_r.rows);
`endif

endmodule
