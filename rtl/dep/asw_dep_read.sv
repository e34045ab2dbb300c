// Read side of the depth unit. The planner requests a row's bursts in order,
// and beats return in request order, so a tracker works out from its own count
// which tile rows each beat holds. The nearest sample of every tile is found
// by a max tree over keys that put the nearest sample on top. Nothing here
// stalls, so the only room a burst needs is its blocks' slot in the row code
// buffer.
module asw_dep_read
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_dep_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // The conversion constants are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dep_job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_abort,
    input logic     i_stop,

    // Planner
    input  logic     i_plan_start,
    // The destination of the row is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dep_row_t i_plan_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     i_plan_active,
    input  logic     i_plan_hold,
    output logic     o_plan_done,

    // Tracker, loaded for the first row after a drain
    input logic i_track_load,

    // Read port, stream RS_DEPTH
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output mem_req_t o_rd_req,
    input  logic     i_rd_cpl_valid,
    // One context at a time and in order, so context and tag are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_cpl_t  i_rd_cpl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Nearest sample of each tile, in block order
    output logic       o_sample_valid,
    output key_t       o_sample,
    output block_tag_t o_sample_tag,

    output logic o_reads_idle,
    output logic o_busy,
    output logic o_error,
    output logic o_discard
);

  localparam int STAGES = 5;

  typedef logic [READS_W-1:0] reads_t;
  typedef logic [LANES_D16-1:0] lane_mask_t;
  typedef key_t [LANES_D32F-1:0] keys_t;

  // Sample cleaning of D32F: the special values go where an integer compare puts them right
  function automatic key_t clean_float(logic [31:0] value, logic reversed);
    if (value[30:23] == FLOAT_EXP_SPECIAL) return reversed ? '0 : FLOAT_ONE;
    if (value[31] || value[30:23] == '0) return '0;
    if (value[30:0] > FLOAT_ONE[30:0]) return FLOAT_ONE;
    return value;
  endfunction

  function automatic key_t d16_key(logic [15:0] sample, logic reversed);
    logic [15:0] key;
    key = reversed ? sample : ~sample;
    return key_t'(key);
  endfunction

  function automatic key_t larger(key_t first, key_t second);
    return (first > second) ? first : second;
  endfunction

  // Planner
  logic     [BLOCKS_W-1:0] plan_burst_r;
  addr_t                   plan_addr_r;
  ctx_t                    plan_ctx_r;
  logic                    plan_done_r;
  logic                    req_valid_r;
  logic                    req_shown_r;
  mem_req_t                req_r;
  reads_t                  reserved_r;
  tag_t                    tag_r;
  logic                    plan;
  logic                    plan_last;
  logic                    req_accept;
  logic                    cpl_last;

  assign req_accept = o_rd_req_valid && i_rd_req_ready;
  assign cpl_last = i_rd_cpl_valid && i_rd_cpl.last;
  assign plan_last = plan_burst_r == i_job.bursts - 1'b1;
  // Nothing is planned in a cycle in which the context is stopped, so a request that rises
  // while the stop is high was chosen before it
  assign plan = i_plan_active && !i_plan_start && !i_plan_hold && !i_abort && !i_stop &&
      !plan_done_r && (!req_valid_r || req_accept) && 32'(reserved_r) < READS_MAX;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_burst_r <= '0;
      plan_addr_r  <= '0;
      plan_ctx_r   <= '0;
      plan_done_r  <= 1'b1;
      req_valid_r  <= 1'b0;
      req_shown_r  <= 1'b0;
      req_r        <= '0;
      reserved_r   <= '0;
      tag_r        <= '0;
    end else begin
      reserved_r <= reserved_r + reads_t'(plan) - reads_t'(cpl_last);

      if (i_plan_start) begin
        plan_burst_r <= '0;
        plan_addr_r  <= i_plan_row.src_addr;
        plan_ctx_r   <= i_plan_row.ctx;
        plan_done_r  <= 1'b0;
      end else if (i_abort) begin
        plan_done_r <= 1'b1;
      end else if (plan) begin
        plan_burst_r <= plan_burst_r + 1'b1;
        plan_addr_r  <= plan_addr_r + ADDR_W'(BURST_BYTES);
        if (plan_last) plan_done_r <= 1'b1;
      end

      // A request once presented stays until it is taken, also after an abort or a stop
      req_shown_r <= o_rd_req_valid && !req_accept;
      if (plan) begin
        req_valid_r <= 1'b1;
        req_r.ctx   <= plan_ctx_r;
        req_r.addr  <= plan_addr_r;
        req_r.len   <= (plan_last && i_job.last_burst_short) ? LEN_W'(3) : LEN_W'(MAX_BEATS - 1);
        req_r.tag   <= tag_r;
        tag_r       <= tag_r + 1'b1;
      end else if (req_accept) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  assign o_rd_req_valid = req_valid_r && i_rst_n;
  assign o_rd_req = req_r;
  assign o_plan_done = plan_done_r;
  assign o_reads_idle = reserved_r == '0;

  // Tracker
  blocks_t          track_row_r;
  logic             track_slot_r;
  blocks_t          track_burst_r;
  logic       [2:0] track_beat_r;
  logic             data_beat;
  logic             d16;
  logic       [2:0] burst_len;
  logic             burst_end;
  logic             row_end;
  blocks_t          tile;
  logic       [2:0] max_row;
  logic       [2:0] max_column;
  lane_mask_t       lane_mask;
  logic             tile_first;
  logic             tile_last;

  assign d16 = i_job.format == DEPTH_D16;
  assign data_beat = i_rd_cpl_valid && i_rd_cpl.status == CPL_OK && !i_abort;
  assign burst_len = (d16 && i_job.last_burst_short && track_burst_r == i_job.bursts - 1'b1) ?
      3'd3 : 3'd7;
  assign burst_end = track_beat_r == burst_len;
  assign row_end = burst_end && track_burst_r == i_job.bursts - 1'b1;
  assign tile = d16 ? {track_burst_r[BLOCKS_W-2:0], track_beat_r[2]} : track_burst_r;
  assign max_row = (track_row_r == i_job.rows - 1'b1) ? i_job.last_rows : 3'd7;
  assign max_column = (tile == i_job.blocks - 1'b1) ? i_job.last_columns : 3'd7;
  assign tile_first = d16 ? track_beat_r[1:0] == 2'd0 : track_beat_r == 3'd0;
  assign tile_last = d16 ? track_beat_r[1:0] == 2'd3 : track_beat_r == 3'd7;

  // A D16 beat holds tile rows 2k and 2k + 1, a D32F beat one tile row
  always_comb begin
    lane_mask = '0;
    for (int lane = 0; lane < LANES_D16; lane++) begin
      logic [2:0] row;
      logic [2:0] column;
      if (d16) begin
        row = {track_beat_r[1:0], lane[3]};
        column = lane[2:0];
        lane_mask[lane] = row <= max_row && column <= max_column;
      end else if (lane < LANES_D32F) begin
        row = track_beat_r;
        column = lane[2:0];
        lane_mask[lane] = row <= max_row && column <= max_column;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_row_r   <= '0;
      track_slot_r  <= 1'b0;
      track_burst_r <= '0;
      track_beat_r  <= '0;
    end else if (i_track_load) begin
      track_row_r   <= i_plan_row.row;
      track_slot_r  <= i_plan_row.slot;
      track_burst_r <= '0;
      track_beat_r  <= '0;
    end else if (data_beat) begin
      track_beat_r <= burst_end ? '0 : track_beat_r + 1'b1;
      if (burst_end) track_burst_r <= row_end ? '0 : track_burst_r + 1'b1;
      if (row_end) begin
        track_row_r  <= track_row_r + 1'b1;
        track_slot_r <= !track_slot_r;
      end
    end
  end

  // Beat, lane mask and tile marks (stage 1)
  logic       [STAGES-1:0] valid_r;
  beat_t                   beat_s1_r;
  lane_mask_t              mask_s1_r;
  logic       [       1:0] tile_marks_r[2:STAGES];
  block_tag_t              tag_r_s     [1:STAGES];
  logic                    first_s1_r;
  logic                    last_s1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= i_abort ? '0 : {valid_r[STAGES-2:0], data_beat};
    end
  end

  always_ff @(posedge i_clk) begin
    beat_s1_r <= i_rd_cpl.data;
    mask_s1_r <= lane_mask;
    first_s1_r <= tile_first;
    last_s1_r <= tile_last;
    tag_r_s[1] <= {track_slot_r, row_end};
    tile_marks_r[2] <= {first_s1_r, last_s1_r};
    tag_r_s[2] <= tag_r_s[1];
    for (int stage = 3; stage <= STAGES; stage++) begin
      tile_marks_r[stage] <= tile_marks_r[stage-1];
      tag_r_s[stage] <= tag_r_s[stage-1];
    end
  end

  // Keys, and the first level of the D16 tree (stage 2). Masked lanes get key 0, which never
  // beats a sample.
  keys_t keys_s2_r;

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < LANES_D32F; pair++) begin
      if (d16) begin
        key_t even;
        key_t odd;
        even = mask_s1_r[2*pair] ? d16_key(beat_s1_r[32*pair+:16], i_job.reversed) : '0;
        odd  = mask_s1_r[2*pair+1] ? d16_key(beat_s1_r[32*pair+16+:16], i_job.reversed) : '0;
        keys_s2_r[pair] <= larger(even, odd);
      end else begin
        keys_s2_r[pair] <= mask_s1_r[pair] ?
            clean_float(beat_s1_r[32*pair+:32], i_job.reversed) ^ {KEY_W{!i_job.reversed}} : '0;
      end
    end
  end

  // Max tree, one level a stage (stages 3 to 5)
  key_t [3:0] keys_s3_r;
  key_t [1:0] keys_s4_r;
  key_t       key_s5_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) keys_s3_r[k] <= larger(keys_s2_r[2*k], keys_s2_r[2*k+1]);
    for (int k = 0; k < 2; k++) keys_s4_r[k] <= larger(keys_s3_r[2*k], keys_s3_r[2*k+1]);
    key_s5_r <= larger(keys_s4_r[0], keys_s4_r[1]);
  end

  // Tile accumulation (stage 6)
  key_t       tile_key_r;
  key_t       tile_key;
  logic       sample_valid_r;
  key_t       sample_r;
  block_tag_t sample_tag_r;

  assign tile_key = tile_marks_r[5][1] ? key_s5_r : larger(tile_key_r, key_s5_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= valid_r[4] && tile_marks_r[5][0] && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) tile_key_r <= tile_key;
    sample_r <= d16 ? d16_key(tile_key[15:0], i_job.reversed) : tile_key ^ {KEY_W{!i_job.reversed}};
    sample_tag_r <= tag_r_s[5];
  end

  assign o_sample_valid = sample_valid_r;
  assign o_sample = sample_r;
  assign o_sample_tag = sample_tag_r;
  assign o_busy = |valid_r || sample_valid_r;

  // Errors. An error of a read made ahead belongs to the row planned, so it outlives the row
  // start. A discard is no error: it comes from a give-up or from a stop of the context.
  logic error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else begin
      error_r <= (error_r && !i_track_load) || (i_rd_cpl_valid && i_rd_cpl.status == CPL_ERROR);
    end
  end

  assign o_error   = error_r;
  assign o_discard = i_rd_cpl_valid && i_rd_cpl.status == CPL_DISCARD;

`ifndef SYNTHESIS
  // Checks
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_no_read_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !req_shown_r |-> !$past(
      i_stop
  ));

  a_reads_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reserved_r) <= READS_MAX);

  a_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> o_rd_req.addr[7:0] == '0);

  a_no_completion_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_cpl_valid |-> reserved_r != '0);

  a_tile_has_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_beat && tile_first |-> lane_mask[0]);
`endif

endmodule
