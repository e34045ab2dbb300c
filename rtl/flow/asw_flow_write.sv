// Field and save-area writes of the flow unit. Words of a block row are packed
// into beats and cut into bursts at 256-byte boundaries, and a burst is
// requested only once all of its beats are queued. The beat RAM is split into
// lanes that each hold one context's writes in order, and a lane's next burst
// is offered to the AXI engine only while its context is eligible, so a
// context that left the unit unable to write holds up its own lane alone.
// Bursts are counted per context, because responses of different contexts
// carry different IDs and can return out of order.
module asw_flow_write
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_flow_pkg::BLOCK_INDEX_W;
#(
    parameter int BEAT_DEPTH = 32,
    parameter int WRITE_LANES = 2,
    parameter int HOLD_CYCLES = 512,
    localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1),
    localparam int BURST_COUNT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Row of field words
    input  logic                      i_row_open,
    output logic                      o_row_ready,
    input  ctx_t                      i_row_ctx,
    input  addr_t                     i_row_base,
    input  logic  [BLOCK_INDEX_W-1:0] i_row_words,
    input  logic                      i_word_valid,
    input  logic  [             31:0] i_word,
    input  logic                      i_row_abort,

    // Save block
    input  logic  i_save_valid,
    output logic  o_save_room,
    input  ctx_t  i_save_ctx,
    input  addr_t i_save_addr,
    input  beat_t i_save_beat,

    // Write port
    input  logic     [NUM_CTX-1:0] i_wr_eligible,
    output logic                   o_wr_req_valid,
    input  logic                   i_wr_req_ready,
    output mem_req_t               o_wr_req,
    output logic                   o_wr_beat_valid,
    input  logic                   i_wr_beat_ready,
    output wr_beat_t               o_wr_beat,
    input  logic                   i_wr_cpl_valid,
    input  wr_cpl_t                i_wr_cpl,

    // Progress
    output logic [BEAT_COUNT_W-1:0]                    o_beat_free,
    output logic [     NUM_CTX-1:0][BURST_COUNT_W-1:0] o_closed,
    output logic [     NUM_CTX-1:0][BURST_COUNT_W-1:0] o_completed,
    output logic                                       o_cpl_valid,
    output ctx_t                                       o_cpl_ctx,
    output logic                                       o_cpl_error,
    output logic                                       o_idle,
    output logic [     NUM_CTX-1:0]                    o_ctx_pending,
    output logic [     NUM_CTX-1:0]                    o_ctx_busy,
    output logic [     NUM_CTX-1:0]                    o_ctx_held,
    output logic [     NUM_CTX-1:0]                    o_ctx_stalled
);

  localparam int WORDS_PER_BEAT = BEAT_BYTES / 4;
  localparam int WORDS_PER_BURST = BURST_BYTES / 4;
  localparam int BEAT_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int LANE_DEPTH = BEAT_DEPTH / WRITE_LANES;
  localparam int LANE_W = (WRITE_LANES > 1) ? $clog2(WRITE_LANES) : 1;
  localparam int SLOT_W = $clog2(LANE_DEPTH);
  localparam int LANE_COUNT_W = $clog2(LANE_DEPTH + 1);
  localparam int RAM_ADDR_W = $clog2(BEAT_DEPTH);
  localparam int OUT_DEPTH = 3;
  // Every queued request still has its beats in its lane, so these depths never fill
  localparam int REQ_DEPTH = LANE_DEPTH;
  localparam int ORDER_DEPTH = BEAT_DEPTH;

  typedef logic [BURST_COUNT_W-1:0] burst_count_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LANE_COUNT_W-1:0] lane_count_t;

  typedef struct packed {
    lane_t            lane;
    logic [LEN_W-1:0] len;
  } order_t;

  // Lane of a context: the busy lane it owns, else the lowest free one
  logic        [WRITE_LANES-1:0] lane_busy;
  ctx_t        [WRITE_LANES-1:0] lane_ctx_r;
  lane_count_t [WRITE_LANES-1:0] lane_count_r;

  function automatic logic lane_for(input ctx_t ctx, input logic [WRITE_LANES-1:0] busy,
                                    input ctx_t [WRITE_LANES-1:0] owner, output lane_t lane);
    logic found;
    found = 1'b0;
    lane  = '0;
    for (int l = WRITE_LANES - 1; l >= 0; l--) begin
      if (!busy[l]) begin
        found = 1'b1;
        lane  = lane_t'(l);
      end
    end
    for (int l = 0; l < WRITE_LANES; l++) begin
      if (busy[l] && owner[l] == ctx) begin
        found = 1'b1;
        lane  = lane_t'(l);
      end
    end
    return found;
  endfunction

  logic  row_lane_found;
  lane_t row_lane;
  logic  save_lane_found;
  lane_t save_lane;

  always_comb begin
    row_lane_found  = lane_for(i_row_ctx, lane_busy, lane_ctx_r, row_lane);
    save_lane_found = lane_for(i_save_ctx, lane_busy, lane_ctx_r, save_lane);
  end

  // Row state
  logic  [WORDS_PER_BEAT-1:0][31:0] words_r;
  logic  [ BLOCK_INDEX_W-1:0]       word_index_r;
  logic  [ BLOCK_INDEX_W-1:0]       row_words_r;
  addr_t                            row_base_r;
  ctx_t                             row_ctx_r;
  lane_t                            row_lane_r;
  logic                             row_active_r;
  logic                             row_abort_r;
  logic  [         LEN_W-1:0]       burst_beats_r;
  logic                             row_last_word;
  logic                             beat_full;
  logic                             burst_full;
  logic  [               2:0]       word_slot;
  logic                             field_beat;
  logic                             burst_close;
  logic                             row_room;
  logic                             abort_now;
  logic                             pad_push;
  logic                             row_done;
  logic  [    AXI_DATA_W-1:0]       field_data;
  logic  [    AXI_STRB_W-1:0]       field_strobe;

  assign word_slot = word_index_r[2:0];
  assign row_last_word = word_index_r == row_words_r - 1'b1;
  assign beat_full = word_slot == 3'(WORDS_PER_BEAT - 1);
  assign burst_full = word_index_r[5:0] == 6'(WORDS_PER_BURST - 1);
  assign field_beat = i_word_valid && (beat_full || row_last_word);
  assign burst_close = i_word_valid && (burst_full || row_last_word);
  assign row_room = lane_count_r[row_lane_r] < lane_count_t'(LANE_DEPTH);

  // A row cut short by a stop keeps the beats of its open burst in the lane.
  // We close that burst with one empty beat (strobe 0), so the beats leave with
  // a request of their own and never run into the next row's burst.
  assign abort_now = row_active_r && (i_row_abort || row_abort_r);
  assign pad_push = abort_now && burst_beats_r != '0 && row_room;
  assign row_done = (i_word_valid && row_last_word) || (abort_now && (burst_beats_r == '0 || pad_push));

  assign o_row_ready = row_lane_found && !row_active_r;

  always_comb begin
    field_data   = '0;
    field_strobe = '0;
    for (int slot = 0; slot < WORDS_PER_BEAT; slot++) begin
      if (3'(slot) < word_slot) begin
        field_data[slot*32+:32] = words_r[slot];
        field_strobe[slot*4+:4] = 4'hF;
      end
    end
    field_data[word_slot*32+:32] = i_word;
    field_strobe[word_slot*4+:4] = 4'hF;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_index_r  <= '0;
      burst_beats_r <= '0;
      row_active_r  <= 1'b0;
      row_abort_r   <= 1'b0;
      row_lane_r    <= '0;
    end else if (i_row_open) begin
      word_index_r  <= '0;
      burst_beats_r <= '0;
      row_active_r  <= 1'b1;
      row_abort_r   <= 1'b0;
      row_lane_r    <= row_lane;
    end else begin
      if (row_done) begin
        row_active_r <= 1'b0;
        row_abort_r  <= 1'b0;
      end else if (abort_now) begin
        row_abort_r <= 1'b1;
      end
      if (pad_push) begin
        burst_beats_r <= '0;
      end else if (i_word_valid) begin
        word_index_r <= word_index_r + 1'b1;
        if (burst_full || row_last_word) begin
          burst_beats_r <= '0;
        end else if (beat_full) begin
          burst_beats_r <= burst_beats_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_open) begin
      row_words_r <= i_row_words;
      row_base_r  <= i_row_base;
      row_ctx_r   <= i_row_ctx;
    end
    if (i_word_valid) begin
      words_r[word_slot] <= i_word;
    end
  end

  // Lane owners
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_ctx_r <= '0;
    end else if (i_row_open) begin
      lane_ctx_r[row_lane] <= i_row_ctx;
    end else if (i_save_valid) begin
      lane_ctx_r[save_lane] <= i_save_ctx;
    end
  end

  always_comb begin
    for (int l = 0; l < WRITE_LANES; l++) begin
      lane_busy[l] = lane_count_r[l] != '0 || (row_active_r && row_lane_r == lane_t'(l));
    end
  end

  assign o_save_room = save_lane_found && lane_count_r[save_lane] < lane_count_t'(LANE_DEPTH);

  // Beat RAM, one region a lane
  logic                    beat_push;
  lane_t                   push_lane;
  logic  [     BEAT_W-1:0] beat_in;
  slot_t [WRITE_LANES-1:0] write_slot_r;
  slot_t [WRITE_LANES-1:0] read_slot_r;
  logic                    ram_read;
  lane_t                   read_lane;
  logic  [     BEAT_W-1:0] ram_read_data;

  assign beat_push = field_beat || i_save_valid || pad_push;
  assign push_lane = i_save_valid ? save_lane : row_lane_r;

  always_comb begin
    if (i_save_valid) begin
      beat_in = {i_save_beat, {AXI_STRB_W{1'b1}}, 1'b1};
    end else if (pad_push) begin
      beat_in = {{AXI_DATA_W{1'b0}}, {AXI_STRB_W{1'b0}}, 1'b1};
    end else begin
      beat_in = {field_data, field_strobe, burst_full || row_last_word};
    end
  end

  asw_ram_1r1w #(
      .WORDS(BEAT_DEPTH),
      .WIDTH(BEAT_W)
  ) u_beats (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (ram_read),
      .i_read_address (RAM_ADDR_W'({read_lane, read_slot_r[read_lane]})),
      .o_read_data    (ram_read_data),
      .i_write_enable (beat_push),
      .i_write_address(RAM_ADDR_W'({push_lane, write_slot_r[push_lane]})),
      .i_write_data   (beat_in)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= '0;
      read_slot_r  <= '0;
      lane_count_r <= '0;
    end else begin
      for (int l = 0; l < WRITE_LANES; l++) begin
        if (beat_push && push_lane == lane_t'(l)) write_slot_r[l] <= write_slot_r[l] + 1'b1;
        if (ram_read && read_lane == lane_t'(l)) read_slot_r[l] <= read_slot_r[l] + 1'b1;
        lane_count_r[l] <= lane_count_r[l] + lane_count_t'(beat_push && push_lane == lane_t'(l))
            - lane_count_t'(ram_read && read_lane == lane_t'(l));
      end
    end
  end

  // Burst requests per lane, queued once their last beat is in
  logic                                                req_push;
  mem_req_t                                            req_in;
  logic     [WRITE_LANES-1:0]                          req_in_ready;
  logic     [WRITE_LANES-1:0]                          lane_req_valid;
  mem_req_t [WRITE_LANES-1:0]                          lane_req;
  logic     [WRITE_LANES-1:0]                          lane_req_pop;
  logic     [WRITE_LANES-1:0][$clog2(REQ_DEPTH+1)-1:0] lane_req_count;

  assign req_push = burst_close || i_save_valid || pad_push;

  always_comb begin
    req_in = '0;
    if (i_save_valid) begin
      req_in.ctx  = i_save_ctx;
      req_in.addr = i_save_addr;
      req_in.len  = '0;
    end else begin
      req_in.ctx  = row_ctx_r;
      req_in.addr = row_base_r + ADDR_W'({word_index_r[BLOCK_INDEX_W-1:6], 8'h00});
      req_in.len  = burst_beats_r;
    end
  end

  for (genvar l = 0; l < WRITE_LANES; l++) begin : g_lane
    asw_fifo #(
        .WIDTH($bits(mem_req_t)),
        .DEPTH(REQ_DEPTH)
    ) u_requests (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (1'b0),
        .i_in_valid (req_push && push_lane == lane_t'(l)),
        .o_in_ready (req_in_ready[l]),
        .i_in_data  (req_in),
        .o_out_valid(lane_req_valid[l]),
        .i_out_ready(lane_req_pop[l]),
        .o_out_data (lane_req[l]),
        .o_count    (lane_req_count[l])
    );
  end

  // Request register, loaded from a lane whose context is eligible
  logic     [WRITE_LANES-1:0] candidate;
  logic     [WRITE_LANES-1:0] pick_grant;
  lane_t                      pick_lane;
  logic                       request_valid_r;
  mem_req_t                   request_r;
  lane_t                      request_lane_r;
  logic                       request_accept;
  logic                       request_free;
  logic                       load;

  assign request_accept = request_valid_r && i_wr_req_ready;
  assign request_free   = !request_valid_r || request_accept;

  always_comb begin
    for (int l = 0; l < WRITE_LANES; l++) begin
      candidate[l] = lane_req_valid[l] && i_wr_eligible[lane_ctx_r[l]] && request_free;
    end
  end

  asw_rr_arb #(
      .N(WRITE_LANES)
  ) u_lane_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (candidate),
      .i_advance    (1'b1),
      .o_grant      (pick_grant),
      .o_grant_index(pick_lane)
  );

  assign load = candidate != '0;
  assign lane_req_pop = pick_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else if (request_free) begin
      request_valid_r <= load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      request_r      <= lane_req[pick_lane];
      request_lane_r <= pick_lane;
    end
  end

  assign o_wr_req_valid = request_valid_r;
  assign o_wr_req = request_r;

  // Accepted bursts in port order, read out of their lanes beat by beat
  order_t                             order_in;
  logic                               order_in_ready;
  logic                               order_valid;
  order_t                             order_head;
  logic                               order_pop;
  logic   [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic   [                LEN_W-1:0] read_beat_r;
  logic                               read_in_flight_r;
  logic                               out_in_ready;
  logic   [  $clog2(OUT_DEPTH+1)-1:0] out_count;
  logic   [               BEAT_W-1:0] beat_out;
  logic                               beat_out_valid;

  assign order_in.lane = request_lane_r;
  assign order_in.len  = request_r.len;

  asw_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (request_accept),
      .o_in_ready (order_in_ready),
      .i_in_data  (order_in),
      .o_out_valid(order_valid),
      .i_out_ready(order_pop),
      .o_out_data (order_head),
      .o_count    (order_count)
  );

  assign read_lane = order_head.lane;
  assign ram_read  = order_valid && 32'(out_count) + 32'(read_in_flight_r) < OUT_DEPTH;
  assign order_pop = ram_read && read_beat_r == order_head.len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_beat_r <= '0;
      read_in_flight_r <= 1'b0;
    end else begin
      read_in_flight_r <= ram_read;
      if (ram_read) read_beat_r <= order_pop ? '0 : read_beat_r + 1'b1;
    end
  end

  asw_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (read_in_flight_r),
      .o_in_ready (out_in_ready),
      .i_in_data  (ram_read_data),
      .o_out_valid(beat_out_valid),
      .i_out_ready(i_wr_beat_ready),
      .o_out_data (beat_out),
      .o_count    (out_count)
  );

  assign o_wr_beat_valid = beat_out_valid;
  assign o_wr_beat = wr_beat_t'(beat_out);

  // Bursts closed and completed, per context
  burst_count_t [NUM_CTX-1:0] closed_r;
  burst_count_t [NUM_CTX-1:0] completed_r;
  logic         [NUM_CTX-1:0] pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r    <= '0;
      completed_r <= '0;
    end else begin
      if (req_push) begin
        closed_r[req_in.ctx] <= closed_r[req_in.ctx] + 1'b1;
      end
      if (i_wr_cpl_valid) begin
        completed_r[i_wr_cpl.ctx] <= completed_r[i_wr_cpl.ctx] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) pending[c] = closed_r[c] != completed_r[c];
  end

  assign o_beat_free = BEAT_COUNT_W'(LANE_DEPTH) - BEAT_COUNT_W'(lane_count_r[row_lane_r]);
  assign o_closed = closed_r;
  assign o_completed = completed_r;
  assign o_cpl_valid = i_wr_cpl_valid;
  assign o_cpl_ctx = i_wr_cpl.ctx;
  assign o_cpl_error = i_wr_cpl.status != CPL_OK;
  assign o_idle = pending == '0 && lane_busy == '0 && !request_valid_r && !order_valid
      && !beat_out_valid && !read_in_flight_r;
  assign o_ctx_pending = pending;

  // Beats of an open burst are not counted as closed, so the open row marks its context too
  assign o_ctx_busy = pending | (row_active_r ? NUM_CTX'(1) << row_ctx_r : '0);

  // Held and stalled lanes
  logic [WRITE_LANES-1:0] lane_empty;

  always_comb begin
    for (int l = 0; l < WRITE_LANES; l++) begin
      lane_empty[l] = lane_count_r[l] == '0 && !lane_req_valid[l];
    end
  end

  asw_flow_hold #(
      .WRITE_LANES(WRITE_LANES),
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_hold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lane_busy     (lane_busy),
      .i_lane_empty    (lane_empty),
      .i_lane_ctx      (lane_ctx_r),
      .i_lane_req_valid(lane_req_valid),
      .i_lane_req_pop  (lane_req_pop),
      .i_wr_eligible   (i_wr_eligible),
      .o_ctx_held      (o_ctx_held),
      .o_ctx_stalled   (o_ctx_stalled)
  );

  logic unused;
  assign unused = ^{i_wr_cpl.tag, lane_req_count, order_count};

`ifndef SYNTHESIS
  logic [WRITE_LANES-1:0] owner_match;

  always_comb begin
    for (int l = 0; l < WRITE_LANES; l++)
    owner_match[l] = lane_busy[l] && lane_ctx_r[l] == i_row_ctx;
  end

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_push |-> lane_count_r[push_lane] < lane_count_t'(LANE_DEPTH));

  a_request_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push |-> req_in_ready[push_lane]);

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_accept |-> order_in_ready);

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_in_flight_r |-> out_in_ready);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_save_valid, i_word_valid, pad_push, i_row_open}
  ));

  a_words_in_open_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid |-> row_active_r && !row_abort_r && !i_row_abort);

  a_row_open_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_open |-> o_row_ready);

  a_save_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_save_valid |-> o_save_room);

  a_one_lane_a_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(owner_match));

  a_read_has_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_read |-> lane_count_r[read_lane] != '0);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));

  a_completion_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_cpl_valid |-> pending[i_wr_cpl.ctx]);
`endif

endmodule
