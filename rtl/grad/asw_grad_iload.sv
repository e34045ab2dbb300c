// I line buffer loader. Each of the three slots holds one tile row of the
// level (tile row t in slot t mod 3) and counts the blocks that still have to
// read it. A slot is reloaded only when no block uses it and its last load has
// completed, and the load is issued as 256-byte bursts of the tile row. A
// stop of the loading context drops the bursts not yet issued.
module asw_grad_iload
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_flow_pkg::*;
  import asw_grad_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic       [ NUM_CTX-1:0] i_stop,
    input  logic                      i_load_valid,
    output logic                      o_load_ready,
    input  tile_row_t                 i_load_tile_row,
    input  ctx_t                      i_load_ctx,
    input  addr_t                     i_load_base,
    input  logic       [         7:0] i_load_pitch_high,
    input  level_dim_t                i_load_width,
    input  logic                      i_use_valid,
    input  slot_t                     i_use_slot_low,
    input  slot_t                     i_use_slot_high,
    input  logic                      i_release_valid,
    input  slot_t                     i_release_slot_low,
    input  slot_t                     i_release_slot_high,
    output logic       [ I_SLOTS-1:0] o_slot_loading,
    output logic                      o_rd_req_valid,
    input  logic                      i_rd_req_ready,
    output mem_req_t                  o_rd_req,
    input  logic                      i_rd_cpl_valid,
    input  rd_cpl_t                   i_rd_cpl,
    output logic                      o_fill_valid,
    output logic                      o_fill_bank,
    output logic       [I_WORD_W-1:0] o_fill_word,
    output beat_t                     o_fill_data,
    output logic                      o_busy
);

  localparam int BEATS_W = 9;
  localparam int BEAT_IN_BURST_W = 3;

  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [BURST_W-1:0] burst_t;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_OFFSET,
    ISSUE_ADDRESS,
    ISSUE_BURSTS
  } issue_state_e;

  // Slot state
  logic         [I_SLOTS-1:0]                                      valid_r;
  tile_row_t    [I_SLOTS-1:0]                                      tile_row_r;
  logic         [I_SLOTS-1:0][ I_USERS_W-1:0]                      users_r;
  beats_t       [I_SLOTS-1:0]                                      beats_left_r;
  beats_t       [I_SLOTS-1:0]                                      total_r;
  logic         [I_SLOTS-1:0][ROW_BURSTS-1:0][BEAT_IN_BURST_W-1:0] beat_r;

  // Issue state
  issue_state_e                                                    issue_state_r;
  slot_t                                                           issue_slot_r;
  ctx_t                                                            issue_ctx_r;
  tile_row_t                                                       issue_tile_row_r;
  logic         [        7:0]                                      issue_pitch_high_r;
  addr_t                                                           issue_base_r;
  logic         [       15:0]                                      issue_offset_r;
  addr_t                                                           issue_address_r;
  burst_t                                                          issue_burst_r;
  beats_t                                                          issue_beats_left_r;
  logic                                                            req_valid_r;
  mem_req_t                                                        req_r;

  slot_t                                                           load_slot;
  logic                                                            load_hit;
  logic                                                            load_start;
  beats_t                                                          load_beats;
  logic                                                            req_free;
  logic                                                            issue_now;
  logic                                                            cancel;

  assign load_slot = slot_of(i_load_tile_row);
  assign load_hit = valid_r[load_slot] && tile_row_r[load_slot] == i_load_tile_row;
  assign load_start = i_load_valid && !load_hit && users_r[load_slot] == '0 &&
      beats_left_r[load_slot] == '0 && issue_state_r == ISSUE_IDLE;
  assign o_load_ready = i_load_valid && (load_hit || load_start);

  // Two beats a tile across the width
  assign load_beats = beats_t'({(i_load_width + 11'd7) >> 3, 1'b0});

  assign req_free = !req_valid_r || i_rd_req_ready;
  assign cancel = issue_state_r != ISSUE_IDLE && i_stop[issue_ctx_r];
  assign issue_now = issue_state_r == ISSUE_BURSTS && req_free && !cancel;

  // Issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_state_r <= ISSUE_IDLE;
      req_valid_r   <= 1'b0;
    end else begin
      case (issue_state_r)
        ISSUE_IDLE:    if (load_start) issue_state_r <= ISSUE_OFFSET;
        ISSUE_OFFSET:  issue_state_r <= ISSUE_ADDRESS;
        ISSUE_ADDRESS: issue_state_r <= ISSUE_BURSTS;
        ISSUE_BURSTS: begin
          if (issue_now && issue_beats_left_r <= beats_t'(MAX_BEATS)) issue_state_r <= ISSUE_IDLE;
        end
        default: issue_state_r <= ISSUE_IDLE;
      endcase
      if (cancel) issue_state_r <= ISSUE_IDLE;
      if (req_free) req_valid_r <= issue_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_start) begin
      issue_slot_r       <= load_slot;
      issue_ctx_r        <= i_load_ctx;
      issue_tile_row_r   <= i_load_tile_row;
      issue_pitch_high_r <= i_load_pitch_high;
      issue_base_r       <= i_load_base;
      issue_beats_left_r <= load_beats;
      issue_burst_r      <= '0;
    end
    if (issue_state_r == ISSUE_OFFSET) begin
      issue_offset_r <= 16'(issue_tile_row_r) * 16'(issue_pitch_high_r);
    end
    if (issue_state_r == ISSUE_ADDRESS) begin
      issue_address_r <= issue_base_r + addr_t'({issue_offset_r, 8'h00});
    end
    if (issue_now) begin
      req_r.ctx <= issue_ctx_r;
      req_r.addr <= issue_address_r;
      req_r.len  <= issue_beats_left_r >= beats_t'(MAX_BEATS) ? LEN_W'(MAX_BEATS - 1) :
                                                                 LEN_W'(issue_beats_left_r - 1'b1);
      req_r.tag <= {issue_slot_r, issue_burst_r};
      issue_address_r <= issue_address_r + addr_t'(BURST_BYTES);
      issue_burst_r <= issue_burst_r + 1'b1;
      issue_beats_left_r <= issue_beats_left_r >= beats_t'(MAX_BEATS) ?
          issue_beats_left_r - beats_t'(MAX_BEATS) : '0;
    end
  end

  assign o_rd_req_valid = req_valid_r && i_rst_n;
  assign o_rd_req       = req_r;

  // Completions are registered first and written a cycle later
  logic    cpl_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tag names slot and burst, so the completion context is not needed
  rd_cpl_t cpl_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cpl_valid_r <= 1'b0;
    else cpl_valid_r <= i_rd_cpl_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_cpl_valid) cpl_r <= i_rd_cpl;
  end

  // The tag comes back from the bus and may name any slot and burst, so the
  // beat counts and totals are read through views padded to every tag value,
  // the extra entries repeating the last.
  logic   [2**SLOT_W-1:0][2**BURST_W-1:0][BEAT_IN_BURST_W-1:0] beat_view;
  beats_t [2**SLOT_W-1:0]                                      total_view;

  always_comb begin
    for (int s = 0; s < 2 ** SLOT_W; s++) begin
      total_view[s] = total_r[view_entry(s, I_SLOTS)];
      for (int b = 0; b < 2 ** BURST_W; b++) begin
        beat_view[s][b] = beat_r[view_entry(s, I_SLOTS)][view_entry(b, ROW_BURSTS)];
      end
    end
  end

  // Completions: the tag names slot and burst, beats of one burst arrive in order
  slot_t                        cpl_slot;
  burst_t                       cpl_burst;
  logic   [BEAT_IN_BURST_W-1:0] cpl_beat;
  logic   [        BEATS_W-1:0] cpl_index;

  assign cpl_slot  = cpl_r.tag[BURST_W+:SLOT_W];
  assign cpl_burst = cpl_r.tag[BURST_W-1:0];
  assign cpl_beat  = beat_view[cpl_slot][cpl_burst];
  assign cpl_index = {cpl_burst, cpl_beat};

  // A burst may end early with a single error or discard beat
  beats_t burst_rest;
  beats_t burst_beats;
  beats_t cpl_done;

  assign burst_rest  = total_view[cpl_slot] - beats_t'({cpl_burst, 3'b000});
  assign burst_beats = burst_rest > beats_t'(MAX_BEATS) ? beats_t'(MAX_BEATS) : burst_rest;
  assign cpl_done    = cpl_r.last ? burst_beats - beats_t'(cpl_beat) : beats_t'(1);

  assign o_fill_valid = cpl_valid_r && cpl_r.status == CPL_OK;
  assign o_fill_bank  = cpl_index[1];
  assign o_fill_word  = slot_base(cpl_slot) + I_WORD_W'({cpl_index[BEATS_W-1:2], cpl_index[0]});
  assign o_fill_data  = cpl_r.data;

  // Slot state update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      users_r      <= '0;
      beats_left_r <= '0;
      beat_r       <= '0;
    end else begin
      for (int s = 0; s < I_SLOTS; s++) begin
        logic add;
        logic remove;
        add = i_use_valid && (i_use_slot_low == slot_t'(s) || i_use_slot_high == slot_t'(s));
        remove = i_release_valid &&
            (i_release_slot_low == slot_t'(s) || i_release_slot_high == slot_t'(s));
        users_r[s] <= users_r[s] + I_USERS_W'(add) - I_USERS_W'(remove);
      end

      if (i_flush) valid_r <= '0;

      if (load_start) begin
        valid_r[load_slot]      <= 1'b1;
        tile_row_r[load_slot]   <= i_load_tile_row;
        beats_left_r[load_slot] <= load_beats;
        total_r[load_slot]      <= load_beats;
      end

      // A cancelled load no longer waits for its unissued beats, and the slot
      // is left invalid, so the next row that needs it loads it again
      for (int s = 0; s < I_SLOTS; s++) begin
        beats_t done;
        done = '0;
        if (cpl_valid_r && cpl_slot == slot_t'(s)) done = cpl_done;
        if (cancel && issue_slot_r == slot_t'(s)) done = done + issue_beats_left_r;
        if (done != '0) beats_left_r[s] <= beats_left_r[s] - done;
      end
      if (cpl_valid_r) begin
        beat_r[cpl_slot][cpl_burst] <= cpl_r.last ? '0 : cpl_beat + 1'b1;
        if (cpl_r.status != CPL_OK) valid_r[cpl_slot] <= 1'b0;
      end
      if (cancel) valid_r[issue_slot_r] <= 1'b0;
    end
  end

  assign o_slot_loading = {beats_left_r[2] != '0, beats_left_r[1] != '0, beats_left_r[0] != '0};
  assign o_busy = issue_state_r != ISSUE_IDLE || req_valid_r || |o_slot_loading;

`ifndef SYNTHESIS
  // Checks
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_valid_r |-> beats_left_r[cpl_slot] != '0);

  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_valid_r |-> 32'(cpl_slot) < I_SLOTS);

  a_burst_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_valid_r |-> 32'(cpl_burst) < ROW_BURSTS);

  a_no_reload_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_start |-> users_r[load_slot] == '0);
`endif

endmodule
