// Flow solver unit. Each segment solves one block row of one level: we open
// the row on the gradient unit, load the row's start vectors (zero at the top
// level, else upsampled from the coarser field), then sweep the row three
// times, issuing a block only once its previous result is back. The last
// sweep's vectors are written out. Segment control, save and restore sit in
// asw_flow_segment. A given-up row is dropped on the gradient unit through its
// stop inputs, so o_grad_stop stands in for i_stop there.
module asw_flow
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_flow_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Segment port
    input  logic          i_start_valid,
    output logic          o_start_ready,
    input  seg_start_t    i_start,
    input  logic          i_preempt,
    input  logic          i_give_up,
    output logic          o_release_valid,
    output seg_release_t  o_release,
    output logic          o_complete_valid,
    output seg_complete_t o_complete,

    // Jobs and contexts
    input flow_job_t [NUM_CTX-1:0] i_flow_job,
    input ctx_cfg_t  [NUM_CTX-1:0] i_ctx_cfg,
    input logic      [NUM_CTX-1:0] i_stop,

    // Gradient unit
    output logic         o_grad_cmd_valid,
    input  logic         i_grad_cmd_ready,
    output grad_cmd_t    o_grad_cmd,
    input  logic         i_grad_result_valid,
    output logic         o_grad_result_ready,
    input  grad_result_t i_grad_result,
    input  logic         i_grad_idle,

    // Field and save reads (stream 7)
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output mem_req_t o_rd_req,
    input  logic     i_rd_cpl_valid,
    input  rd_cpl_t  i_rd_cpl,

    // Field and save writes (stream 4)
    output logic                   o_wr_req_valid,
    input  logic                   i_wr_req_ready,
    output mem_req_t               o_wr_req,
    output logic                   o_wr_beat_valid,
    input  logic                   i_wr_beat_ready,
    output wr_beat_t               o_wr_beat,
    input  logic                   i_wr_cpl_valid,
    input  wr_cpl_t                i_wr_cpl,
    input  logic     [NUM_CTX-1:0] i_wr_eligible,

    output logic [NUM_CTX-1:0] o_ctx_busy,
    output logic [NUM_CTX-1:0] o_ctx_held,
    output logic [NUM_CTX-1:0] o_ctx_stalled,
    output logic [NUM_CTX-1:0] o_grad_stop
);

  localparam int SWEEPS = 3;
  localparam int ROW_WORDS = 512;
  localparam int ROW_ADDR_W = $clog2(ROW_WORDS);
  localparam int CMD_DEPTH = 4;
  localparam int SIDE_DEPTH = 64;
  localparam int RECORD_DEPTH = 8;
  localparam int BEAT_DEPTH = 32;
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int BURST_COUNT_W = 16;
  localparam int ISSUE_W = 11;
  localparam int VEC_PAIR_W = 2 * FLOW_VEC_W;

  typedef logic [ISSUE_W-1:0] issue_t;

  // Segment snapshot, row position and steps
  ctx_t                             seg_ctx;
  flow_job_t                        job;
  logic         [             15:0] threshold;
  logic         [              1:0] level;
  block_index_t                     row;
  logic                             row_cmd_push;
  logic                             field_fetch;
  logic                             fill;
  logic                             sweep;
  logic                             stop_drain;
  logic                             drain_done;
  logic                             giving_up;
  logic                             write_wait;
  logic                             segment_busy;
  logic                             sweep_done;
  logic                             pipeline_empty;
  logic                             issue_empty;
  logic                             field_restore;
  addr_t                            restore_addr;
  logic                             save_valid;
  ctx_t                             save_ctx;
  addr_t                            save_addr;
  beat_t                            save_beat;
  logic                             cmd_in_ready;
  logic                             write_row_ready;
  logic                             save_room;

  // Row geometry
  level_dim_t                       level_width;
  level_dim_t                       level_height;
  block_index_t                     row_blocks;
  block_index_t                     level_rows;
  block_index_t                     coarse_blocks;
  logic         [LEVEL_PITCH_W-1:0] level_pitch;
  addr_t                            i_base;
  addr_t                            j_base;
  addr_t                            out_base;
  addr_t                            coarse_a_addr;
  addr_t                            coarse_b_addr;

  asw_flow_geometry u_geometry (
      .i_clk               (i_clk),
      .i_job               (job),
      .i_level             (level),
      .i_row               (row),
      .o_width             (level_width),
      .o_height            (level_height),
      .o_blocks_wide       (row_blocks),
      .o_blocks_high       (level_rows),
      .o_coarse_blocks_wide(coarse_blocks),
      .o_pitch             (level_pitch),
      .o_i_base            (i_base),
      .o_j_base            (j_base),
      .o_out_base          (out_base),
      .o_coarse_a_addr     (coarse_a_addr),
      .o_coarse_b_addr     (coarse_b_addr)
  );

  // Sweep counters
  issue_t                                 row_iterations;
  issue_t                                 issue_count_r;
  block_index_t                           issue_column_r;
  logic         [                    1:0] issue_sweep_r;
  issue_t                                 out_count_r;
  issue_t                                 in_flight;
  logic                                   issue;
  logic                                   final_sweep_room;
  logic         [       BEAT_COUNT_W-1:0] beat_free;
  logic         [$clog2(CMD_DEPTH+1)-1:0] cmd_count;

  assign row_iterations = issue_t'(row_blocks) * issue_t'(SWEEPS);
  assign in_flight = issue_count_r - out_count_r;
  assign final_sweep_room = issue_sweep_r != 2'(SWEEPS - 1)
      || 32'(beat_free) > 32'(in_flight >> 3) + 2;
  assign issue = sweep
      && issue_count_r < row_iterations
      && in_flight < issue_t'(row_blocks)
      && in_flight < issue_t'(SIDE_DEPTH)
      && 32'(cmd_count) <= CMD_DEPTH - 2
      && final_sweep_room;

  // Block issue, with the command one cycle later
  logic               issue_s1_r;
  block_index_t       issue_column_s1_r;
  logic         [1:0] issue_sweep_s1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_s1_r <= 1'b0;
    end else begin
      issue_s1_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    issue_column_s1_r <= issue_column_r;
    issue_sweep_s1_r  <= issue_sweep_r;
  end

  // Row vector RAM
  logic                           row_write;
  logic         [ ROW_ADDR_W-1:0] row_write_addr;
  logic         [ VEC_PAIR_W-1:0] row_write_data;
  logic         [ VEC_PAIR_W-1:0] row_read_data;
  logic                           field_vec_valid;
  block_index_t                   field_vec_index;
  flow_vec_t                      field_vec_x;
  flow_vec_t                      field_vec_y;
  logic                           solve_valid;
  flow_vec_t                      solve_x;
  flow_vec_t                      solve_y;
  logic         [            7:0] solve_confidence;
  logic                           solve_singular;
  logic         [GRAD_USER_W-1:0] solve_user;
  logic                           solve_take;

  assign solve_take = solve_valid && sweep;

  always_comb begin
    row_write = 1'b0;
    row_write_addr = '0;
    row_write_data = '0;
    if (fill && field_vec_valid) begin
      row_write = 1'b1;
      row_write_addr = ROW_ADDR_W'(field_vec_index);
      row_write_data = {field_vec_y, field_vec_x};
    end else if (solve_take) begin
      row_write = 1'b1;
      row_write_addr = ROW_ADDR_W'(solve_user[BLOCK_INDEX_W-1:0]);
      row_write_data = {solve_y, solve_x};
    end
  end

  asw_ram_1r1w #(
      .WORDS(ROW_WORDS),
      .WIDTH(VEC_PAIR_W)
  ) u_row (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (issue),
      .i_read_address (ROW_ADDR_W'(issue_column_r)),
      .o_read_data    (row_read_data),
      .i_write_enable (row_write),
      .i_write_address(row_write_addr),
      .i_write_data   (row_write_data)
  );

  // Commands to the gradient unit
  logic      cmd_push;
  grad_cmd_t cmd_in;

  assign cmd_push = row_cmd_push || issue_s1_r;

  always_comb begin
    cmd_in = '0;
    cmd_in.row = row_cmd_push;
    cmd_in.invalidate = row_cmd_push && row == '0;
    cmd_in.ctx = seg_ctx;
    cmd_in.i_base = i_base;
    cmd_in.j_base = j_base;
    cmd_in.pitch = level_pitch;
    cmd_in.width = level_width;
    cmd_in.height = level_height;
    cmd_in.block_row = row;
    cmd_in.block_col = issue_column_s1_r;
    cmd_in.vx = row_read_data[FLOW_VEC_W-1:0];
    cmd_in.vy = row_read_data[VEC_PAIR_W-1:FLOW_VEC_W];
    cmd_in.user = GRAD_USER_W'({issue_sweep_s1_r, issue_column_s1_r});
  end

  asw_fifo #(
      .WIDTH($bits(grad_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_commands (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (stop_drain),
      .i_in_valid (cmd_push),
      .o_in_ready (cmd_in_ready),
      .i_in_data  (cmd_in),
      .o_out_valid(o_grad_cmd_valid),
      .i_out_ready(i_grad_cmd_ready),
      .o_out_data (o_grad_cmd),
      .o_count    (cmd_count)
  );

  // Vectors that went out with each command, waiting for its result
  logic                            side_valid;
  logic [          VEC_PAIR_W-1:0] side_vector;
  logic                            side_in_ready;
  logic [$clog2(SIDE_DEPTH+1)-1:0] side_count;
  logic                            result_take;

  assign result_take = i_grad_result_valid && o_grad_result_ready;

  asw_fifo_ram #(
      .WIDTH(VEC_PAIR_W),
      .DEPTH(SIDE_DEPTH)
  ) u_side (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (drain_done),
      .i_in_valid (issue_s1_r),
      .o_in_ready (side_in_ready),
      .i_in_data  (row_read_data),
      .o_out_valid(side_valid),
      .i_out_ready(result_take),
      .o_out_data (side_vector),
      .o_count    (side_count)
  );

  assign o_grad_result_ready = i_rst_n;

  // Solver
  logic [5:0] solve_in_flight_r;

  asw_flow_solve u_solve (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (result_take && sweep),
      .i_result    (i_grad_result),
      .i_vx        (side_vector[FLOW_VEC_W-1:0]),
      .i_vy        (side_vector[VEC_PAIR_W-1:FLOW_VEC_W]),
      .i_threshold (threshold),
      .o_valid     (solve_valid),
      .o_vx        (solve_x),
      .o_vy        (solve_y),
      .o_confidence(solve_confidence),
      .o_singular  (solve_singular),
      .o_user      (solve_user)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solve_in_flight_r <= '0;
    end else begin
      solve_in_flight_r <= solve_in_flight_r + 6'(result_take && sweep) - 6'(solve_valid);
    end
  end

  // Field words of the last sweep, negated at level 0
  function automatic flow_vec_t negate(flow_vec_t value);
    return (value == flow_vec_t'(-(1 << (FLOW_VEC_W - 1)))) ? flow_vec_t'((1 << (FLOW_VEC_W - 1)) - 1)
        : -value;
  endfunction

  logic        word_valid;
  logic [31:0] word;

  assign word_valid = solve_take && solve_user[BLOCK_INDEX_W+1:BLOCK_INDEX_W] == 2'(SWEEPS - 1);
  assign word = (level == '0) ? {solve_confidence, negate(
      solve_y
  ), negate(
      solve_x
  )} : {solve_confidence, solve_y, solve_x};

  // Field reads and upsampling
  logic                field_busy;
  logic                field_error;
  logic                restore_valid;
  beat_t               restore_beat;
  logic  [NUM_CTX-1:0] field_ctx_busy;

  asw_flow_field u_field (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fetch        (field_fetch),
      .i_ctx          (seg_ctx),
      .i_zero         (level == job.top_level),
      .i_row_a_addr   (coarse_a_addr),
      .i_row_b_addr   (coarse_b_addr),
      .i_coarse_words (coarse_blocks),
      .i_fine_words   (row_blocks),
      .i_cancel       (stop_drain),
      .i_restore      (field_restore),
      .i_restore_addr (restore_addr),
      .o_restore_valid(restore_valid),
      .o_restore_beat (restore_beat),
      .o_vec_valid    (field_vec_valid),
      .o_vec_index    (field_vec_index),
      .o_vec_x        (field_vec_x),
      .o_vec_y        (field_vec_y),
      .o_busy         (field_busy),
      .o_error        (field_error),
      .o_ctx_busy     (field_ctx_busy),
      .o_rd_req_valid (o_rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (o_rd_req),
      .i_rd_cpl_valid (i_rd_cpl_valid),
      .i_rd_cpl       (i_rd_cpl)
  );

  // Writes
  logic [NUM_CTX-1:0][BURST_COUNT_W-1:0] closed;
  logic [NUM_CTX-1:0][BURST_COUNT_W-1:0] completed;
  logic                                  write_cpl_valid;
  ctx_t                                  write_cpl_ctx;
  logic                                  write_cpl_error;
  logic                                  write_idle;
  logic [NUM_CTX-1:0]                    write_pending;
  logic [NUM_CTX-1:0]                    write_busy;
  logic [NUM_CTX-1:0]                    lane_stalled;

  asw_flow_write #(
      .BEAT_DEPTH(BEAT_DEPTH)
  ) u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_row_open     (row_cmd_push),
      .o_row_ready    (write_row_ready),
      .i_row_ctx      (seg_ctx),
      .i_row_base     (out_base),
      .i_row_words    (row_blocks),
      .i_word_valid   (word_valid),
      .i_word         (word),
      .i_row_abort    (stop_drain),
      .i_save_valid   (save_valid),
      .o_save_room    (save_room),
      .i_save_ctx     (save_ctx),
      .i_save_addr    (save_addr),
      .i_save_beat    (save_beat),
      .i_wr_eligible  (i_wr_eligible),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_beat_valid(o_wr_beat_valid),
      .i_wr_beat_ready(i_wr_beat_ready),
      .o_wr_beat      (o_wr_beat),
      .i_wr_cpl_valid (i_wr_cpl_valid),
      .i_wr_cpl       (i_wr_cpl),
      .o_beat_free    (beat_free),
      .o_closed       (closed),
      .o_completed    (completed),
      .o_cpl_valid    (write_cpl_valid),
      .o_cpl_ctx      (write_cpl_ctx),
      .o_cpl_error    (write_cpl_error),
      .o_idle         (write_idle),
      .o_ctx_pending  (write_pending),
      .o_ctx_busy     (write_busy),
      .o_ctx_held     (o_ctx_held),
      .o_ctx_stalled  (lane_stalled)
  );

  // Segment control, save and restore
  assign issue_empty = solve_in_flight_r == '0 && cmd_count == '0 && !issue_s1_r;
  assign pipeline_empty = issue_empty && side_count == '0;
  assign sweep_done = out_count_r == row_iterations;

  asw_flow_segment #(
      .RECORD_DEPTH(RECORD_DEPTH)
  ) u_segment (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start_valid    (i_start_valid),
      .o_start_ready    (o_start_ready),
      .i_start          (i_start),
      .o_release_valid  (o_release_valid),
      .o_release        (o_release),
      .o_complete_valid (o_complete_valid),
      .o_complete       (o_complete),
      .i_give_up        (i_give_up),
      .i_flow_job       (i_flow_job),
      .i_ctx_cfg        (i_ctx_cfg),
      .i_stop           (i_stop),
      .i_ctx_held       (o_ctx_held),
      .o_ctx            (seg_ctx),
      .o_job            (job),
      .o_threshold      (threshold),
      .o_level          (level),
      .o_row            (row),
      .i_level_rows     (level_rows),
      .o_row_open       (row_cmd_push),
      .o_field_fetch    (field_fetch),
      .o_fill           (fill),
      .o_sweep          (sweep),
      .o_stop_drain     (stop_drain),
      .o_drain_done     (drain_done),
      .o_giving_up      (giving_up),
      .o_write_wait     (write_wait),
      .o_busy           (segment_busy),
      .i_cmd_ready      (cmd_in_ready),
      .i_write_ready    (write_row_ready),
      .i_sweep_done     (sweep_done),
      .i_pipeline_empty (pipeline_empty),
      .i_issue_empty    (issue_empty),
      .i_grad_idle      (i_grad_idle),
      .o_restore        (field_restore),
      .o_restore_addr   (restore_addr),
      .i_field_busy     (field_busy),
      .i_field_error    (field_error),
      .i_restore_valid  (restore_valid),
      .i_restore_beat   (restore_beat),
      .o_save_valid     (save_valid),
      .o_save_ctx       (save_ctx),
      .o_save_addr      (save_addr),
      .o_save_beat      (save_beat),
      .i_save_room      (save_room),
      .i_closed         (closed),
      .i_completed      (completed),
      .i_write_pending  (write_pending),
      .i_write_cpl_valid(write_cpl_valid),
      .i_write_cpl_ctx  (write_cpl_ctx),
      .i_write_cpl_error(write_cpl_error)
  );

  // Sweep counters
  always_ff @(posedge i_clk) begin
    if (fill) begin
      issue_count_r <= '0;
      issue_column_r <= '0;
      issue_sweep_r <= '0;
      out_count_r <= '0;
    end else begin
      if (issue) begin
        issue_count_r <= issue_count_r + 1'b1;
        if (issue_column_r + 1'b1 == row_blocks) begin
          issue_column_r <= '0;
          issue_sweep_r  <= issue_sweep_r + 1'b1;
        end else begin
          issue_column_r <= issue_column_r + 1'b1;
        end
      end
      if (solve_take) begin
        out_count_r <= out_count_r + 1'b1;
      end
    end
  end

  assign o_ctx_busy = field_ctx_busy | write_busy
      | ((segment_busy || !pipeline_empty || !i_grad_idle) ? NUM_CTX'(1) << seg_ctx : '0);

  // Stalls for the give-up count: bursts held back by eligibility, and a restore
  // or coarse field read waiting for the context's own writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctx_stalled <= '0;
    end else begin
      o_ctx_stalled <= lane_stalled | (write_wait ? NUM_CTX'(1) << seg_ctx : '0);
    end
  end

  assign o_grad_stop = i_stop | (giving_up ? NUM_CTX'(1) << seg_ctx : '0);

  logic unused;
  assign unused = ^{i_preempt, side_in_ready, solve_singular, write_idle,
                    solve_user[GRAD_USER_W-1:BLOCK_INDEX_W+2]};

`ifndef SYNTHESIS
  a_result_has_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_take && sweep |-> side_valid);

  a_side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_s1_r |-> side_in_ready);

  a_command_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_push |-> cmd_in_ready);

  a_feedback_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> issue_count_r - out_count_r < issue_t'(row_blocks));
`endif

endmodule
