// Tile cache: 256 lines of 8x8 texels in 16 skewed banks, decoupled hit-under-miss.
// The front end splits a request into tag passes, the tag stage allocates lines
// and issues fills, and a FIFO deep enough for the read latency carries the
// passes to the data stage, which reads the banks in order once the fills land.
module asw_tc
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_tc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_invalidate_valid,
    input  ctx_t                       i_invalidate_ctx,
    input  logic       [  NUM_CTX-1:0] i_stop,
    input  logic                       i_req_valid,
    output logic                       o_req_ready,
    input  tc_req_t                    i_req,
    input  logic       [TC_USER_W-1:0] i_req_user,
    output logic                       o_rsp_valid,
    input  logic                       i_rsp_ready,
    output tc_texels_t                 o_rsp_texels,
    output logic       [TC_USER_W-1:0] o_rsp_user,
    output logic                       o_rd_req_valid,
    input  logic                       i_rd_req_ready,
    output mem_req_t                   o_rd_req,
    input  logic                       i_rd_cpl_valid,
    input  rd_cpl_t                    i_rd_cpl
);

  logic       [             NUM_CTX-1:0]               stop_r;
  logic                                                invalidate_valid_r;
  ctx_t                                                invalidate_ctx_r;

  logic                                                lookup_valid;
  logic                                                lookup_ready;
  tc_lookup_t                                          lookup;

  logic                                                queue_in_valid;
  logic                                                queue_in_ready;
  tc_pass_t                                            queue_in;
  logic                                                queue_out_valid;
  logic                                                queue_out_ready;
  tc_pass_t                                            queue_out;
  logic       [$clog2(FIFO_DEPTH+1)-1:0]               queue_count;

  logic       [         NUM_CLASSES-1:0][NUM_WAYS-1:0] filled;
  logic                                                release_valid;
  logic       [         NUM_CLASSES-1:0]               release_used;
  way_t       [         NUM_CLASSES-1:0]               release_ways;

  logic                                                beat_valid;
  bank_t                                               beat_bank;
  row_sel_t                                            beat_row;
  bank_addr_t                                          beat_address;
  texel_row_t                                          beat_data;
  logic                                                beat_force;
  logic                                                beat_write;
  logic                                                fill_done_valid;
  line_t                                               fill_done_line;
  logic                                                fill_done_failed;

  logic                                                rd_req_valid;
  logic                                                rsp_valid;

  // Registered stop and invalidate. Both act at least a cycle before any
  // request accepted with them can reach the tag stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r             <= '0;
      invalidate_valid_r <= 1'b0;
      invalidate_ctx_r   <= '0;
    end else begin
      stop_r             <= i_stop;
      invalidate_valid_r <= i_invalidate_valid;
      invalidate_ctx_r   <= i_invalidate_ctx;
    end
  end

  asw_tc_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stop        (stop_r),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (o_req_ready),
      .i_req         (i_req),
      .i_req_user    (i_req_user),
      .o_lookup_valid(lookup_valid),
      .i_lookup_ready(lookup_ready),
      .o_lookup      (lookup)
  );

  asw_tc_tags u_tags (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stop            (stop_r),
      .i_invalidate_valid(invalidate_valid_r),
      .i_invalidate_ctx  (invalidate_ctx_r),
      .i_lookup_valid    (lookup_valid),
      .o_lookup_ready    (lookup_ready),
      .i_lookup          (lookup),
      .o_pass_valid      (queue_in_valid),
      .i_pass_ready      (queue_in_ready),
      .o_pass            (queue_in),
      .o_rd_req_valid    (rd_req_valid),
      .i_rd_req_ready    (i_rd_req_ready),
      .o_rd_req          (o_rd_req),
      .i_fill_done_valid (fill_done_valid),
      .i_fill_done_line  (fill_done_line),
      .i_fill_done_failed(fill_done_failed),
      .i_release_valid   (release_valid),
      .i_release_used    (release_used),
      .i_release_ways    (release_ways),
      .o_filled          (filled)
  );

  asw_fifo_ram #(
      .WIDTH($bits(tc_pass_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (queue_in_valid),
      .o_in_ready (queue_in_ready),
      .i_in_data  (queue_in),
      .o_out_valid(queue_out_valid),
      .i_out_ready(queue_out_ready),
      .o_out_data (queue_out),
      .o_count    (queue_count)
  );

  asw_tc_fill u_fill (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_cpl_valid    (i_rd_cpl_valid),
      .i_rd_cpl          (i_rd_cpl),
      .o_beat_valid      (beat_valid),
      .o_beat_bank       (beat_bank),
      .o_beat_row        (beat_row),
      .o_beat_address    (beat_address),
      .o_beat_data       (beat_data),
      .o_beat_force      (beat_force),
      .i_beat_write      (beat_write),
      .o_fill_done_valid (fill_done_valid),
      .o_fill_done_line  (fill_done_line),
      .o_fill_done_failed(fill_done_failed)
  );

  asw_tc_data u_data (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pass_valid   (queue_out_valid),
      .o_pass_ready   (queue_out_ready),
      .i_pass         (queue_out),
      .i_filled       (filled),
      .o_release_valid(release_valid),
      .o_release_used (release_used),
      .o_release_ways (release_ways),
      .i_beat_valid   (beat_valid),
      .i_beat_bank    (beat_bank),
      .i_beat_row     (beat_row),
      .i_beat_address (beat_address),
      .i_beat_data    (beat_data),
      .i_beat_force   (beat_force),
      .o_beat_write   (beat_write),
      .o_rsp_valid    (rsp_valid),
      .i_rsp_ready    (i_rsp_ready),
      .o_rsp_texels   (o_rsp_texels),
      .o_rsp_user     (o_rsp_user)
  );

  // Valid outputs are low from the first cycle of reset
  assign o_rd_req_valid = rd_req_valid && i_rst_n;
  assign o_rsp_valid    = rsp_valid && i_rst_n;

`ifndef SYNTHESIS
  // Checks
  localparam int ORDER_W = 10;
  localparam int ORDER_DEPTH = 1 << ORDER_W;

  typedef logic [FILL_COUNT_W:0] read_count_t;

  logic        [TC_USER_W-1:0] order_user          [ORDER_DEPTH];
  logic        [  ORDER_W-1:0] order_write_r;
  logic        [  ORDER_W-1:0] order_read_r;
  read_count_t                 reads_outstanding_r;
  logic                        rd_req_fire;
  logic                        rd_cpl_end;
  logic                        rsp_waiting;

  assign rd_req_fire = o_rd_req_valid && i_rd_req_ready;
  assign rd_cpl_end  = i_rd_cpl_valid && i_rd_cpl.last;
  assign rsp_waiting = o_rsp_valid && !i_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_write_r       <= '0;
      order_read_r        <= '0;
      reads_outstanding_r <= '0;
    end else begin
      if (i_req_valid && o_req_ready) begin
        order_user[order_write_r] <= i_req_user;
        order_write_r <= order_write_r + 1'b1;
      end
      if (o_rsp_valid && i_rsp_ready) begin
        order_read_r <= order_read_r + 1'b1;
      end
      reads_outstanding_r <= reads_outstanding_r + read_count_t'(rd_req_fire)
          - read_count_t'(rd_cpl_end);
    end
  end

  a_response_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && i_rsp_ready |-> order_write_r != order_read_r
      && o_rsp_user == order_user[order_read_r]);

  a_reads_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reads_outstanding_r) <= MAX_FILLS);

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_in_valid && queue_in_ready |-> 32'(queue_count) < FIFO_DEPTH);

  a_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_waiting |=> o_rsp_valid);

  a_rsp_user_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_waiting |=> $stable(o_rsp_user));

  a_rsp_texels_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_waiting |=> $stable(o_rsp_texels));

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready && !o_rsp_valid && !o_rd_req_valid);
`endif

endmodule
