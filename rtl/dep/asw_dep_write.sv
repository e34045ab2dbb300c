// Write side of the depth unit. Codes are packed sixteen to a 256-bit word
// into the row code buffer, which holds two row slots. Once a row is started,
// its words are written in 256-byte bursts as soon as each burst is in the
// buffer, with strobes only on the row's blocks, and the write tag names the
// row's slot.
module asw_dep_write
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_dep_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only the row geometry is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dep_job_t               i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_CTX-1:0] i_stop,
    input logic                   i_abort,

    // A row slot handed to a new row, and the row that is written
    input logic     i_slot_claim,
    input logic     i_claim_slot,
    input logic     i_row_start,
    input dep_row_t i_row,

    input logic        i_code_valid,
    input depth_code_t i_code,
    input block_tag_t  i_code_tag,

    // Write port, stream WS_DEPTH
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output mem_req_t o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_cpl_valid,
    // Responses are told apart by the slot bit of the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_cpl_t  i_wr_cpl,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       o_row_written,
    output logic       o_flushed,
    output logic [1:0] o_slot_free,
    output logic [1:0] o_slot_idle,
    output logic [1:0] o_slot_error
);

  localparam int OUTSTANDING_W = 5;
  localparam int BEAT_FIFO_DEPTH = 4;
  localparam int BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int WORD_COUNT_W = WORD_INDEX_W + 1;
  localparam int SLOT_ADDR_W = WORD_INDEX_W + 1;

  typedef logic [WORD_COUNT_W-1:0] word_count_t;
  typedef logic [CODES_PER_WORD-1:0][DEPTH_CODE_W-1:0] code_word_t;

  typedef enum logic [1:0] {
    WRITE_IDLE    = 2'd0,
    WRITE_REQUEST = 2'd1,
    WRITE_DATA    = 2'd2
  } write_state_e;

  // Collector
  code_word_t        word_r;
  code_word_t        word_next;
  logic        [3:0] code_index_r;
  word_index_t       word_index_r;
  word_count_t [1:0] words_r;
  logic        [1:0] row_done_r;
  logic              word_write;

  always_comb begin
    word_next = word_r;
    word_next[code_index_r] = i_code;
  end

  assign word_write = i_code_valid && !i_abort &&
      (code_index_r == 4'(CODES_PER_WORD - 1) || i_code_tag.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      word_r       <= '0;
      code_index_r <= '0;
      word_index_r <= '0;
      words_r      <= '0;
      row_done_r   <= '0;
    end else begin
      if (i_slot_claim) begin
        words_r[i_claim_slot]    <= '0;
        row_done_r[i_claim_slot] <= 1'b0;
      end
      if (i_code_valid) begin
        word_r <= word_write ? '0 : word_next;
        code_index_r <= word_write ? '0 : code_index_r + 1'b1;
        if (word_write) begin
          word_index_r <= i_code_tag.last ? '0 : word_index_r + 1'b1;
          words_r[i_code_tag.slot] <= words_r[i_code_tag.slot] + 1'b1;
          if (i_code_tag.last) row_done_r[i_code_tag.slot] <= 1'b1;
        end
      end
    end
  end

  // Row code buffer
  logic                    ram_read;
  logic  [SLOT_ADDR_W-1:0] ram_read_address;
  beat_t                   ram_read_data;

  asw_ram_1r1w #(
      .WORDS(CODE_RAM_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_codes (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (ram_read),
      .i_read_address (ram_read_address),
      .o_read_data    (ram_read_data),
      .i_write_enable (word_write),
      .i_write_address({i_code_tag.slot, word_index_r}),
      .i_write_data   (word_next)
  );

  // Burst writer for the started row
  write_state_e                                       state_r;
  logic                                               row_active_r;
  logic                                               row_sent_r;
  // The row's number and source are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  dep_row_t                                           row_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ROW_BURSTS_W-1:0]                    burst_r;
  word_index_t                                        burst_first;
  word_index_t                                        burst_words;
  word_index_t                                        words_left;
  word_index_t                                        read_word_r;
  word_index_t                                        reads_left_r;
  word_index_t                                        beats_left_r;
  logic                                               read_pending_r;
  word_index_t                                        read_index_r;
  logic                                               burst_ready;
  logic                                               req_shown_r;
  logic                                               req_accept;
  logic                                               beat_accept;
  logic         [             1:0][OUTSTANDING_W-1:0] outstanding_r;
  logic         [             1:0]                    error_r;
  logic                                               write_failed;
  mem_req_t                                           req_r;

  assign burst_first = word_index_t'(burst_r) << 3;
  assign words_left = i_job.words - burst_first;
  assign burst_words = (words_left > word_index_t'(MAX_BEATS)) ? word_index_t'(MAX_BEATS) :
      words_left;
  assign burst_ready = row_active_r && !row_sent_r &&
      words_r[row_r.slot] >= word_count_t'(burst_first) + word_count_t'(burst_words);
  assign req_accept = o_wr_req_valid && i_wr_req_ready;
  assign beat_accept = o_wr_beat_valid && i_wr_beat_ready;
  // A discard of a running context comes from a give-up, whose row is redone
  assign write_failed = i_wr_cpl.status == CPL_ERROR ||
      (i_wr_cpl.status == CPL_DISCARD && i_stop[i_wr_cpl.ctx]);

  // Strobes of one word: two bytes for each block of the row
  function automatic strobe_t word_strobe(word_index_t word, blocks_t blocks);
    strobe_t strobe;
    for (int code = 0; code < CODES_PER_WORD; code++) begin
      logic valid;
      valid = (BLOCKS_W + 1)'({word, 4'(code)}) < (BLOCKS_W + 1)'(blocks);
      strobe[2*code+:2] = {valid, valid};
    end
    return strobe;
  endfunction

  // Words of the burst are read ahead into the beat FIFO, so that the beats follow the request
  // without gaps
  logic                        fifo_in_ready;
  logic                        fifo_valid;
  wr_beat_t                    fifo_beat;
  wr_beat_t                    fifo_in;
  logic     [BEAT_COUNT_W-1:0] fifo_count;

  assign ram_read = (state_r == WRITE_REQUEST || state_r == WRITE_DATA) && reads_left_r != '0 &&
      32'(fifo_count) + 32'(read_pending_r) < BEAT_FIFO_DEPTH;
  assign ram_read_address = {row_r.slot, read_word_r};
  assign fifo_in.data = ram_read_data;
  assign fifo_in.strobe = word_strobe(read_index_r, i_job.blocks);
  assign fifo_in.last = read_index_r == burst_first + burst_words - 1'b1;

  asw_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beats (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (read_pending_r),
      .o_in_ready (fifo_in_ready),
      .i_in_data  (fifo_in),
      .o_out_valid(fifo_valid),
      .i_out_ready(state_r == WRITE_DATA && i_wr_beat_ready),
      .o_out_data (fifo_beat),
      .o_count    (fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= WRITE_IDLE;
      row_active_r   <= 1'b0;
      row_sent_r     <= 1'b0;
      row_r          <= '0;
      burst_r        <= '0;
      read_word_r    <= '0;
      reads_left_r   <= '0;
      beats_left_r   <= '0;
      read_pending_r <= 1'b0;
      read_index_r   <= '0;
      req_shown_r    <= 1'b0;
      req_r          <= '0;
      outstanding_r  <= '0;
      error_r        <= '0;
    end else begin
      read_pending_r <= ram_read;
      req_shown_r    <= o_wr_req_valid && !req_accept;
      if (ram_read) begin
        read_index_r <= read_word_r;
        read_word_r  <= read_word_r + 1'b1;
        reads_left_r <= reads_left_r - 1'b1;
      end

      if (i_row_start) begin
        row_active_r <= 1'b1;
        row_sent_r   <= 1'b0;
        row_r        <= i_row;
        burst_r      <= '0;
      end else if (i_abort && state_r == WRITE_IDLE) begin
        row_active_r <= 1'b0;
      end

      case (state_r)
        // No new burst for a stopped context or after an abort
        WRITE_IDLE: begin
          if (burst_ready && !i_row_start && !i_abort && !i_stop[row_r.ctx]) begin
            state_r      <= WRITE_REQUEST;
            req_r.ctx    <= row_r.ctx;
            req_r.addr   <= row_r.dst_addr + (ADDR_W'(burst_r) << 8);
            req_r.len    <= LEN_W'(burst_words - 1'b1);
            req_r.tag    <= tag_t'(row_r.slot);
            read_word_r  <= burst_first;
            reads_left_r <= burst_words;
            beats_left_r <= burst_words;
          end
        end

        // A presented request is kept until taken, even after an abort or a stop. A request
        // chosen in the cycle before the stop rose is still presented, and the AXI engine
        // completes it without issuing it.
        WRITE_REQUEST: begin
          if (req_accept) state_r <= WRITE_DATA;
        end

        default: begin
          if (beat_accept) begin
            beats_left_r <= beats_left_r - 1'b1;
            if (beats_left_r == word_index_t'(1)) begin
              state_r <= WRITE_IDLE;
              burst_r <= burst_r + 1'b1;
              if (burst_first + burst_words == i_job.words) row_sent_r <= 1'b1;
            end
          end
        end
      endcase

      for (int slot = 0; slot < 2; slot++) begin
        outstanding_r[slot] <= outstanding_r[slot] +
            OUTSTANDING_W'(req_accept && row_r.slot == 1'(slot)) -
            OUTSTANDING_W'(i_wr_cpl_valid && i_wr_cpl.tag[0] == 1'(slot));
        if (i_slot_claim && i_claim_slot == 1'(slot)) begin
          error_r[slot] <= 1'b0;
        end else if (i_wr_cpl_valid && i_wr_cpl.tag[0] == 1'(slot) && write_failed) begin
          error_r[slot] <= 1'b1;
        end
      end
    end
  end

  assign o_wr_req_valid = state_r == WRITE_REQUEST && i_rst_n;
  assign o_wr_req = req_r;
  assign o_wr_beat_valid = state_r == WRITE_DATA && fifo_valid && i_rst_n;
  assign o_wr_beat = fifo_beat;

  assign o_row_written = row_sent_r && row_done_r[row_r.slot] && state_r == WRITE_IDLE;
  assign o_flushed = state_r == WRITE_IDLE;
  assign o_slot_error = error_r;

  // A slot is free for a new row once its own row has left the buffer
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      o_slot_idle[slot] = outstanding_r[slot] == '0;
      o_slot_free[slot] = !(row_active_r && !row_sent_r && row_r.slot == 1'(slot));
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_fifo_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> fifo_in_ready);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_no_completion_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_cpl_valid |-> outstanding_r[i_wr_cpl.tag[0]] != '0);

  // Stops of the cycle before, for the check below
  logic [NUM_CTX-1:0] stop_before_r;

  always_ff @(posedge i_clk) stop_before_r <= i_stop;

  a_no_write_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !req_shown_r |-> !stop_before_r[o_wr_req.ctx]);

  a_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> o_wr_req.addr[7:0] == '0);

  a_last_beat_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_beat_valid |-> o_wr_beat.last == (beats_left_r == word_index_t'(1)));

  a_beats_without_gaps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == WRITE_DATA && $past(
      state_r == WRITE_DATA
  ) && beats_left_r != '0 |-> fifo_valid);

  a_codes_in_claimed_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_code_valid && !i_abort |-> !row_done_r[i_code_tag.slot]);
`endif

endmodule
