// Write path of the vector scatter.
//
// Finished rows arrive as whole bursts, so a burst is requested only once all
// its beats are queued and they follow the request without gaps. Each segment
// owns a record that counts its bursts from queueing to write completion. The
// oldest record completes its segment once it is closed and its count is zero.
// Records of a given-up job are marked abandoned, and their bursts that are
// not requested yet are dropped without changing the completion status. The
// give-up reaches the AXI engine only while a context has no other record
// open, so the engine never discards a burst of a row that stands.
module asw_scat_write
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_seg_pkg::*;
  import asw_scat_pkg::*;
#(
    parameter  int BEAT_DEPTH    = 64,
    parameter  int BURST_DEPTH   = 16,
    localparam int BEAT_COUNT_W  = $clog2(BEAT_DEPTH + 1),
    localparam int BURST_COUNT_W = $clog2(BURST_DEPTH + 1)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic          [      NUM_CTX-1:0] i_stop,
    input  logic                              i_beat_push,
    input  wr_beat_t                          i_beat,
    input  logic                              i_burst_push,
    input  burst_t                            i_burst,
    output logic          [ BEAT_COUNT_W-1:0] o_beat_count,
    output logic          [BURST_COUNT_W-1:0] o_burst_count,
    input  logic                              i_record_open,
    input  ctx_t                              i_record_ctx,
    input  seg_index_t                        i_record_index,
    output logic                              o_record_free,
    output record_t                           o_record_next,
    input  logic                              i_record_close,
    input  record_t                           i_record_close_id,
    input  logic                              i_record_silent,
    input  logic                              i_record_kill,
    input  record_t                           i_record_kill_id,
    // Job tag of a record, taken at its open, and the abandon of all records of that tag
    input  job_tag_t                          i_tag,
    input  logic                              i_record_abandon,
    output logic                              o_request_abandoned,
    // A record of the context is open and not abandoned or stopped
    output logic          [      NUM_CTX-1:0] o_ctx_live,
    output logic                              o_wr_req_valid,
    input  logic                              i_wr_req_ready,
    output mem_req_t                          o_wr_req,
    output logic                              o_wr_beat_valid,
    input  logic                              i_wr_beat_ready,
    output wr_beat_t                          o_wr_beat,
    input  logic                              i_wr_cpl_valid,
    input  wr_cpl_t                           i_wr_cpl,
    output logic                              o_complete_valid,
    output seg_complete_t                     o_complete,
    output record_t                           o_complete_record,
    output logic          [      NUM_CTX-1:0] o_ctx_pending
);

  localparam int COUNT_W = 8;

  typedef enum logic [1:0] {
    SEND_IDLE = 2'd0,
    SEND_REQ  = 2'd1,
    SEND_DATA = 2'd2,
    SEND_DROP = 2'd3
  } send_state_e;

  // Queues
  logic     beat_out_valid;
  logic     beat_pop;
  wr_beat_t beat_head;
  logic     burst_out_valid;
  logic     burst_pop;
  burst_t   burst_head;
  logic     beat_in_ready;
  logic     burst_in_ready;

  asw_fifo_ram #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_beat_push),
      .o_in_ready (beat_in_ready),
      .i_in_data  (i_beat),
      .o_out_valid(beat_out_valid),
      .i_out_ready(beat_pop),
      .o_out_data (beat_head),
      .o_count    (o_beat_count)
  );

  asw_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_burst_push),
      .o_in_ready (burst_in_ready),
      .i_in_data  (i_burst),
      .o_out_valid(burst_out_valid),
      .i_out_ready(burst_pop),
      .o_out_data (burst_head),
      .o_count    (o_burst_count)
  );

  // Sender
  send_state_e                   state_r;
  logic        [      LEN_W-1:0] beats_left_r;
  mem_req_t                      req_r;
  logic        [NUM_RECORDS-1:0] killed_r;
  logic        [NUM_RECORDS-1:0] abandoned_r;
  logic                          drop_head;
  logic                          drop_stopped;
  logic                          drop_burst;
  logic                          take_burst;
  logic                          req_accept;
  logic                          beat_accept;
  logic                          req_abandoned;
  record_t                       req_record;

  // Bursts of a stopped segment are dropped even once its context runs again
  assign drop_stopped  = i_stop[burst_head.ctx] || killed_r[burst_head.record];
  assign drop_head     = drop_stopped || abandoned_r[burst_head.record];
  assign drop_burst    = state_r == SEND_IDLE && burst_out_valid && drop_head;
  assign take_burst    = state_r == SEND_IDLE && burst_out_valid && !drop_head;
  assign burst_pop     = drop_burst || take_burst;
  assign req_accept    = state_r == SEND_REQ && i_wr_req_ready;
  assign beat_accept   = state_r == SEND_DATA && beat_out_valid && i_wr_beat_ready;
  assign beat_pop      = beat_accept || (state_r == SEND_DROP && beat_out_valid);

  assign req_record    = record_t'(req_r.tag);
  assign req_abandoned = abandoned_r[req_record];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEND_IDLE;
    end else begin
      unique case (state_r)
        SEND_IDLE: begin
          if (drop_burst) state_r <= SEND_DROP;
          if (take_burst) state_r <= SEND_REQ;
        end
        SEND_REQ: begin
          if (req_accept) state_r <= SEND_DATA;
        end
        SEND_DATA, SEND_DROP: begin
          if (beat_pop && beats_left_r == '0) state_r <= SEND_IDLE;
        end
        default: state_r <= SEND_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_pop) begin
      beats_left_r <= burst_head.len;
      req_r.ctx    <= burst_head.ctx;
      req_r.addr   <= burst_head.addr;
      req_r.len    <= burst_head.len;
      req_r.tag    <= tag_t'(burst_head.record);
    end else if (beat_pop) begin
      beats_left_r <= beats_left_r - 1'b1;
    end
  end

  // Segment records
  logic          [NUM_RECORDS-1:0]              used_r;
  logic          [NUM_RECORDS-1:0]              closed_r;
  logic          [NUM_RECORDS-1:0]              silent_r;
  logic          [NUM_RECORDS-1:0]              error_r;
  logic          [NUM_RECORDS-1:0]              dropped_r;
  job_tag_t      [NUM_RECORDS-1:0]              job_tag_r;
  logic                                         write_failed;
  logic          [NUM_RECORDS-1:0][COUNT_W-1:0] count_r;
  ctx_t          [NUM_RECORDS-1:0]              ctx_r;
  seg_index_t    [NUM_RECORDS-1:0]              index_r;
  record_t                                      head_r;
  record_t                                      tail_r;
  logic                                         retire;
  logic                                         complete_valid_r;
  seg_complete_t                                complete_r;
  record_t                                      complete_record_r;
  record_t                                      cpl_record;

  assign cpl_record = record_t'(i_wr_cpl.tag);
  // A discard of an abandoned record comes from its job's give-up and is no error. Any other
  // discard comes from a stop or a fault and still counts.
  assign write_failed = i_wr_cpl.status == CPL_ERROR ||
      (i_wr_cpl.status == CPL_DISCARD && !abandoned_r[cpl_record]);
  assign retire = used_r[head_r] && closed_r[head_r] && count_r[head_r] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r           <= '0;
      closed_r         <= '0;
      silent_r         <= '0;
      error_r          <= '0;
      dropped_r        <= '0;
      killed_r         <= '0;
      abandoned_r      <= '0;
      count_r          <= '0;
      head_r           <= '0;
      tail_r           <= '0;
      complete_valid_r <= 1'b0;
    end else begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        count_r[r] <= count_r[r] + COUNT_W'(i_burst_push && i_burst.record == record_t'(r))
            - COUNT_W'(i_wr_cpl_valid && cpl_record == record_t'(r))
            - COUNT_W'(drop_burst && burst_head.record == record_t'(r));
      end

      if (i_wr_cpl_valid && write_failed) error_r[cpl_record] <= 1'b1;
      if (drop_burst && drop_stopped) dropped_r[burst_head.record] <= 1'b1;

      if (i_record_abandon) begin
        for (int r = 0; r < NUM_RECORDS; r++) begin
          if (used_r[r] && job_tag_r[r] == i_tag) abandoned_r[r] <= 1'b1;
        end
      end

      if (i_record_kill) killed_r[i_record_kill_id] <= 1'b1;

      if (i_record_close) begin
        closed_r[i_record_close_id] <= 1'b1;
        silent_r[i_record_close_id] <= i_record_silent;
      end

      complete_valid_r <= retire && !silent_r[head_r];
      if (retire) begin
        used_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end

      if (i_record_open) begin
        used_r[tail_r]      <= 1'b1;
        closed_r[tail_r]    <= 1'b0;
        silent_r[tail_r]    <= 1'b0;
        error_r[tail_r]     <= 1'b0;
        dropped_r[tail_r]   <= 1'b0;
        killed_r[tail_r]    <= 1'b0;
        abandoned_r[tail_r] <= i_record_abandon;
        job_tag_r[tail_r]   <= i_tag;
        ctx_r[tail_r]       <= i_record_ctx;
        index_r[tail_r]     <= i_record_index;
        tail_r              <= tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      complete_r.ctx <= ctx_r[head_r];
      complete_r.index <= index_r[head_r];
      complete_r.status <= error_r[head_r] ? SEG_ERROR : dropped_r[head_r] ? SEG_STOPPED : SEG_DONE;
      complete_record_r <= head_r;
    end
  end

  // Outputs
  assign o_record_free       = !used_r[tail_r];
  assign o_record_next       = tail_r;
  assign o_wr_req_valid      = i_rst_n && state_r == SEND_REQ;
  assign o_wr_req            = req_r;
  assign o_wr_beat_valid     = i_rst_n && state_r == SEND_DATA && beat_out_valid;
  assign o_wr_beat           = beat_head;
  assign o_complete_valid    = i_rst_n && complete_valid_r;
  assign o_complete          = complete_r;
  assign o_complete_record   = complete_record_r;
  assign o_request_abandoned = state_r == SEND_REQ && req_abandoned;

  // A record holds its bursts from queueing to completion
  always_comb begin
    o_ctx_pending = '0;
    o_ctx_live    = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (used_r[r]) o_ctx_pending[ctx_r[r]] = 1'b1;
      if (used_r[r] && !abandoned_r[r] && !killed_r[r]) o_ctx_live[ctx_r[r]] = 1'b1;
    end
  end

  logic unused_write;
  assign unused_write = ^{i_wr_cpl.ctx, i_wr_cpl.tag};

`ifndef SYNTHESIS
  // Checks
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_push |-> beat_in_ready);

  a_burst_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_push |-> burst_in_ready);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_completion_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_cpl_valid |-> used_r[cpl_record] && count_r[cpl_record] != '0);

  a_open_free_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_open |-> o_record_free);

  a_push_open_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_burst_push |-> used_r[i_burst.record] && !closed_r[i_burst.record]);
`endif

endmodule
