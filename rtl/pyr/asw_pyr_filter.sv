// Binomial filter and 2:1 decimation of the pyramid builder. The vertical
// taps run down each 8-column strip column and give one row of sums for every
// second input row. The horizontal taps need one column beyond the tile, so
// we hold each column's sums and filter tile X when the sums of column X+1
// arrive. Results are gathered into 8x8 luma tiles with a byte strobe.
module asw_pyr_filter
  import asw_pkg::*;
  import asw_pyr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only the width, height and output fields of the strip are used
    /* verilator lint_off UNUSEDSIGNAL */
    input strip_t i_strip,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   i_strip_start,
    input logic   i_abort,

    input logic                   i_feed_valid,
    input luma_row_t              i_feed_row,
    input logic      [FEED_W-1:0] i_feed_index,
    input column_t                i_feed_column,

    output logic      o_tile_valid,
    output out_tile_t o_tile,
    output logic      o_busy
);

  localparam int WINDOW = LANES_IN + 3;
  localparam int SUM_W = VSUM_W + 4;
  localparam int OUT_LANES = LANES_IN / 2;

  typedef logic [VSUM_W-1:0] vsum_t;
  typedef logic [SUM_W-1:0] sum_t;

  logic flush;

  assign flush = i_strip_start || i_abort;

  // Vertical taps
  luma_row_t [3:0] history_r;
  logic            vrow_valid_r;
  vsum_row_t       vrow_r;
  logic      [2:0] vrow_index_r;
  column_t         vrow_column_r;
  logic            vrow_due;

  assign vrow_due = i_feed_valid && !i_feed_index[0] && i_feed_index >= FEED_W'(4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r     <= '0;
      vrow_valid_r  <= 1'b0;
      vrow_r        <= '0;
      vrow_index_r  <= '0;
      vrow_column_r <= '0;
    end else begin
      vrow_valid_r <= vrow_due && !flush;
      if (i_feed_valid) begin
        history_r <= {i_feed_row, history_r[3:1]};
      end
      if (vrow_due) begin
        for (int lane = 0; lane < LANES_IN; lane++) begin
          vrow_r[lane] <= vsum_t'(history_r[0][lane]) + (vsum_t'(history_r[1][lane]) << 2) +
              (vsum_t'(history_r[2][lane]) << 2) + (vsum_t'(history_r[2][lane]) << 1) +
              (vsum_t'(history_r[3][lane]) << 2) + vsum_t'(i_feed_row[lane]);
        end
        vrow_index_r  <= 3'((i_feed_index >> 1) - FEED_W'(2));
        vrow_column_r <= i_feed_column;
      end
    end
  end

  // Sums of the column before, and the two columns left of it
  vsum_row_t [STRIP_ROWS-1:0]      current_r;
  vsum_t     [STRIP_ROWS-1:0][1:0] left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= '0;
      left_r    <= '0;
    end else if (vrow_valid_r) begin
      current_r[vrow_index_r] <= vrow_r;
      left_r[vrow_index_r]    <= {current_r[vrow_index_r][7], current_r[vrow_index_r][6]};
    end
  end

  // Horizontal window with the frame edges replicated
  vsum_t   [WINDOW-1:0] raw;
  vsum_t   [WINDOW-1:0] window;
  column_t              tile_column;
  logic    [ COORD_W:0] last_position;
  vsum_t                edge_value;

  assign tile_column = vrow_column_r - 1'b1;
  assign raw = {vrow_r[0], current_r[vrow_index_r], left_r[vrow_index_r]};
  assign last_position = (COORD_W + 1)'(i_strip.in_width) + 1'b1 - ((COORD_W + 1)'(tile_column) << 3);

  always_comb begin
    edge_value = raw[WINDOW-1];
    for (int p = 0; p < WINDOW; p++) begin
      if (last_position == (COORD_W + 1)'(p)) edge_value = raw[p];
    end
    for (int p = 0; p < WINDOW; p++) begin
      window[p] = raw[p];
      if (tile_column == '0 && p < 2) window[p] = raw[2];
      if (last_position < (COORD_W + 1)'(p)) window[p] = edge_value;
    end
  end

  logic                 window_valid_r;
  vsum_t   [WINDOW-1:0] window_r;
  logic    [       2:0] window_index_r;
  column_t              window_column_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r  <= 1'b0;
      window_r        <= '0;
      window_index_r  <= '0;
      window_column_r <= '0;
    end else begin
      window_valid_r <= vrow_valid_r && vrow_column_r != '0 && !flush;
      if (vrow_valid_r) begin
        window_r        <= window;
        window_index_r  <= vrow_index_r;
        window_column_r <= tile_column;
      end
    end
  end

  // Horizontal taps, rounded to 8 bits
  logic                                out_valid_r;
  logic    [OUT_LANES-1:0][LUMA_W-1:0] out_r;
  logic    [          2:0]             out_index_r;
  column_t                             out_column_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_r        <= '0;
      out_index_r  <= '0;
      out_column_r <= '0;
    end else begin
      out_valid_r <= window_valid_r && !flush;
      if (window_valid_r) begin
        for (int k = 0; k < OUT_LANES; k++) begin
          sum_t sum;
          sum = sum_t'(window_r[2*k]) + sum_t'(window_r[2*k+4]) +
              ((sum_t'(window_r[2*k+1]) + sum_t'(window_r[2*k+3])) << 2) +
              (sum_t'(window_r[2*k+2]) << 2) + (sum_t'(window_r[2*k+2]) << 1);
          out_r[k] <= LUMA_W'(((SUM_W + 1)'(sum) + (SUM_W + 1)'(128)) >> 8);
        end
        out_index_r  <= window_index_r;
        out_column_r <= window_column_r;
      end
    end
  end

  // Tile assembly
  logic    [511:0] tile_data_r;
  logic    [ 63:0] tile_strobe_r;
  logic    [511:0] tile_data;
  logic    [ 63:0] tile_strobe;
  logic            half;
  logic            tile_ends;
  column_t         out_tile_column;

  assign half = out_column_r[0];
  assign out_tile_column = out_column_r >> 1;
  assign tile_ends = out_valid_r && out_index_r == 3'd7 &&
      (half || out_column_r == i_strip.in_columns - 1'b1);

  always_comb begin
    tile_data   = tile_data_r;
    tile_strobe = tile_strobe_r;
    for (int k = 0; k < OUT_LANES; k++) begin
      logic [5:0] byte_index;
      byte_index = {out_index_r, half, 2'(k)};
      tile_data[8*byte_index+:8] = out_r[k];
      tile_strobe[byte_index] = {1'b0, out_index_r} < i_strip.out_rows &&
          ((COORD_W + 1)'(out_column_r) << 2) + (COORD_W + 1)'(k) <
          (COORD_W + 1)'(i_strip.out_width);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_data_r   <= '0;
      tile_strobe_r <= '0;
      o_tile_valid  <= 1'b0;
      o_tile        <= '0;
    end else begin
      o_tile_valid <= tile_ends && !flush;
      if (flush) begin
        tile_strobe_r <= '0;
      end else if (tile_ends) begin
        o_tile.addr   <= i_strip.out_row_addr + (ADDR_W'(out_tile_column) << 6);
        o_tile.data   <= tile_data;
        o_tile.strobe <= tile_strobe;
        tile_strobe_r <= '0;
      end else if (out_valid_r) begin
        tile_data_r   <= tile_data;
        tile_strobe_r <= tile_strobe;
      end
    end
  end

  assign o_busy = vrow_valid_r || window_valid_r || out_valid_r || o_tile_valid;

`ifndef SYNTHESIS
  // Checks
  a_window_follows_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_valid_r |-> $past(vrow_valid_r));

  a_taps_follow_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> $past(window_valid_r));

  a_window_inside_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_valid_r |-> window_column_r < i_strip.in_columns);

  a_tile_strobe_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tile_valid |-> o_tile.strobe != '0);
`endif

endmodule
