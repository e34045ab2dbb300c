// Coordinate generator. It walks a strip-run in column blocks of 64 pixels, row
// by row inside a block, one beat of four pixels a clock, and marks the last
// beat of each row segment and of the strip. A preemption is taken at a
// row-segment boundary once the run has finished a segment, so every start
// makes progress. A stop or a give-up ends the run at once.
module asw_warp_walk
  import asw_pkg::*;
  import asw_seg_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_run_start,
    input  run_t        i_run,
    input  logic        i_advance,
    input  logic        i_preempt,
    input  logic        i_give_up,
    input  logic        i_stop_run,
    output logic        o_issue,
    output logic        o_step_row,
    output logic        o_step_block,
    output logic        o_run_end,
    output logic        o_run_give_up,
    output seg_status_e o_run_status,
    output seg_index_t  o_run_point,
    output logic        o_valid,
    output beat_meta_t  o_meta
);

  logic                            running_r;
  logic                            progressed_r;
  slot_t                           slot_r;
  coord_t                          top_r;
  logic       [        ROWS_W-1:0] rows_r;
  logic       [   BLOCK_COL_W-1:0] blocks_r;
  logic       [          BEAT_W:0] last_beats_r;
  logic       [         LANES-1:0] last_lanes_r;
  logic       [   BLOCK_COL_W-1:0] block_r;
  logic       [ROW_IN_STRIP_W-1:0] row_r;
  logic       [        BEAT_W-1:0] beat_r;
  seg_index_t                      segment_r;
  logic                            valid_r;
  beat_meta_t                      meta_r;

  logic                            last_block;
  logic       [          BEAT_W:0] segment_beats;
  logic                            segment_last;
  logic                            row_last;
  logic                            strip_last;
  logic                            suspend;
  logic                            give_up;
  logic                            stop;
  logic                            issue;

  // Position in the run
  assign last_block    = block_r == blocks_r - 1'b1;
  assign segment_beats = last_block ? last_beats_r : (BEAT_W + 1)'(BEATS_PER_SEGMENT);
  assign segment_last  = {1'b0, beat_r} == segment_beats - 1'b1;
  assign row_last      = ROWS_W'(row_r) == rows_r - 1'b1;
  assign strip_last    = segment_last && row_last && last_block;

  // Issue, suspend, give-up and stop. A give-up that meets the strip's last
  // beat or its preemption point lets the run end there instead.
  assign stop          = running_r && i_stop_run;
  assign suspend       = running_r && !stop && beat_r == '0 && progressed_r && i_preempt;
  assign give_up       = running_r && !stop && !suspend && i_give_up && !(i_advance && strip_last);
  assign issue         = running_r && i_advance && !stop && !suspend && !give_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else if (i_run_start) begin
      running_r <= 1'b1;
    end else if (stop || suspend || give_up || (issue && strip_last)) begin
      running_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run_start) begin
      slot_r       <= i_run.slot;
      top_r        <= i_run.top;
      rows_r       <= i_run.rows;
      blocks_r     <= i_run.blocks;
      last_beats_r <= i_run.last_beats;
      last_lanes_r <= i_run.last_lanes;
      block_r      <= i_run.block;
      row_r        <= i_run.row;
      beat_r       <= '0;
      segment_r    <= i_run.segment;
      progressed_r <= 1'b0;
    end else if (issue) begin
      if (segment_last) begin
        beat_r       <= '0;
        segment_r    <= segment_r + 1'b1;
        progressed_r <= 1'b1;
        if (row_last) begin
          row_r   <= '0;
          block_r <= block_r + 1'b1;
        end else begin
          row_r <= row_r + 1'b1;
        end
      end else begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  // First pipeline stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_advance) begin
      valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      meta_r.slot         <= slot_r;
      meta_r.x            <= {block_r, beat_r, 2'b00};
      meta_r.y            <= top_r + coord_t'(row_r);
      meta_r.lane_valid   <= (last_block && segment_last) ? last_lanes_r : '1;
      meta_r.segment_last <= segment_last;
      meta_r.strip_last   <= strip_last;
    end
  end

  assign o_issue       = issue;
  assign o_step_row    = issue && segment_last && !row_last;
  assign o_step_block  = issue && segment_last && row_last && !last_block;
  assign o_run_end     = stop || suspend || give_up || (issue && strip_last);
  assign o_run_give_up = give_up;
  assign o_run_status  = stop ? SEG_STOPPED : ((suspend || give_up) ? SEG_SUSPENDED : SEG_DONE);
  assign o_run_point   = segment_r;
  assign o_valid       = valid_r;
  assign o_meta        = meta_r;

`ifndef SYNTHESIS
  // Checks
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_start |-> !running_r);

  a_position_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running_r |-> block_r < blocks_r && ROWS_W'(row_r) < rows_r
      && {1'b0, beat_r} < segment_beats);

  a_suspend_on_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_end && o_run_status == SEG_SUSPENDED && !o_run_give_up |-> beat_r == '0 && progressed_r);

  a_give_up_not_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run_give_up |-> !issue);

  a_lane_zero_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_meta.lane_valid[0]);
`endif

endmodule
