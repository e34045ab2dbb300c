// Segment control of the flow unit. We take a segment start, decide whether
// it continues the position we hold, saves another context and restores its
// own, or opens a new job, and then step the datapath through one block row.
// A switch waits for the gradient unit and solver to drain but not for write
// responses. Only a restore waits for its own context's writes to return, and
// a segment completes once every burst it closed is acknowledged. A given-up
// row drains and is released suspended, holding the position it started from.
module asw_flow_segment
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_flow_pkg::*;
#(
    parameter  int RECORD_DEPTH  = 8,
    localparam int BURST_COUNT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Segment port
    input  logic          i_start_valid,
    output logic          o_start_ready,
    input  seg_start_t    i_start,
    output logic          o_release_valid,
    output seg_release_t  o_release,
    output logic          o_complete_valid,
    output seg_complete_t o_complete,
    input  logic          i_give_up,

    // Jobs and contexts
    input flow_job_t [NUM_CTX-1:0] i_flow_job,
    input ctx_cfg_t  [NUM_CTX-1:0] i_ctx_cfg,
    input logic      [NUM_CTX-1:0] i_stop,
    input logic      [NUM_CTX-1:0] i_ctx_held,

    // Segment snapshot and row position
    output ctx_t                o_ctx,
    output flow_job_t           o_job,
    output logic         [15:0] o_threshold,
    output logic         [ 1:0] o_level,
    output block_index_t        o_row,
    input  block_index_t        i_level_rows,

    // Datapath steps
    output logic o_row_open,
    output logic o_field_fetch,
    output logic o_fill,
    output logic o_sweep,
    output logic o_stop_drain,
    output logic o_drain_done,
    output logic o_giving_up,
    output logic o_write_wait,
    output logic o_busy,
    input  logic i_cmd_ready,
    input  logic i_write_ready,
    input  logic i_sweep_done,
    input  logic i_pipeline_empty,
    input  logic i_issue_empty,
    input  logic i_grad_idle,

    // Field reads and the restore
    output logic  o_restore,
    output addr_t o_restore_addr,
    input  logic  i_field_busy,
    input  logic  i_field_error,
    input  logic  i_restore_valid,
    input  beat_t i_restore_beat,

    // Save write and write progress
    output logic                                   o_save_valid,
    output ctx_t                                   o_save_ctx,
    output addr_t                                  o_save_addr,
    output beat_t                                  o_save_beat,
    input  logic                                   i_save_room,
    input  logic  [NUM_CTX-1:0][BURST_COUNT_W-1:0] i_closed,
    input  logic  [NUM_CTX-1:0][BURST_COUNT_W-1:0] i_completed,
    input  logic  [NUM_CTX-1:0]                    i_write_pending,
    input  logic                                   i_write_cpl_valid,
    input  ctx_t                                   i_write_cpl_ctx,
    input  logic                                   i_write_cpl_error
);

  localparam int GEOMETRY_CYCLES = 10;
  localparam logic [31:0] SAVE_MAGIC = 32'h464C_4F57;

  typedef enum logic [3:0] {
    S_IDLE,
    S_CHECK,
    S_DRAIN_SWITCH,
    S_SAVE,
    S_LOAD,
    S_RESTORE_WAIT,
    S_GEOMETRY,
    S_LEVEL_WAIT,
    S_ROW,
    S_FILL,
    S_SWEEP,
    S_RELEASE,
    S_GIVE_UP,
    S_STOP_DRAIN
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic   release_valid_r;
  logic   start_accept;

  assign start_accept = i_start_valid && o_start_ready;

  // Segment snapshot
  ctx_t              seg_ctx_r;
  seg_index_t        seg_index_r;
  flow_job_t         job_r;
  logic       [15:0] threshold_r;
  addr_t             save_base_r;
  logic              best_effort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_ctx_r <= '0;
    end else if (start_accept) begin
      seg_ctx_r <= i_start.ctx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_accept) begin
      seg_index_r   <= i_start.index;
      job_r         <= i_flow_job[i_start.ctx];
      threshold_r   <= i_ctx_cfg[i_start.ctx].flow_threshold;
      save_base_r   <= i_ctx_cfg[i_start.ctx].save_base;
      best_effort_r <= !i_ctx_cfg[i_start.ctx].deadline_class;
    end
  end

  // Position held between segments, and the per-context saved flags
  logic         [        1:0] level_r;
  block_index_t               row_r;
  logic                       held_valid_r;
  ctx_t                       held_ctx_r;
  seg_index_t                 held_index_r;
  logic         [        1:0] held_level_r;
  block_index_t               held_row_r;
  addr_t                      held_save_base_r;
  logic         [NUM_CTX-1:0] saved_r;
  logic                       position_r;
  logic                       switched_r;
  logic                       held_saved_r;
  logic                       last_row;
  logic                       last_segment;
  logic                       level_first;

  assign last_row = row_r + 1'b1 >= i_level_rows;
  assign last_segment = last_row && level_r == '0;
  assign level_first = level_r != job_r.top_level && row_r == '0;

  // Save block contents
  logic restore_match;

  always_comb begin
    o_save_beat = '0;
    o_save_beat[31:0] = SAVE_MAGIC;
    o_save_beat[63:32] = 32'(held_index_r);
    o_save_beat[95:64] = {14'b0, held_level_r, 7'b0, held_row_r};
  end

  assign restore_match = i_restore_beat[31:0] == SAVE_MAGIC
      && i_restore_beat[63:32] == 32'(seg_index_r);

  // Save and restore steps
  logic save_skip;
  logic save_push;
  logic save_kept;
  logic load_done;

  // The saved flag outlives a restore that is given up, so the redo reads it again
  assign save_skip = i_stop[held_ctx_r];
  assign save_push = state_r == S_SAVE && i_save_room && !save_skip;

  // A row given up after its own restore or at index 0 holds what the save
  // area already has, so the next switch writes nothing. Such a row can have
  // been given up while waiting for a lane, and its save would find none.
  assign save_kept = state_r == S_DRAIN_SWITCH && state_nxt == S_LOAD && held_valid_r
      && held_saved_r && held_ctx_r != seg_ctx_r && held_index_r != '0 && !save_skip;
  assign load_done = (state_r == S_LOAD || state_r == S_RESTORE_WAIT)
      && (state_nxt == S_GEOMETRY || state_nxt == S_STOP_DRAIN);
  assign o_restore = state_r == S_LOAD && state_nxt == S_RESTORE_WAIT;

  // Completion records
  logic records_room;
  logic record_push;

  assign record_push = state_r == S_RELEASE;

  asw_flow_records #(
      .RECORD_DEPTH(RECORD_DEPTH)
  ) u_records (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push           (record_push),
      .i_ctx            (seg_ctx_r),
      .i_index          (seg_index_r),
      .o_room           (records_room),
      .i_stop           (i_stop),
      .i_closed         (i_closed),
      .i_completed      (i_completed),
      .i_write_cpl_valid(i_write_cpl_valid),
      .i_write_cpl_ctx  (i_write_cpl_ctx),
      .i_write_cpl_error(i_write_cpl_error),
      .o_complete_valid (o_complete_valid),
      .o_complete       (o_complete)
  );

  // Segment control
  logic              segment_stopped;
  logic              release_now;
  seg_status_e       release_status;
  logic              geometry_done;
  logic        [3:0] geometry_count_r;
  logic              held_check;
  logic              give_up_take;

  assign segment_stopped = i_stop[seg_ctx_r];
  assign geometry_done = geometry_count_r == 4'(GEOMETRY_CYCLES - 1);
  assign held_check = best_effort_r && i_ctx_held[seg_ctx_r];

  // Give-up is taken anywhere from the check to the last sweep, except in the
  // cycle in which the row ends. A save that waits for a lane is given up too,
  // because the lanes can be held by two other contexts.
  assign give_up_take = i_give_up && !(state_r == S_SWEEP && i_sweep_done)
      && state_r inside {S_CHECK, S_DRAIN_SWITCH, S_SAVE, S_LOAD, S_RESTORE_WAIT, S_GEOMETRY,
                         S_LEVEL_WAIT, S_ROW, S_FILL, S_SWEEP};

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
        if (!i_field_busy && i_grad_idle && i_pipeline_empty) begin
          state_nxt = (held_valid_r && held_ctx_r != seg_ctx_r && !held_saved_r) ? S_SAVE : S_LOAD;
        end
      end
      S_SAVE: begin
        if (i_save_room || save_skip) state_nxt = S_LOAD;
      end
      S_LOAD: begin
        // A restore waits for the context's own writes, its save among them,
        // unless they are held and the segment is best effort
        if (seg_index_r == '0) begin
          state_nxt = S_GEOMETRY;
        end else if (!saved_r[seg_ctx_r]) begin
          release_now = 1'b1;
          release_status = SEG_ERROR;
          state_nxt = S_STOP_DRAIN;
        end else if (!i_write_pending[seg_ctx_r]) begin
          state_nxt = S_RESTORE_WAIT;
        end else if (held_check) begin
          release_now = 1'b1;
          release_status = SEG_SUSPENDED;
          state_nxt = S_IDLE;
        end
      end
      S_RESTORE_WAIT: begin
        if (i_restore_valid) begin
          if (restore_match && !i_field_error) begin
            state_nxt = S_GEOMETRY;
          end else begin
            release_now = 1'b1;
            release_status = SEG_ERROR;
            state_nxt = S_STOP_DRAIN;
          end
        end
      end
      S_GEOMETRY: begin
        if (geometry_done) state_nxt = level_first ? S_LEVEL_WAIT : S_ROW;
      end
      S_LEVEL_WAIT: begin
        // The coarser field was written by this context only. Held writes of a
        // best-effort context suspend the row before anything is requested.
        if (held_check) begin
          release_now = 1'b1;
          release_status = SEG_SUSPENDED;
          state_nxt = S_IDLE;
        end else if (!i_write_pending[seg_ctx_r]) begin
          state_nxt = S_ROW;
        end
      end
      S_ROW: begin
        // The write block must have a lane for this context before the row opens
        if (i_cmd_ready && i_write_ready) state_nxt = S_FILL;
      end
      S_FILL: begin
        if (!i_field_busy) begin
          if (i_field_error) begin
            release_now = 1'b1;
            release_status = SEG_ERROR;
            state_nxt = S_STOP_DRAIN;
          end else begin
            state_nxt = S_SWEEP;
          end
        end
      end
      S_SWEEP: begin
        if (i_sweep_done) state_nxt = S_RELEASE;
      end
      S_RELEASE: begin
        release_now = 1'b1;
        state_nxt   = S_IDLE;
      end
      S_GIVE_UP: begin
        if (!i_field_busy && i_grad_idle && i_issue_empty) begin
          release_now = 1'b1;
          release_status = SEG_SUSPENDED;
          state_nxt = S_IDLE;
        end
      end
      S_STOP_DRAIN: begin
        // The side FIFO is flushed on the way out, so only the issue side must be empty
        if (!i_field_busy && i_grad_idle && i_issue_empty) state_nxt = S_IDLE;
      end
      default: state_nxt = S_IDLE;
    endcase

    if (give_up_take && !release_now) state_nxt = S_GIVE_UP;

    // A stopped context ends its segment at once, also while it is given up
    if (segment_stopped && state_r != S_IDLE && state_r != S_STOP_DRAIN
        && state_r != S_RELEASE && (!release_now || release_status == SEG_SUSPENDED)) begin
      release_now = 1'b1;
      release_status = SEG_STOPPED;
      state_nxt = S_STOP_DRAIN;
    end
  end

  // State, held position and saved flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      held_valid_r <= 1'b0;
      held_ctx_r <= '0;
      saved_r <= '0;
      release_valid_r <= 1'b0;
      geometry_count_r <= '0;
      position_r <= 1'b0;
      switched_r <= 1'b0;
      held_saved_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      release_valid_r <= release_now;
      geometry_count_r <= (state_r == S_GEOMETRY) ? geometry_count_r + 1'b1 : '0;

      // The row's own position is known from the geometry step on
      if (start_accept) begin
        position_r <= 1'b0;
      end else if (state_nxt == S_GEOMETRY) begin
        position_r <= 1'b1;
      end
      if (start_accept) begin
        switched_r <= 1'b0;
      end else if (load_done && state_nxt == S_GEOMETRY) begin
        switched_r <= 1'b1;
      end

      // The held position stays until it is saved, so a switch that is given
      // up or stopped before its save leaves it to the next switch. A save queued
      // in the cycle of a give-up or stop is done, and is not written again.
      if (save_push || ((state_r == S_DRAIN_SWITCH || state_r == S_SAVE) && state_nxt == S_LOAD)) begin
        held_valid_r <= 1'b0;
      end
      if (state_r == S_RELEASE) begin
        held_valid_r <= !last_segment;
        held_ctx_r   <= seg_ctx_r;
        held_saved_r <= 1'b0;
      end
      if (release_now && release_status == SEG_SUSPENDED && position_r) begin
        held_valid_r <= 1'b1;
        held_ctx_r   <= seg_ctx_r;
        held_saved_r <= switched_r;
      end
      if (release_now && (release_status == SEG_STOPPED || release_status == SEG_ERROR)
          && held_ctx_r == seg_ctx_r) begin
        held_valid_r <= 1'b0;
      end
      if (held_valid_r && i_stop[held_ctx_r]) begin
        held_valid_r <= 1'b0;
      end

      saved_r <= (saved_r | (save_push || save_kept ? NUM_CTX'(1) << held_ctx_r : '0))
          & ~(load_done ? NUM_CTX'(1) << seg_ctx_r : '0) & ~i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_now && release_status == SEG_SUSPENDED && position_r) begin
      held_index_r <= seg_index_r;
      held_save_base_r <= save_base_r;
      held_level_r <= level_r;
      held_row_r <= row_r;
    end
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
      row_r   <= held_row_r;
    end
    if (state_r == S_LOAD) begin
      level_r <= job_r.top_level;
      row_r   <= '0;
    end
    if (state_r == S_RESTORE_WAIT && i_restore_valid) begin
      level_r <= i_restore_beat[81:80];
      row_r   <= i_restore_beat[72:64];
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_now) begin
      o_release.ctx <= seg_ctx_r;
      o_release.status <= release_status;
      o_release.resume_point <= '0;
    end
  end

  // Outputs
  assign o_ctx = seg_ctx_r;
  assign o_job = job_r;
  assign o_threshold = threshold_r;
  assign o_level = level_r;
  assign o_row = row_r;
  assign o_row_open = state_r == S_ROW && state_nxt == S_FILL;
  assign o_field_fetch = o_row_open;
  assign o_fill = state_r == S_FILL;
  assign o_sweep = state_r == S_SWEEP;
  assign o_stop_drain = state_r == S_STOP_DRAIN || state_r == S_GIVE_UP;
  assign o_drain_done = o_stop_drain && state_nxt == S_IDLE;
  assign o_giving_up = state_r == S_GIVE_UP;
  assign o_write_wait = i_write_pending[seg_ctx_r]
      && ((state_r == S_LOAD && seg_index_r != '0 && saved_r[seg_ctx_r]) || state_r == S_LEVEL_WAIT);
  assign o_busy = state_r != S_IDLE;
  assign o_restore_addr = save_base_r;
  assign o_save_valid = save_push;
  assign o_save_ctx = held_ctx_r;
  assign o_save_addr = held_save_base_r;
  assign o_release_valid = release_valid_r && i_rst_n;
  assign o_start_ready = state_r == S_IDLE && records_room && i_rst_n;

  logic unused;
  assign unused = ^{i_start.resume, i_start.resume_point, i_restore_beat};

`ifndef SYNTHESIS
  a_release_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid);

  // Read after write: no save-area or coarse-field read of a context while a
  // write of that context is outstanding
  a_restore_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_restore |-> !i_write_pending[seg_ctx_r]);

  a_level_fetch_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_field_fetch && level_first |-> !i_write_pending[seg_ctx_r]);

  a_give_up_releases_suspended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_GIVE_UP && release_now |-> release_status inside {SEG_SUSPENDED, SEG_STOPPED});

  a_held_release_reads_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_now && release_status == SEG_SUSPENDED && state_r != S_GIVE_UP
      |-> !i_field_busy && state_r inside {S_LOAD, S_LEVEL_WAIT});

  a_restore_needs_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restore |-> saved_r[seg_ctx_r]);

  a_save_other_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) save_push |-> held_ctx_r != seg_ctx_r);

`endif

endmodule
