// One tile cache bank: a RAM per texel row of its half-tiles
module asw_tc_bank
  import asw_tc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic       [HALF_ROWS-1:0] i_read_rows,
    input  bank_addr_t                 i_read_address,
    input  logic                       i_write_valid,
    input  row_sel_t                   i_write_row,
    input  bank_addr_t                 i_write_address,
    input  texel_row_t                 i_write_data,
    output texel_row_t [HALF_ROWS-1:0] o_rows
);

  logic [HALF_ROWS-1:0] write_row;

  for (genvar r = 0; r < HALF_ROWS; r++) begin : g_row
    assign write_row[r] = i_write_valid && i_write_row == row_sel_t'(r);

    asw_ram_1p #(
        .WORDS(BANK_WORDS),
        .WIDTH(ROW_W)
    ) u_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (i_read_rows[r] || write_row[r]),
        .i_write     (write_row[r]),
        .i_address   (write_row[r] ? i_write_address : i_read_address),
        .i_write_data(i_write_data),
        .o_read_data (o_rows[r])
    );
  end

`ifndef SYNTHESIS
  // Checks
  a_no_read_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_read_rows & write_row) == '0);
`endif

endmodule
