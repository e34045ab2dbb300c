// Show-ahead FIFO with its storage in asw_ram_1r1w. Because the RAM has one
// cycle of read latency, we keep a three-entry flop queue at the output and
// read ahead into it whenever it has a free slot, counting the read in flight.
// An entry that arrives while the RAM side is empty goes straight to the queue.
module asw_fifo_ram #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 64,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_in_valid,
    output logic               o_in_ready,
    input  logic [  WIDTH-1:0] i_in_data,
    output logic               o_out_valid,
    input  logic               i_out_ready,
    output logic [  WIDTH-1:0] o_out_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  count_t                   count_r;
  count_t                   count_nxt;
  count_t                   ram_count_r;
  count_t                   ram_count_nxt;
  ptr_t                     read_ptr_r;
  ptr_t                     write_ptr_r;
  logic                     in_ready_r;
  logic                     in_flight_r;
  logic                     push;
  logic                     pop;
  logic                     bypass;
  logic                     ram_write;
  logic                     ram_read;
  logic   [      WIDTH-1:0] ram_read_data;
  logic                     queue_in_valid;
  // Read only by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [      WIDTH-1:0] queue_in_data;
  logic   [OUT_COUNT_W-1:0] queue_count;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Push, bypass and read-ahead
  assign push = i_in_valid && in_ready_r;
  assign pop = o_out_valid && i_out_ready;
  assign bypass = push && ram_count_r == '0 && !in_flight_r && 32'(queue_count) < OUT_DEPTH;
  assign ram_write = push && !bypass;
  assign ram_read = ram_count_r != '0 && 32'(queue_count) + 32'(in_flight_r) < OUT_DEPTH;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end

    ram_count_nxt = ram_count_r;
    if (ram_write && !ram_read) begin
      ram_count_nxt = ram_count_r + 1'b1;
    end else if (ram_read && !ram_write) begin
      ram_count_nxt = ram_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      ram_count_r <= '0;
      read_ptr_r  <= '0;
      write_ptr_r <= '0;
      in_ready_r  <= 1'b1;
      in_flight_r <= 1'b0;
    end else if (i_flush) begin
      count_r     <= '0;
      ram_count_r <= '0;
      read_ptr_r  <= '0;
      write_ptr_r <= '0;
      in_ready_r  <= 1'b1;
      in_flight_r <= 1'b0;
    end else begin
      count_r     <= count_nxt;
      ram_count_r <= ram_count_nxt;
      in_ready_r  <= 32'(count_nxt) < DEPTH;
      in_flight_r <= ram_read;
      if (ram_write) write_ptr_r <= next_ptr(write_ptr_r);
      if (ram_read) read_ptr_r <= next_ptr(read_ptr_r);
    end
  end

  asw_ram_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (ram_read),
      .i_read_address (read_ptr_r),
      .o_read_data    (ram_read_data),
      .i_write_enable (ram_write),
      .i_write_address(write_ptr_r),
      .i_write_data   (i_in_data)
  );

  // Output queue
  assign queue_in_valid = in_flight_r || bypass;
  assign queue_in_data  = in_flight_r ? ram_read_data : i_in_data;

  asw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (queue_in_valid),
      .o_in_ready (queue_in_ready),
      .i_in_data  (queue_in_data),
      .o_out_valid(o_out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (o_out_data),
      .o_count    (queue_count)
  );

  assign o_in_ready = in_ready_r && i_rst_n;
  assign o_count    = count_r;

`ifndef SYNTHESIS
  // Checks
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> 32'(count_r) < DEPTH);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_queue_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_in_valid |-> queue_in_ready);

  a_bypass_only_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass |-> !in_flight_r && ram_count_r == '0);

  a_counts_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(ram_count_r) + 32'(in_flight_r) + 32'(queue_count));

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready && !i_flush |=> o_out_valid && $stable(
      o_out_data
  ));
`endif

endmodule
