// One tile cache bank: a register for its read and write requests, then a RAM
// per texel row of its half-tiles
module asw_tc_bank
  import asw_tc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic       [HALF_ROWS-1:0] i_read_rows,
    input  bank_addr_t                 i_read_address,
    input  logic                       i_write_load,
    input  logic                       i_write_valid,
    input  row_sel_t                   i_write_row,
    input  bank_addr_t                 i_write_address,
    input  texel_row_t                 i_write_data,
    output texel_row_t [HALF_ROWS-1:0] o_rows
);

  logic       [HALF_ROWS-1:0] read_rows_r;
  bank_addr_t                 read_address_r;
  logic                       write_valid_r;
  row_sel_t                   write_row_r;
  bank_addr_t                 write_address_r;
  texel_row_t                 write_data_r;
  logic       [HALF_ROWS-1:0] write_row;

  // Request register. Every bank keeps its own copy of the fill beat, so the
  // beat queue drives sixteen registers rather than all 64 row RAMs. The copy is
  // loaded whenever the queue head is for this bank, written or not.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_rows_r   <= '0;
      write_valid_r <= 1'b0;
    end else begin
      read_rows_r   <= i_read_rows;
      write_valid_r <= i_write_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_rows != '0) begin
      read_address_r <= i_read_address;
    end
    if (i_write_load) begin
      write_row_r     <= i_write_row;
      write_address_r <= i_write_address;
      write_data_r    <= i_write_data;
    end
  end

  // Row RAMs
  for (genvar r = 0; r < HALF_ROWS; r++) begin : g_row
    assign write_row[r] = write_valid_r && write_row_r == row_sel_t'(r);

    asw_ram_1p #(
        .WORDS(BANK_WORDS),
        .WIDTH(ROW_W)
    ) u_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (read_rows_r[r] || write_row[r]),
        .i_write     (write_row[r]),
        .i_address   (write_row[r] ? write_address_r : read_address_r),
        .i_write_data(write_data_r),
        .o_read_data (o_rows[r])
    );
  end

`ifndef SYNTHESIS
  // Checks
  a_write_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_valid |-> i_write_load);

  a_no_read_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_rows_r & write_row) == '0);
`endif

endmodule
