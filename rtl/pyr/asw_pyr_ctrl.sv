// Segment control of the pyramid builder. A start names a strip by its index
// over all levels of the job, so we first walk the levels to find the level,
// the strip and the level's offset in the pyramid surface, then work out the
// rows and tile-row addresses that the strip reads. Once the running strip has
// requested its last read, we set up the next strip of the same level and let
// the planner read ahead for it, so a start of that strip finds its reads in
// flight, and any other start drops them. A strip is released and completed once
// its writes are acknowledged. A given-up strip
// drains like a stopped one and is released SEG_SUSPENDED, to be redone whole.
module asw_pyr_ctrl
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_pyr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Segment port
    input  logic          i_start_valid,
    output logic          o_start_ready,
    // A given-up strip is redone from its first row, so the resume fields are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_start_t    i_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          i_preempt,
    input  logic          i_give_up,
    output logic          o_release_valid,
    output seg_release_t  o_release,
    output logic          o_complete_valid,
    output seg_complete_t o_complete,

    input pyramid_job_t [NUM_CTX-1:0] i_pyramid_job,
    input logic         [NUM_CTX-1:0] i_stop,

    // Datapath
    output logic   o_strip_start,
    output logic   o_strip_active,
    output logic   o_abort,
    output strip_t o_strip,
    output logic   o_slot,
    input  logic   i_strip_done,
    input  logic   i_error,
    input  logic   i_drained,

    // Planner, one strip ahead of the datapath while it reads ahead
    output logic   o_plan_start,
    output logic   o_plan_hold,
    output strip_t o_plan_strip,
    input  logic   i_plan_done,
    input  logic   i_reads_idle,

    // Write responses by slot, one slot a strip
    input logic [1:0] i_slot_idle,
    input logic [1:0] i_slot_error
);

  localparam int OFFSET_W = 16;
  localparam int BLOCKS_W = 7;
  localparam int STRIPS_W = 9;
  localparam int PRODUCT_W = BLOCKS_W + STRIPS_W;
  localparam int MULTIPLY_STEPS = STRIPS_W;

  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [BLOCKS_W-1:0] blocks_t;
  typedef logic [STRIPS_W-1:0] strips_t;

  typedef enum logic [3:0] {
    CTRL_IDLE     = 4'd0,
    CTRL_LOCATE   = 4'd1,
    CTRL_FIELDS   = 4'd2,
    CTRL_MULTIPLY = 4'd3,
    CTRL_ROWS     = 4'd4,
    CTRL_WAIT     = 4'd5,
    CTRL_RUN      = 4'd6,
    CTRL_ABORT    = 4'd7,
    CTRL_JOIN     = 4'd8,
    CTRL_DROP     = 4'd9
  } ctrl_state_e;

  // Set-up of the next strip while the running one finishes
  typedef enum logic [2:0] {
    AHEAD_NONE   = 3'd0,
    AHEAD_NEXT   = 3'd1,
    AHEAD_FIELDS = 3'd2,
    AHEAD_ROWS   = 3'd3,
    AHEAD_WAIT   = 3'd4,
    AHEAD_READS  = 3'd5
  } ahead_state_e;

  // Level geometry, rounded up at every halving
  function automatic coord_t halve(coord_t size, int level);
    logic [COORD_W:0] rounded;
    rounded = (COORD_W + 1)'(size) + (COORD_W + 1)'((1 << (level + 1)) - 1);
    return coord_t'(rounded >> (level + 1));
  endfunction

  function automatic strips_t level_strips(coord_t height, int level);
    logic [COORD_W:0] rounded;
    rounded = (COORD_W + 1)'(height) + (COORD_W + 1)'((1 << (level + 4)) - 1);
    return strips_t'(rounded >> (level + 4));
  endfunction

  // Pitch of a level in 256-byte units, four 64-byte tiles to a unit
  function automatic blocks_t level_blocks(coord_t width, int level);
    logic [COORD_W:0] rounded;
    rounded = (COORD_W + 1)'(width) + (COORD_W + 1)'((1 << (level + 6)) - 1);
    return blocks_t'(rounded >> (level + 6));
  endfunction

  ctrl_state_e                  state_r;
  ahead_state_e                 ahead_r;
  ctx_t                         ctx_r;
  seg_index_t                   index_r;
  pyramid_job_t                 job_r;
  seg_status_e                  status_r;

  logic         [  LEVEL_W-1:0] level_r;
  seg_index_t                   remain_r;
  offset_t                      offset_r;
  offset_t                      prev_offset_r;

  coord_t       [          3:0] width_at;
  coord_t       [          3:0] height_at;
  strips_t      [          3:0] strips_at;
  blocks_t      [          3:0] blocks_at;

  // Strip being set up or planned, and the strip that the datapath runs
  strip_t                       strip_r;
  strip_t                       run_strip_r;
  logic         [   ADDR_W-1:0] in_base_r;
  logic         [   ADDR_W-1:0] in_pitch_r;
  logic         [   ADDR_W-1:0] product_r;
  strips_t                      multiplier_r;
  logic         [          3:0] step_r;
  logic         [          2:0] row_step_r;
  logic         [   ADDR_W-1:0] row_sum;
  // Address ranges read and written, ends exclusive
  logic         [   ADDR_W-1:0] read_end_r;
  logic         [   ADDR_W-1:0] write_end_r;
  logic         [   ADDR_W-1:0] run_write_end_r;
  logic         [   ADDR_W-1:0] pending_start_r;
  logic         [   ADDR_W-1:0] pending_end_r;
  logic                         hits_pending;
  logic                         hits_running;
  logic                         reads_clear;
  logic                         rows_step;
  logic                         plan_start_r;
  logic                         ahead_go;
  logic                         next_in_level;
  logic                         joins;
  logic         [          1:0] ahead_shift;

  logic                         start;
  logic                         strip_start_r;
  logic                         release_valid_r;
  logic                         complete_valid_r;
  // The strip released and waiting for its write responses
  logic                         pending_r;
  logic                         pending_slot_r;
  logic                         slot_r;
  logic                         stopped;
  logic                         give_up;
  logic                         ahead_dropped_r;
  logic                         located;
  strips_t                      strips_here;
  logic         [PRODUCT_W-1:0] level_units;

  always_comb begin
    for (int level = 0; level < 4; level++) begin
      width_at[level]  = halve(job_r.width, level);
      height_at[level] = halve(job_r.height, level);
      strips_at[level] = level_strips(job_r.height, level);
      blocks_at[level] = level_blocks(job_r.width, level);
    end
  end

  assign start = i_start_valid && o_start_ready;
  assign stopped = state_r != CTRL_IDLE && i_stop[ctx_r];
  assign give_up = i_give_up && !(state_r inside {CTRL_IDLE, CTRL_ABORT});
  assign strips_here = strips_at[level_r];
  assign located = seg_index_t'(strips_here) > remain_r || level_r == job_r.last_level;
  assign level_units = PRODUCT_W'(blocks_at[level_r]) * PRODUCT_W'(strips_here);

  // Strip geometry at the located level
  coord_t            in_width;
  coord_t            in_height;
  coord_t            out_height;
  strips_t           strip;
  row_t              strip_top;
  row_t              first_row;
  row_t              last_row_wanted;
  row_t              last_row;
  logic    [ROW_W:0] rows_left;
  row_t              first_tile_row;
  blocks_t           in_blocks;

  assign in_width = (level_r == '0) ? job_r.width : width_at[level_r-1'b1];
  assign in_height = (level_r == '0) ? job_r.height : height_at[level_r-1'b1];
  assign out_height = height_at[level_r];
  assign strip = strips_t'(remain_r);
  assign strip_top = row_t'(strip) << 4;
  assign first_row = (strip == '0) ? '0 : strip_top - row_t'(2);
  assign last_row_wanted = strip_top + row_t'(2 * STRIP_ROWS);
  assign last_row = (last_row_wanted > row_t'(in_height) - 1'b1) ? row_t'(in_height) - 1'b1 :
      last_row_wanted;
  assign rows_left = (ROW_W + 1)'(out_height) - ((ROW_W + 1)'(strip) << 3);
  assign first_tile_row = first_row >> 3;
  assign in_blocks = (level_r == '0) ? '0 : blocks_at[level_r-1'b1];

  // Segment state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= CTRL_IDLE;
      ahead_r          <= AHEAD_NONE;
      ctx_r            <= '0;
      index_r          <= '0;
      job_r            <= '0;
      status_r         <= SEG_DONE;
      level_r          <= '0;
      remain_r         <= '0;
      offset_r         <= '0;
      prev_offset_r    <= '0;
      strip_r          <= '0;
      run_strip_r      <= '0;
      run_write_end_r  <= '0;
      in_base_r        <= '0;
      in_pitch_r       <= '0;
      product_r        <= '0;
      multiplier_r     <= '0;
      step_r           <= '0;
      row_step_r       <= '0;
      read_end_r       <= '0;
      write_end_r      <= '0;
      pending_start_r  <= '0;
      pending_end_r    <= '0;
      release_valid_r  <= 1'b0;
      o_release        <= '0;
      complete_valid_r <= 1'b0;
      o_complete       <= '0;
      pending_r        <= 1'b0;
      pending_slot_r   <= 1'b0;
      slot_r           <= 1'b0;
      ahead_dropped_r  <= 1'b0;
    end else begin
      release_valid_r  <= 1'b0;
      complete_valid_r <= 1'b0;

      // Completion of the released strip. The scheduler counts a segment as owed from its
      // release, and pending_r rises with the release, so the completion is a cycle later at least.
      if (pending_r && i_slot_idle[pending_slot_r]) begin
        pending_r         <= 1'b0;
        complete_valid_r  <= 1'b1;
        o_complete.status <= i_slot_error[pending_slot_r] ? SEG_ERROR : SEG_DONE;
      end

      // Next strip of the level, set up from the running one
      if (!start) begin
        case (ahead_r)
          AHEAD_NONE: begin
            if (ahead_go) begin
              remain_r <= remain_r + 1'b1;
              ahead_r  <= AHEAD_NEXT;
            end
          end

          AHEAD_NEXT: ahead_r <= AHEAD_FIELDS;

          // Rows move down by 16, so the first tile row moves by two, or by one after strip 0
          AHEAD_FIELDS: begin
            strip_r.first_row <= first_row;
            strip_r.last_row <= last_row;
            strip_r.top_extra <= 2'd0;
            strip_r.tile_rows <= 2'((last_row >> 3) - first_tile_row);
            strip_r.out_rows <= (rows_left > (ROW_W + 1)'(STRIP_ROWS)) ? 4'(STRIP_ROWS) :
                4'(rows_left);
            strip_r.out_row_addr <= write_end_r;
            strip_r.in_row_addr[0] <= strip_r.in_row_addr[ahead_shift];
            write_end_r <= write_end_r + (ADDR_W'(blocks_at[level_r]) << 8);
            row_step_r <= 3'd1;
            ahead_r <= AHEAD_ROWS;
          end

          AHEAD_ROWS: begin
            if (row_step_r == 3'(TILE_ROWS_MAX)) ahead_r <= AHEAD_WAIT;
          end

          AHEAD_WAIT: begin
            if (reads_clear) ahead_r <= AHEAD_READS;
          end

          default: ;
        endcase
      end

      case (state_r)
        // The strip read ahead is taken up, or its reads are dropped
        CTRL_IDLE: begin
          if (start && joins) begin
            index_r  <= i_start.index;
            status_r <= SEG_DONE;
            state_r  <= CTRL_JOIN;
          end else if (start) begin
            ctx_r         <= i_start.ctx;
            index_r       <= i_start.index;
            job_r         <= i_pyramid_job[i_start.ctx];
            status_r      <= SEG_DONE;
            level_r       <= '0;
            remain_r      <= i_start.index;
            offset_r      <= '0;
            prev_offset_r <= '0;
            ahead_r       <= AHEAD_NONE;
            state_r       <= (ahead_r == AHEAD_READS) ? CTRL_DROP : CTRL_LOCATE;
          end
        end

        CTRL_DROP: begin
          if (i_reads_idle) state_r <= CTRL_LOCATE;
        end

        CTRL_JOIN: begin
          if (ahead_r == AHEAD_READS) begin
            state_r         <= CTRL_RUN;
            ahead_r         <= AHEAD_NONE;
            slot_r          <= pending_r ? !pending_slot_r : slot_r;
            run_strip_r     <= strip_r;
            run_write_end_r <= write_end_r;
          end
        end

        // One level a cycle, adding up the sizes of the levels passed
        CTRL_LOCATE: begin
          if (located) begin
            state_r <= CTRL_FIELDS;
          end else begin
            remain_r      <= remain_r - seg_index_t'(strips_here);
            prev_offset_r <= offset_r;
            offset_r      <= offset_r + offset_t'(level_units);
            level_r       <= level_r + 1'b1;
          end
        end

        CTRL_FIELDS: begin
          strip_r.ctx <= ctx_r;
          strip_r.colour <= level_r == '0;
          strip_r.format <= job_r.format;
          strip_r.in_width <= in_width;
          strip_r.in_columns <= column_t'(((COORD_W + 1)'(in_width) + 13'd7) >> 3);
          strip_r.out_width <= width_at[level_r];
          strip_r.out_rows <= (rows_left > (ROW_W + 1)'(STRIP_ROWS)) ? 4'(STRIP_ROWS) :
              4'(rows_left);
          strip_r.first_row <= first_row;
          strip_r.last_row <= last_row;
          strip_r.top_extra <= (strip == '0) ? 2'd2 : 2'd0;
          strip_r.tile_rows <= 2'((last_row >> 3) - first_tile_row);
          strip_r.out_row_addr <= job_r.pyramid_base +
              (ADDR_W'(offset_r + offset_t'(PRODUCT_W'(strip) * PRODUCT_W'(blocks_at[level_r]))) << 8);
          if (level_r == '0) begin
            in_base_r  <= job_r.src_base;
            in_pitch_r <= ADDR_W'(job_r.src_pitch);
          end else begin
            in_base_r  <= job_r.pyramid_base + (ADDR_W'(prev_offset_r) << 8);
            in_pitch_r <= ADDR_W'(in_blocks) << 8;
          end
          multiplier_r <= strips_t'(first_tile_row);
          product_r    <= '0;
          step_r       <= '0;
          state_r      <= CTRL_MULTIPLY;
        end

        // Base of the first tile row, by shift and add over the nine bits of the tile row
        CTRL_MULTIPLY: begin
          product_r <= (product_r << 1) + (multiplier_r[STRIPS_W-1] ? in_pitch_r : '0);
          multiplier_r <= multiplier_r << 1;
          step_r <= step_r + 1'b1;
          if (step_r == '0) begin
            write_end_r <= strip_r.out_row_addr + (ADDR_W'(blocks_at[level_r]) << 8);
          end
          if (step_r == 4'(MULTIPLY_STEPS - 1)) begin
            state_r    <= CTRL_ROWS;
            row_step_r <= '0;
          end
        end

        CTRL_ROWS: begin
          if (row_step_r == '0) strip_r.in_row_addr[0] <= in_base_r + product_r;
          if (row_step_r == 3'(TILE_ROWS_MAX)) state_r <= CTRL_WAIT;
        end

        // Read after write: rows still being written by the released strip are not read
        CTRL_WAIT: begin
          if (!hits_pending) begin
            state_r         <= CTRL_RUN;
            slot_r          <= pending_r ? !pending_slot_r : slot_r;
            run_strip_r     <= strip_r;
            run_write_end_r <= write_end_r;
          end
        end

        // A strip is released only once its writes are acknowledged. Writes still queued in the
        // AXI engine would be discarded by a give-up of the context's next strip, and a strip
        // released SEG_DONE is never redone.
        CTRL_RUN: begin
          if (stopped) begin
            status_r <= SEG_STOPPED;
            ahead_r  <= AHEAD_NONE;
            state_r  <= CTRL_ABORT;
          end else if (i_error && !strip_start_r) begin
            status_r <= SEG_ERROR;
            ahead_r  <= AHEAD_NONE;
            state_r  <= CTRL_ABORT;
          end else if (i_strip_done && !strip_start_r && !pending_r && i_slot_idle[slot_r]) begin
            release_valid_r        <= 1'b1;
            o_release.ctx          <= ctx_r;
            o_release.status       <= SEG_DONE;
            o_release.resume_point <= '0;
            pending_r              <= 1'b1;
            pending_slot_r         <= slot_r;
            pending_start_r        <= run_strip_r.out_row_addr;
            pending_end_r          <= run_write_end_r;
            o_complete.ctx         <= ctx_r;
            o_complete.index       <= index_r;
            state_r                <= CTRL_IDLE;
          end else if (give_up) begin
            status_r <= SEG_SUSPENDED;
            ahead_r  <= AHEAD_NONE;
            state_r  <= CTRL_ABORT;
          end
        end

        // Nothing new is requested, and we wait for every request to complete
        CTRL_ABORT: begin
          if (stopped && status_r == SEG_SUSPENDED) status_r <= SEG_STOPPED;
          if (i_drained) begin
            release_valid_r <= 1'b1;
            o_release.ctx <= ctx_r;
            o_release.status <= (stopped && status_r == SEG_SUSPENDED) ? SEG_STOPPED : status_r;
            o_release.resume_point <= '0;
            state_r <= CTRL_IDLE;
          end
        end

        default: state_r <= CTRL_IDLE;
      endcase

      // Tile-row addresses, then the end of the rows read one pitch past the last
      if (rows_step) begin
        row_step_r <= row_step_r + 1'b1;
        if (row_step_r != '0) begin
          if (row_step_r != 3'(TILE_ROWS_MAX)) strip_r.in_row_addr[row_step_r[1:0]] <= row_sum;
          if (row_step_r - 1'b1 == {1'b0, strip_r.tile_rows}) read_end_r <= row_sum;
        end
      end

      // A give-up during set-up drops the strip at once, and the redo starts it again
      if (give_up && state_r inside {CTRL_LOCATE, CTRL_FIELDS, CTRL_MULTIPLY, CTRL_ROWS, CTRL_WAIT,
          CTRL_JOIN, CTRL_DROP}) begin
        status_r <= SEG_SUSPENDED;
        ahead_r  <= AHEAD_NONE;
        state_r  <= CTRL_ABORT;
      end

      // Reads ahead are dropped on a give-up, also one that comes as the strip is released
      if (i_give_up) ahead_dropped_r <= 1'b1;
      else if (start) ahead_dropped_r <= 1'b0;

      // A stop during set-up ends the segment at once
      if (stopped && state_r inside {CTRL_LOCATE, CTRL_FIELDS, CTRL_MULTIPLY, CTRL_ROWS, CTRL_WAIT,
          CTRL_JOIN, CTRL_DROP}) begin
        status_r <= SEG_STOPPED;
        ahead_r  <= AHEAD_NONE;
        state_r  <= CTRL_ABORT;
      end
    end
  end

  // The datapath starts in the first cycle of CTRL_RUN, the planner too unless it read ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strip_start_r <= 1'b0;
      plan_start_r  <= 1'b0;
    end else begin
      strip_start_r <= !stopped && ((state_r == CTRL_WAIT && !hits_pending) ||
          (state_r == CTRL_JOIN && ahead_r == AHEAD_READS));
      plan_start_r <= !stopped && ((state_r == CTRL_WAIT && !hits_pending) ||
          (ahead_r == AHEAD_WAIT && reads_clear && !start));
    end
  end

  assign o_start_ready = state_r == CTRL_IDLE && i_rst_n;
  assign o_release_valid = release_valid_r && i_rst_n;
  assign o_complete_valid = complete_valid_r && i_rst_n;
  assign o_strip_start = strip_start_r;
  assign o_strip_active = state_r == CTRL_RUN;
  assign o_abort = state_r inside {CTRL_ABORT, CTRL_DROP};
  assign o_strip = run_strip_r;
  assign o_plan_strip = strip_r;
  assign o_plan_start = plan_start_r;
  assign o_plan_hold = (ahead_r == AHEAD_READS && i_preempt) || i_give_up;
  assign o_slot = slot_r;
  assign row_sum = strip_r.in_row_addr[row_step_r[1:0]-1'b1] + in_pitch_r;
  assign rows_step = state_r == CTRL_ROWS || ahead_r == AHEAD_ROWS;
  assign next_in_level = seg_index_t'(remain_r) + 1'b1 < seg_index_t'(strips_here);
  // A preempted strip is followed by another context, so we do not read ahead for it
  assign ahead_go = state_r == CTRL_RUN && !stopped && !i_error && !i_preempt && !i_give_up &&
      !strip_start_r && !plan_start_r && i_plan_done && next_in_level;
  assign ahead_shift = (strip == strips_t'(1)) ? 2'd1 : 2'd2;
  assign joins = ahead_r != AHEAD_NONE && !ahead_dropped_r && i_start.ctx == ctx_r &&
      i_start.index == index_r + 1'b1;

  // Read after write for the strip being planned, against the released strip and the running one
  assign hits_pending = pending_r && strip_r.in_row_addr[0] < pending_end_r &&
      pending_start_r < read_end_r;
  assign hits_running = strip_r.in_row_addr[0] < run_write_end_r &&
      run_strip_r.out_row_addr < read_end_r;
  assign reads_clear = !hits_pending && !(state_r == CTRL_RUN && hits_running);

`ifndef SYNTHESIS
  // Checks
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> state_r == CTRL_IDLE);

  a_release_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid);

  a_complete_after_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_complete_valid |-> !pending_r);

  a_strip_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_strip_start |-> !(pending_r && pending_slot_r == slot_r) && i_slot_idle[slot_r]);

  a_plan_clear_of_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_strip_active || ahead_r == AHEAD_READS) && ahead_r inside {AHEAD_NONE, AHEAD_READS} &&
      !i_plan_done |-> !hits_pending);

  a_ahead_clear_of_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_strip_active && ahead_r == AHEAD_READS |-> !hits_running);

  a_ahead_same_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_r == AHEAD_NEXT |-> seg_index_t'(remain_r) < seg_index_t'(strips_here));

  a_join_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CTRL_JOIN |-> ahead_r != AHEAD_NONE);

  a_read_range_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_strip_active && ahead_r inside {AHEAD_NONE, AHEAD_READS} |->
      strip_r.in_row_addr[0] < read_end_r);

  a_suspended_only_by_give_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != CTRL_ABORT ##1 state_r == CTRL_ABORT && status_r == SEG_SUSPENDED |->
      $past(
      i_give_up
  ));

  a_given_up_strip_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && o_release.status == SEG_SUSPENDED |-> $past(
      i_reads_idle && i_drained
  ));

  a_no_join_after_give_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CTRL_JOIN |-> !$past(
      ahead_dropped_r
  ));

  a_strip_has_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_strip_active |-> o_strip.first_row <= o_strip.last_row && o_strip.out_rows != '0);
`endif

endmodule
