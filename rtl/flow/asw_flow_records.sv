// Completion records of the flow unit's released rows. Each record marks how
// many bursts its context had closed at the release, and the row completes
// once that context's completion count reaches the mark.
module asw_flow_records
  import asw_pkg::*;
  import asw_seg_pkg::*;
#(
    parameter  int RECORD_DEPTH  = 8,
    localparam int BURST_COUNT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Released rows
    input  logic       i_push,
    input  ctx_t       i_ctx,
    input  seg_index_t i_index,
    output logic       o_room,

    // Write progress
    input logic [NUM_CTX-1:0]                    i_stop,
    input logic [NUM_CTX-1:0][BURST_COUNT_W-1:0] i_closed,
    input logic [NUM_CTX-1:0][BURST_COUNT_W-1:0] i_completed,
    input logic                                  i_write_cpl_valid,
    input ctx_t                                  i_write_cpl_ctx,
    input logic                                  i_write_cpl_error,

    output logic          o_complete_valid,
    output seg_complete_t o_complete
);

  typedef logic [BURST_COUNT_W-1:0] burst_count_t;

  typedef struct packed {
    ctx_t         ctx;
    seg_index_t   index;
    burst_count_t mark;
  } record_t;

  logic complete_valid_r;

  // The records stay packed from entry 0 in release order, and we retire the
  // oldest one whose writes are all acknowledged. Marks only grow within a
  // context, so each context's records retire in order, while a context whose
  // writes are held back by the AXI engine does not delay the others.
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam int RECORD_INDEX_W = $clog2(RECORD_DEPTH);

  logic                              record_push;
  record_t                           record_in;
  record_t      [  RECORD_DEPTH-1:0] record_r;
  logic         [  RECORD_DEPTH-1:0] record_valid_r;
  logic         [  RECORD_DEPTH-1:0] record_ready;
  burst_count_t [  RECORD_DEPTH-1:0] record_left;
  record_t                           record_head;
  logic                              record_pop;
  logic         [RECORD_INDEX_W-1:0] pop_index;
  logic         [RECORD_COUNT_W-1:0] record_count;
  logic         [       NUM_CTX-1:0] write_error_r;

  assign record_push = i_push;
  assign record_in   = '{ctx: i_ctx, index: i_index, mark: i_closed[i_ctx]};

  always_comb begin
    pop_index = '0;
    record_count = '0;
    for (int r = RECORD_DEPTH - 1; r >= 0; r--) begin
      record_left[r] = record_r[r].mark - i_completed[record_r[r].ctx];
      record_ready[r] = record_valid_r[r]
          && (record_left[r] == '0 || record_left[r][BURST_COUNT_W-1]);
      if (record_ready[r]) pop_index = RECORD_INDEX_W'(r);
    end
    for (int r = 0; r < RECORD_DEPTH; r++) begin
      record_count = record_count + RECORD_COUNT_W'(record_valid_r[r]);
    end
  end

  assign record_pop  = record_ready != '0;
  assign record_head = record_r[pop_index];

  // Entry r takes the pushed record, or its successor's when an older entry pops
  logic [RECORD_DEPTH-1:0] record_fill;
  logic [RECORD_DEPTH-1:0] record_shift;

  always_comb begin
    logic [RECORD_COUNT_W-1:0] push_slot;
    push_slot = record_count - RECORD_COUNT_W'(record_pop);
    for (int r = 0; r < RECORD_DEPTH; r++) begin
      record_fill[r]  = record_push && RECORD_COUNT_W'(r) == push_slot;
      record_shift[r] = record_pop && RECORD_INDEX_W'(r) >= pop_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r <= '0;
    end else begin
      for (int r = 0; r < RECORD_DEPTH; r++) begin
        if (record_fill[r]) begin
          record_valid_r[r] <= 1'b1;
        end else if (record_shift[r]) begin
          record_valid_r[r] <= (r < RECORD_DEPTH - 1) ? record_valid_r[(r+1)%RECORD_DEPTH] : 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RECORD_DEPTH; r++) begin
      if (record_fill[r]) begin
        record_r[r] <= record_in;
      end else if (record_shift[r] && r < RECORD_DEPTH - 1) begin
        record_r[r] <= record_r[(r+1)%RECORD_DEPTH];
      end
    end
  end

  // Write errors gather per context until that context's next record
  // completes. A completion in the cycle of the pop belongs to the next one.
  // A context reset clears them, because a save write discarded by the stop
  // has no record of its own and must not fail the next job's first row.
  logic [NUM_CTX-1:0] stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_error_r <= '0;
      complete_valid_r <= 1'b0;
      stop_r <= '0;
    end else begin
      stop_r <= i_stop;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (stop_r[c] && !i_stop[c]) begin
          write_error_r[c] <= 1'b0;
        end else if (record_pop && record_head.ctx == ctx_t'(c)) begin
          write_error_r[c] <= i_write_cpl_valid && i_write_cpl_error
              && i_write_cpl_ctx == ctx_t'(c);
        end else if (i_write_cpl_valid && i_write_cpl_error && i_write_cpl_ctx == ctx_t'(c)) begin
          write_error_r[c] <= 1'b1;
        end
      end
      complete_valid_r <= record_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_pop) begin
      o_complete.ctx    <= record_head.ctx;
      o_complete.index  <= record_head.index;
      o_complete.status <= write_error_r[record_head.ctx] ? SEG_ERROR : SEG_DONE;
    end
  end

  assign o_room = 32'(record_count) < RECORD_DEPTH - 1;
  assign o_complete_valid = complete_valid_r && i_rst_n;

  logic unused;
  assign unused = ^record_head.mark;

`ifndef SYNTHESIS
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_push |-> 32'(record_count) < RECORD_DEPTH || record_pop);

  a_records_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (record_valid_r & (record_valid_r + 1'b1)) == '0);
`endif

endmodule
