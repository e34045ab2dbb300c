// Flow solver unit. Each segment solves one block row of one level: we open
// the row on the gradient unit, load the row's start vectors (zero at the top
// level, else upsampled from the coarser field), then sweep the row three
// times, issuing a block only once its previous result is back. The last
// sweep's vectors are written out, and the unit's position is saved to the
// context's save area whenever another context takes the unit mid-job.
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
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output mem_req_t o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_cpl_valid,
    input  wr_cpl_t  i_wr_cpl,

    output logic [NUM_CTX-1:0] o_ctx_busy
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
  localparam int GEOMETRY_CYCLES = 10;
  localparam int VEC_PAIR_W = 2 * FLOW_VEC_W;
  localparam logic [31:0] SAVE_MAGIC = 32'h464C_4F57;

  typedef enum logic [3:0] {
    S_IDLE,
    S_CHECK,
    S_DRAIN_SWITCH,
    S_SAVE,
    S_SAVE_WAIT,
    S_LOAD,
    S_RESTORE_WAIT,
    S_GEOMETRY,
    S_ROW,
    S_LEVEL_WAIT,
    S_FILL,
    S_SWEEP,
    S_RELEASE,
    S_STOP_DRAIN
  } state_e;

  typedef logic [ISSUE_W-1:0] issue_t;
  typedef logic [BURST_COUNT_W-1:0] burst_count_t;

  typedef struct packed {
    ctx_t         ctx;
    seg_index_t   index;
    burst_count_t mark;
  } record_t;

  state_e            state_r;
  logic              release_valid_r;
  logic              complete_valid_r;
  state_e            state_nxt;

  // Segment snapshot
  ctx_t              seg_ctx_r;
  seg_index_t        seg_index_r;
  flow_job_t         job_r;
  logic       [15:0] threshold_r;
  addr_t             save_base_r;
  logic              start_accept;

  assign start_accept = i_start_valid && o_start_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_ctx_r <= '0;
    end else if (start_accept) begin
      seg_ctx_r <= i_start.ctx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_accept) begin
      seg_index_r <= i_start.index;
      job_r       <= i_flow_job[i_start.ctx];
      threshold_r <= i_ctx_cfg[i_start.ctx].flow_threshold;
      save_base_r <= i_ctx_cfg[i_start.ctx].save_base;
    end
  end

  // Row position and level geometry
  logic         [              1:0] level_r;
  block_index_t                     row_r;
  logic                             invalidate_r;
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
      .i_job               (job_r),
      .i_level             (level_r),
      .i_row               (row_r),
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

  // Position held between segments, and the per-context saved flags
  logic                       held_valid_r;
  ctx_t                       held_ctx_r;
  seg_index_t                 held_index_r;
  logic         [        1:0] held_level_r;
  block_index_t               held_row_r;
  addr_t                      held_save_base_r;
  logic         [NUM_CTX-1:0] saved_r;
  logic                       last_row;
  logic                       last_segment;

  assign last_row = row_r + 1'b1 >= level_rows;
  assign last_segment = last_row && level_r == '0;

  // Save block contents
  beat_t save_beat;
  beat_t restore_beat;
  logic  restore_valid;
  logic  restore_match;

  always_comb begin
    save_beat = '0;
    save_beat[31:0] = SAVE_MAGIC;
    save_beat[63:32] = 32'(held_index_r);
    save_beat[95:64] = {14'b0, held_level_r, 7'b0, held_row_r};
  end

  assign restore_match = restore_beat[31:0] == SAVE_MAGIC
      && restore_beat[63:32] == 32'(seg_index_r);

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
  assign issue = state_r == S_SWEEP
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

  assign solve_take = solve_valid && state_r == S_SWEEP;

  always_comb begin
    row_write = 1'b0;
    row_write_addr = '0;
    row_write_data = '0;
    if (state_r == S_FILL && field_vec_valid) begin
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
  logic      cmd_in_ready;
  logic      row_cmd_push;

  assign row_cmd_push = state_r == S_ROW && cmd_in_ready;
  assign cmd_push = row_cmd_push || issue_s1_r;

  always_comb begin
    cmd_in = '0;
    cmd_in.row = row_cmd_push;
    cmd_in.invalidate = row_cmd_push && invalidate_r;
    cmd_in.ctx = seg_ctx_r;
    cmd_in.i_base = i_base;
    cmd_in.j_base = j_base;
    cmd_in.pitch = level_pitch;
    cmd_in.width = level_width;
    cmd_in.height = level_height;
    cmd_in.block_row = row_r;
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
      .i_flush    (state_r == S_STOP_DRAIN),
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
      .i_flush    (state_r == S_STOP_DRAIN && state_nxt == S_IDLE),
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
      .i_valid     (result_take && state_r == S_SWEEP),
      .i_result    (i_grad_result),
      .i_vx        (side_vector[FLOW_VEC_W-1:0]),
      .i_vy        (side_vector[VEC_PAIR_W-1:FLOW_VEC_W]),
      .i_threshold (threshold_r),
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
      solve_in_flight_r <= solve_in_flight_r + 6'(result_take && state_r == S_SWEEP)
          - 6'(solve_valid);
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
  assign word = (level_r == '0) ? {solve_confidence, negate(
      solve_y
  ), negate(
      solve_x
  )} : {solve_confidence, solve_y, solve_x};

  // Field reads and upsampling
  logic field_fetch;
  logic field_restore;
  logic field_busy;
  logic field_error;
  logic [NUM_CTX-1:0] field_ctx_busy;

  assign field_fetch = state_r == S_ROW && cmd_in_ready
      && (level_r == job_r.top_level || row_r != '0);
  assign field_restore = state_r == S_LOAD && seg_index_r != '0 && saved_r[seg_ctx_r];

  asw_flow_field u_field (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fetch        (field_fetch || (state_r == S_LEVEL_WAIT && state_nxt == S_FILL)),
      .i_ctx          (seg_ctx_r),
      .i_zero         (level_r == job_r.top_level),
      .i_row_a_addr   (coarse_a_addr),
      .i_row_b_addr   (coarse_b_addr),
      .i_coarse_words (coarse_blocks),
      .i_fine_words   (row_blocks),
      .i_restore      (field_restore),
      .i_restore_addr (save_base_r),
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
  burst_count_t               closed;
  burst_count_t               completed;
  logic                       write_cpl_valid;
  logic                       write_cpl_error;
  logic                       write_idle;
  logic         [NUM_CTX-1:0] write_ctx_busy;

  asw_flow_write #(
      .BEAT_DEPTH(BEAT_DEPTH)
  ) u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_row_open     (row_cmd_push),
      .i_row_ctx      (seg_ctx_r),
      .i_row_base     (out_base),
      .i_row_words    (row_blocks),
      .i_word_valid   (word_valid),
      .i_word         (word),
      .i_save_valid   (state_r == S_SAVE),
      .i_save_ctx     (held_ctx_r),
      .i_save_addr    (held_save_base_r),
      .i_save_beat    (save_beat),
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
      .o_cpl_error    (write_cpl_error),
      .o_idle         (write_idle),
      .o_ctx_busy     (write_ctx_busy)
  );

  // Segment records waiting for their writes
  logic    record_push;
  record_t record_in;
  logic    record_in_ready;
  logic    record_valid;
  record_t record_head;
  logic    record_pop;
  logic [$clog2(RECORD_DEPTH+1)-1:0] record_count;
  logic    write_error_r;
  burst_count_t record_left;

  assign record_push = state_r == S_RELEASE;
  assign record_in   = '{ctx: seg_ctx_r, index: seg_index_r, mark: closed};
  assign record_left = record_head.mark - completed;
  assign record_pop  = record_valid && (record_left == '0 || record_left[BURST_COUNT_W-1]);

  asw_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (record_push),
      .o_in_ready (record_in_ready),
      .i_in_data  (record_in),
      .o_out_valid(record_valid),
      .i_out_ready(record_pop),
      .o_out_data (record_head),
      .o_count    (record_count)
  );

  // Write errors gather until the record that they belong to completes. A
  // completion in the cycle of a pop already belongs to the next record.
  logic clear_write_error;

  assign clear_write_error = state_r == S_DRAIN_SWITCH && state_nxt != S_DRAIN_SWITCH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_error_r <= 1'b0;
      complete_valid_r <= 1'b0;
    end else begin
      if (record_pop || clear_write_error) begin
        write_error_r <= write_cpl_valid && write_cpl_error;
      end else if (write_cpl_valid && write_cpl_error) begin
        write_error_r <= 1'b1;
      end
      complete_valid_r <= record_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_pop) begin
      o_complete.ctx    <= record_head.ctx;
      o_complete.index  <= record_head.index;
      o_complete.status <= write_error_r ? SEG_ERROR : SEG_DONE;
    end
  end

  // Segment control
  logic              pipeline_empty;
  logic              switch_ready;
  logic              segment_stopped;
  logic              release_now;
  seg_status_e       release_status;
  logic              geometry_done;
  logic        [3:0] geometry_count_r;

  assign pipeline_empty = solve_in_flight_r == '0 && side_count == '0 && cmd_count == '0
      && !issue_s1_r;
  assign switch_ready = write_idle && !field_busy && i_grad_idle && pipeline_empty
      && record_count == '0;
  assign segment_stopped = i_stop[seg_ctx_r];
  assign geometry_done = geometry_count_r == 4'(GEOMETRY_CYCLES - 1);

  always_comb begin
    state_nxt = state_r;
    release_now = 1'b0;
    release_status = SEG_DONE;
    case (state_r)
      S_IDLE: begin
        if (start_accept) state_nxt = S_CHECK;
      end
      S_CHECK: begin
        if (held_valid_r && held_ctx_r == seg_ctx_r && seg_index_r != '0) begin
          if (held_index_r == seg_index_r) begin
            state_nxt = S_GEOMETRY;
          end else begin
            release_now = 1'b1;
            release_status = SEG_ERROR;
            state_nxt = S_STOP_DRAIN;
          end
        end else begin
          state_nxt = S_DRAIN_SWITCH;
        end
      end
      S_DRAIN_SWITCH: begin
        if (switch_ready) begin
          state_nxt = (held_valid_r && held_ctx_r != seg_ctx_r && !i_stop[held_ctx_r])
              ? S_SAVE : S_LOAD;
        end
      end
      S_SAVE:  state_nxt = S_SAVE_WAIT;
      S_SAVE_WAIT: begin
        if (write_idle && record_count == '0) state_nxt = S_LOAD;
      end
      S_LOAD: begin
        if (seg_index_r == '0) begin
          state_nxt = S_GEOMETRY;
        end else if (saved_r[seg_ctx_r]) begin
          state_nxt = S_RESTORE_WAIT;
        end else begin
          release_now = 1'b1;
          release_status = SEG_ERROR;
          state_nxt = S_STOP_DRAIN;
        end
      end
      S_RESTORE_WAIT: begin
        if (restore_valid) begin
          if (restore_match && !field_error) begin
            state_nxt = S_GEOMETRY;
          end else begin
            release_now = 1'b1;
            release_status = SEG_ERROR;
            state_nxt = S_STOP_DRAIN;
          end
        end
      end
      S_GEOMETRY: begin
        if (geometry_done) state_nxt = S_ROW;
      end
      S_ROW: begin
        if (cmd_in_ready) begin
          state_nxt = (level_r != job_r.top_level && row_r == '0) ? S_LEVEL_WAIT : S_FILL;
        end
      end
      S_LEVEL_WAIT: begin
        if (write_idle) state_nxt = S_FILL;
      end
      S_FILL: begin
        if (!field_busy) begin
          if (field_error) begin
            release_now = 1'b1;
            release_status = SEG_ERROR;
            state_nxt = S_STOP_DRAIN;
          end else begin
            state_nxt = S_SWEEP;
          end
        end
      end
      S_SWEEP: begin
        if (out_count_r == row_iterations) state_nxt = S_RELEASE;
      end
      S_RELEASE: begin
        release_now = 1'b1;
        state_nxt   = S_IDLE;
      end
      S_STOP_DRAIN: begin
        if (!field_busy && i_grad_idle && solve_in_flight_r == '0 && cmd_count == '0
            && !issue_s1_r) begin
          state_nxt = S_IDLE;
        end
      end
      default: state_nxt = S_IDLE;
    endcase

    // A stopped context ends its segment at once
    if (segment_stopped && state_r != S_IDLE && state_r != S_STOP_DRAIN
        && state_r != S_RELEASE && !release_now) begin
      release_now = 1'b1;
      release_status = SEG_STOPPED;
      state_nxt = S_STOP_DRAIN;
    end
  end

  // Position, held state and saved flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      held_valid_r <= 1'b0;
      held_ctx_r <= '0;
      saved_r <= '0;
      release_valid_r <= 1'b0;
      geometry_count_r <= '0;
    end else begin
      state_r <= state_nxt;
      release_valid_r <= release_now;
      geometry_count_r <= (state_r == S_GEOMETRY) ? geometry_count_r + 1'b1 : '0;

      if ((state_r == S_SAVE_WAIT || state_r == S_DRAIN_SWITCH) && state_nxt == S_LOAD) begin
        held_valid_r <= 1'b0;
      end
      if (state_r == S_RELEASE) begin
        held_valid_r <= !last_segment;
        held_ctx_r   <= seg_ctx_r;
      end
      if (release_now && release_status != SEG_DONE && held_ctx_r == seg_ctx_r) begin
        held_valid_r <= 1'b0;
      end
      if (held_valid_r && i_stop[held_ctx_r]) begin
        held_valid_r <= 1'b0;
      end
      saved_r <= (state_r == S_SAVE_WAIT && state_nxt == S_LOAD)
          ? (saved_r | (NUM_CTX'(1) << held_ctx_r)) & ~i_stop
          : ((state_r == S_LOAD) ? saved_r & ~(NUM_CTX'(1) << seg_ctx_r) : saved_r) & ~i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_RELEASE) begin
      held_index_r <= seg_index_r + 1'b1;
      held_save_base_r <= save_base_r;
      if (!last_row) begin
        held_level_r <= level_r;
        held_row_r   <= row_r + 1'b1;
      end else begin
        held_level_r <= level_r - 1'b1;
        held_row_r   <= '0;
      end
    end
    if (state_r == S_CHECK) begin
      level_r <= held_level_r;
      row_r <= held_row_r;
      invalidate_r <= 1'b0;
    end
    if (state_r == S_LOAD) begin
      level_r <= job_r.top_level;
      row_r <= '0;
      invalidate_r <= 1'b1;
    end
    if (row_cmd_push) begin
      invalidate_r <= 1'b0;
    end
    if (state_r == S_RESTORE_WAIT && restore_valid) begin
      level_r <= restore_beat[81:80];
      row_r   <= restore_beat[72:64];
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_now) begin
      o_release.ctx <= seg_ctx_r;
      o_release.status <= release_status;
      o_release.resume_point <= '0;
    end
  end

  // Sweep counters
  always_ff @(posedge i_clk) begin
    if (state_r == S_FILL) begin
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

  assign o_release_valid = release_valid_r && i_rst_n;
  assign o_complete_valid = complete_valid_r && i_rst_n;
  assign o_start_ready = state_r == S_IDLE && 32'(record_count) < RECORD_DEPTH - 1 && i_rst_n;
  assign o_ctx_busy = field_ctx_busy | write_ctx_busy
      | ((state_r != S_IDLE || !pipeline_empty || !i_grad_idle)
         ? NUM_CTX'(1) << seg_ctx_r : '0);

  logic unused;
  assign unused = ^{i_preempt, side_in_ready, record_in_ready, solve_singular, i_start.resume,
                    i_start.resume_point, restore_beat,
                    solve_user[GRAD_USER_W-1:BLOCK_INDEX_W+2]};

`ifndef SYNTHESIS
  a_result_has_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_take && state_r == S_SWEEP |-> side_valid);

  a_side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_s1_r |-> side_in_ready);

  a_command_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_push |-> cmd_in_ready);

  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_push |-> record_in_ready);

  a_release_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid);

  a_feedback_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> issue_count_r - out_count_r < issue_t'(row_blocks));
`endif

endmodule
