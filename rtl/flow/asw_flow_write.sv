// Field and save-area writes of the flow unit. Words of a block row are packed
// into beats and cut into bursts at 256-byte boundaries, and a burst is
// requested only once all of its beats are queued. A save is one full beat.
// Bursts are counted per context, because responses of different contexts
// carry different IDs and can return out of order.
module asw_flow_write
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_flow_pkg::BLOCK_INDEX_W;
#(
    parameter int BEAT_DEPTH = 32,
    localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1),
    localparam int BURST_COUNT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Row of field words
    input logic                      i_row_open,
    input ctx_t                      i_row_ctx,
    input addr_t                     i_row_base,
    input logic  [BLOCK_INDEX_W-1:0] i_row_words,
    input logic                      i_word_valid,
    input logic  [             31:0] i_word,

    // Save block
    input logic  i_save_valid,
    input ctx_t  i_save_ctx,
    input addr_t i_save_addr,
    input beat_t i_save_beat,

    // Write port
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output mem_req_t o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_cpl_valid,
    input  wr_cpl_t  i_wr_cpl,

    // Progress
    output logic [BEAT_COUNT_W-1:0]                    o_beat_free,
    output logic [     NUM_CTX-1:0][BURST_COUNT_W-1:0] o_closed,
    output logic [     NUM_CTX-1:0][BURST_COUNT_W-1:0] o_completed,
    output logic                                       o_cpl_valid,
    output ctx_t                                       o_cpl_ctx,
    output logic                                       o_cpl_error,
    output logic                                       o_idle,
    output logic [     NUM_CTX-1:0]                    o_ctx_busy
);

  localparam int WORDS_PER_BEAT = BEAT_BYTES / 4;
  localparam int WORDS_PER_BURST = BURST_BYTES / 4;
  localparam int BEAT_W = AXI_DATA_W + AXI_STRB_W + 1;
  // Every queued request still has its beats queued, so this depth never fills
  localparam int REQ_DEPTH = BEAT_DEPTH;

  typedef logic [BURST_COUNT_W-1:0] burst_count_t;

  // Beat assembly
  logic  [WORDS_PER_BEAT-1:0][31:0] words_r;
  logic  [ BLOCK_INDEX_W-1:0]       word_index_r;
  logic  [ BLOCK_INDEX_W-1:0]       row_words_r;
  addr_t                            row_base_r;
  ctx_t                             row_ctx_r;
  logic  [         LEN_W-1:0]       burst_beats_r;
  logic                             row_last_word;
  logic                             beat_full;
  logic                             burst_full;
  logic  [               2:0]       word_slot;
  logic                             field_beat;
  logic  [    AXI_DATA_W-1:0]       field_data;
  logic  [    AXI_STRB_W-1:0]       field_strobe;

  assign word_slot = word_index_r[2:0];
  assign row_last_word = word_index_r == row_words_r - 1'b1;
  assign beat_full = word_slot == 3'(WORDS_PER_BEAT - 1);
  assign burst_full = word_index_r[5:0] == 6'(WORDS_PER_BURST - 1);
  assign field_beat = i_word_valid && (beat_full || row_last_word);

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
    end else if (i_row_open) begin
      word_index_r  <= '0;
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

  // Beat queue
  logic                    beat_push;
  logic [      BEAT_W-1:0] beat_in;
  logic                    beat_in_ready;
  logic                    beat_out_valid;
  logic                    beat_out_ready;
  logic [      BEAT_W-1:0] beat_out;
  logic [BEAT_COUNT_W-1:0] beat_count;

  assign beat_push = field_beat || i_save_valid;
  assign beat_in = i_save_valid ? {i_save_beat, {AXI_STRB_W{1'b1}}, 1'b1}
                                : {field_data, field_strobe, burst_full || row_last_word};

  asw_fifo_ram #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (beat_push),
      .o_in_ready (beat_in_ready),
      .i_in_data  (beat_in),
      .o_out_valid(beat_out_valid),
      .i_out_ready(beat_out_ready),
      .o_out_data (beat_out),
      .o_count    (beat_count)
  );

  // Burst requests, queued once their last beat is in
  logic                               req_push;
  mem_req_t                           req_in;
  logic                               req_in_ready;
  logic     [$clog2(REQ_DEPTH+1)-1:0] req_count;
  logic                               burst_close;

  assign burst_close = i_word_valid && (burst_full || row_last_word);
  assign req_push = burst_close || i_save_valid;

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

  asw_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_requests (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (req_push),
      .o_in_ready (req_in_ready),
      .i_in_data  (req_in),
      .o_out_valid(o_wr_req_valid),
      .i_out_ready(i_wr_req_ready),
      .o_out_data (o_wr_req),
      .o_count    (req_count)
  );

  // Beats follow their accepted requests
  localparam int OWED_W = BEAT_COUNT_W + 1;

  logic [OWED_W-1:0] beats_owed_r;
  logic              req_accept;
  logic              beat_accept;

  assign req_accept = o_wr_req_valid && i_wr_req_ready;
  assign beat_out_ready = i_wr_beat_ready && beats_owed_r != '0;
  assign beat_accept = beat_out_valid && beat_out_ready;
  assign o_wr_beat_valid = beat_out_valid && beats_owed_r != '0;
  assign o_wr_beat = wr_beat_t'(beat_out);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_owed_r <= '0;
    end else begin
      beats_owed_r <= beats_owed_r + (req_accept ? OWED_W'(o_wr_req.len) + 1'b1 : '0)
          - OWED_W'(beat_accept);
    end
  end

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

  assign o_beat_free = BEAT_COUNT_W'(BEAT_DEPTH) - beat_count;
  assign o_closed = closed_r;
  assign o_completed = completed_r;
  assign o_cpl_valid = i_wr_cpl_valid;
  assign o_cpl_ctx = i_wr_cpl.ctx;
  assign o_cpl_error = i_wr_cpl.status != CPL_OK;
  assign o_idle = pending == '0 && !beat_out_valid;
  assign o_ctx_busy = pending;

  logic unused;
  assign unused = ^{i_wr_cpl.tag, req_count};

`ifndef SYNTHESIS
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> beat_in_ready);

  a_request_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push |-> req_in_ready);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_save_valid && i_word_valid));

  a_completion_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_cpl_valid |-> pending[i_wr_cpl.ctx]);
`endif

endmodule
