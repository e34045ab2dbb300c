// Tile cache fill receiver. Completion beats are registered, given their tile
// row from a beat counter per context, and queued for the banks. The data stage
// writes the queue head when its bank row is not being read. It is made to wait
// once the queue reaches FORCE_LEVEL, because completions cannot be held back,
// or once the head has waited WAIT_LIMIT cycles, which bounds the delay of a fill.
module asw_tc_fill
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_tc_pkg::*;
#(
    parameter int QUEUE_DEPTH = 4,
    parameter int FORCE_LEVEL = 3,
    parameter int WAIT_LIMIT  = 4
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_rd_cpl_valid,
    input  rd_cpl_t    i_rd_cpl,
    output logic       o_beat_valid,
    output bank_t      o_beat_bank,
    output row_sel_t   o_beat_row,
    output bank_addr_t o_beat_address,
    output texel_row_t o_beat_data,
    output logic       o_beat_force,
    input  logic       i_beat_write,
    output logic       o_fill_done_valid,
    output line_t      o_fill_done_line,
    output logic       o_fill_done_failed
);

  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int BEAT_W = $clog2(FILL_BEATS);
  localparam int WAIT_W = $clog2(WAIT_LIMIT + 1);

  typedef logic [BEAT_W-1:0] beat_index_t;

  logic                              cpl_valid_r;
  rd_cpl_t                           cpl_r;
  beat_index_t   [      NUM_CTX-1:0] beat_count_r;
  logic          [      NUM_CTX-1:0] failed_r;
  beat_index_t                       beat;
  logic                              failed;
  line_t                             line;
  logic          [       WAIT_W-1:0] head_wait_r;
  tc_fill_beat_t                     queue_in;
  tc_fill_beat_t                     queue_out;
  logic                              queue_ready;
  logic          [QUEUE_COUNT_W-1:0] queue_count;

  // Completion register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
    end else begin
      cpl_valid_r <= i_rd_cpl_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_cpl_valid) begin
      cpl_r <= i_rd_cpl;
    end
  end

  // Beat position inside the burst. A completion of one context carries the beats
  // of one burst in order, and an error or discard may come as a single last beat.
  assign beat   = beat_count_r[cpl_r.ctx];
  assign failed = failed_r[cpl_r.ctx] || cpl_r.status != CPL_OK;
  assign line   = line_t'(cpl_r.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
      failed_r     <= '0;
    end else if (cpl_valid_r) begin
      if (cpl_r.last) begin
        beat_count_r[cpl_r.ctx] <= '0;
        failed_r[cpl_r.ctx]     <= 1'b0;
      end else begin
        beat_count_r[cpl_r.ctx] <= beat + 1'b1;
        failed_r[cpl_r.ctx]     <= failed;
      end
    end
  end

  // Beat row r of the tile goes to half r/4, row r mod 4
  always_comb begin
    queue_in.line    = line;
    queue_in.bank    = bank_of(line.way_class, beat[BEAT_W-1]);
    queue_in.row     = beat[ROW_SEL_W-1:0];
    queue_in.address = {beat[BEAT_W-1], line.way};
    queue_in.data    = cpl_r.data;
    queue_in.last    = cpl_r.last;
    queue_in.failed  = failed;
  end

  asw_fifo #(
      .WIDTH($bits(tc_fill_beat_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (cpl_valid_r),
      .o_in_ready (queue_ready),
      .i_in_data  (queue_in),
      .o_out_valid(o_beat_valid),
      .i_out_ready(i_beat_write),
      .o_out_data (queue_out),
      .o_count    (queue_count)
  );

  // Head age
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= '0;
    end else if (!o_beat_valid || i_beat_write) begin
      head_wait_r <= '0;
    end else if (32'(head_wait_r) < WAIT_LIMIT) begin
      head_wait_r <= head_wait_r + 1'b1;
    end
  end

  assign o_beat_force       = 32'(queue_count) >= FORCE_LEVEL || 32'(head_wait_r) >= WAIT_LIMIT;

  assign o_beat_bank        = queue_out.bank;
  assign o_beat_row         = queue_out.row;
  assign o_beat_address     = queue_out.address;
  assign o_beat_data        = queue_out.data;

  assign o_fill_done_valid  = o_beat_valid && i_beat_write && queue_out.last;
  assign o_fill_done_line   = queue_out.line;
  assign o_fill_done_failed = queue_out.failed;

`ifndef SYNTHESIS
  // Checks
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_valid_r |-> queue_ready);

  a_forced_head_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_force |-> i_beat_write);

  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_valid_r && !cpl_r.last |-> 32'(beat) < FILL_BEATS - 1);
`endif

endmodule
