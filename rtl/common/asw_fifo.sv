// Show-ahead FIFO in flops
module asw_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 2,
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

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic   [WIDTH-1:0] storage_r   [DEPTH];
  ptr_t               read_ptr_r;
  ptr_t               write_ptr_r;
  count_t             count_r;
  count_t             count_nxt;
  logic               in_ready_r;
  logic               out_valid_r;
  logic               push;
  logic               pop;
  logic   [WIDTH-1:0] read_data;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign push = i_in_valid && in_ready_r;
  assign pop  = out_valid_r && i_out_ready;

  always_comb begin
    count_nxt = count_r;
    if (i_flush) begin
      count_nxt = '0;
    end else if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // Pointers and flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r  <= '0;
      write_ptr_r <= '0;
      count_r     <= '0;
      in_ready_r  <= 1'b1;
      out_valid_r <= 1'b0;
    end else begin
      count_r     <= count_nxt;
      in_ready_r  <= 32'(count_nxt) < DEPTH;
      out_valid_r <= count_nxt != '0;
      if (i_flush) begin
        read_ptr_r  <= '0;
        write_ptr_r <= '0;
      end else begin
        if (push) write_ptr_r <= next_ptr(write_ptr_r);
        if (pop) read_ptr_r <= next_ptr(read_ptr_r);
      end
    end
  end

  // Storage
  // The pointers are PTR_W bits wide, so at a depth that is not a power of two
  // they can encode entries past the array. Every entry is selected by an
  // explicit compare, so such a code writes nothing and reads zero.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (push && write_ptr_r == ptr_t'(entry)) begin
        storage_r[entry] <= i_in_data;
      end
    end
  end

  always_comb begin
    read_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (read_ptr_r == ptr_t'(entry)) begin
        read_data = storage_r[entry];
      end
    end
  end

  // Outputs are gated so that they are low from the first cycle of reset
  assign o_in_ready  = in_ready_r && i_rst_n;
  assign o_out_valid = out_valid_r && i_rst_n;
  assign o_out_data  = read_data;
  assign o_count     = count_r;

`ifndef SYNTHESIS
  // Checks
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_pointers_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(read_ptr_r) < DEPTH && 32'(write_ptr_r) < DEPTH);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> 32'(count_r) < DEPTH);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_flags_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r == (count_r != '0) && in_ready_r == (32'(count_r) < DEPTH));

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready && !i_flush |=> o_out_valid && $stable(
      o_out_data
  ));
`endif

endmodule
