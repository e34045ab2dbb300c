// One tile cache bank: a register for its read and write requests, then a RAM
// per texel row of its half-tiles. The bank also picks, for every texel lane,
// the word that the lane takes from it, and registers the picks beside its RAMs.
module asw_tc_bank
  import asw_pkg::*;
  import asw_tc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic        [HALF_ROWS-1:0] i_read_rows,
    input  bank_addr_t                  i_read_address,
    input  logic                        i_write_load,
    input  logic                        i_write_valid,
    input  row_sel_t                    i_write_row,
    input  bank_addr_t                  i_write_address,
    input  texel_row_t                  i_write_data,
    input  logic                        i_pick_load,
    input  lane_picks_t                 i_pick,
    input  logic                        i_read_valid,
    output tc_texels_t                  o_texels
);

  logic        [HALF_ROWS-1:0] read_rows_r;
  bank_addr_t                  read_address_r;
  logic                        write_valid_r;
  row_sel_t                    write_row_r;
  bank_addr_t                  write_address_r;
  texel_row_t                  write_data_r;
  logic        [HALF_ROWS-1:0] write_row;
  texel_row_t  [HALF_ROWS-1:0] rows;
  lane_picks_t                 pick_r;
  tc_texels_t                  texels_r;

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
        .o_read_data (rows[r])
    );
  end

  // Picks. The lane selects are registered here while the RAMs are read, and
  // the picked words before they cross to the gather, so that neither the
  // selects nor the RAM outputs travel across the cache in the RAM cycle.
  always_ff @(posedge i_clk) begin
    if (i_pick_load) begin
      pick_r <= i_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_valid) begin
      for (int i = 0; i < NUM_TEXELS; i++) begin
        texels_r[i] <= pick_r[i].hit ? rows[pick_r[i].row][{pick_r[i].column, 5'b0}+:32] : '0;
      end
    end
  end

  assign o_texels = texels_r;

`ifndef SYNTHESIS
  // Checks
  a_write_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_valid |-> i_write_load);

  a_no_read_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_rows_r & write_row) == '0);
`endif

endmodule
