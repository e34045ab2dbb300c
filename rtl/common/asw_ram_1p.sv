// One-port RAM wrapper. Arrays over 4,096 bits map to ASAP7 fakeram7 macros
// when ASW_ASAP7_MACROS is defined, tiled side by side for width and stacked
// for depth. The macro is picked at elaboration for the least area including
// its placement halo. Otherwise the array is behavioural.
module asw_ram_1p #(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    // Reset only qualifies the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_address,
    input  logic [ WIDTH-1:0] i_write_data,
    output logic [ WIDTH-1:0] o_read_data
);

  localparam int FLOP_LIMIT_BITS = 4096;

`ifdef ASW_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && WORDS * WIDTH > FLOP_LIMIT_BITS;

  // Candidate macros with words, bits, width and height in nm
  localparam int NUM_MACROS = 5;
  localparam longint HALO_NM = 2000;
  localparam int MACRO_RAM_256X256 = 0;
  localparam int MACRO_RAM_64X256 = 1;
  localparam int MACRO_RAM_128X64 = 2;
  localparam int MACRO_RAM_256X32 = 3;
  localparam int MACRO_RAM_2048X39 = 4;
  localparam longint MACRO_WORDS_TABLE[NUM_MACROS] = '{256, 64, 128, 256, 2048};
  localparam longint MACRO_BITS_TABLE[NUM_MACROS] = '{256, 256, 64, 32, 39};
  localparam longint MACRO_X_TABLE[NUM_MACROS] = '{33250, 33250, 16720, 8360, 20330};
  localparam longint MACRO_Y_TABLE[NUM_MACROS] = '{84000, 46800, 21600, 42000, 166600};

  function automatic int pick_macro();
    longint best_cost = 0;
    int     best = 0;
    for (int m = 0; m < NUM_MACROS; m++) begin
      longint count;
      longint cost;
      count = (longint'(WORDS) + MACRO_WORDS_TABLE[m] - 1) / MACRO_WORDS_TABLE[m];
      count = count * ((longint'(WIDTH) + MACRO_BITS_TABLE[m] - 1) / MACRO_BITS_TABLE[m]);
      cost  = count * (MACRO_X_TABLE[m] + 2 * HALO_NM) * (MACRO_Y_TABLE[m] + 2 * HALO_NM);
      if (m == 0 || cost < best_cost) begin
        best_cost = cost;
        best = m;
      end
    end
    return best;
  endfunction

  localparam int MACRO = pick_macro();
  localparam int MACRO_WORDS = int'(MACRO_WORDS_TABLE[MACRO]);
  localparam int MACRO_BITS = int'(MACRO_BITS_TABLE[MACRO]);
  localparam int LOCAL_W = $clog2(MACRO_WORDS);
  localparam int COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = 2 ** ROW_W;

  if (USE_MACROS) begin : g_macros
    typedef logic [COLUMNS*MACRO_BITS-1:0] padded_t;

    logic    [LOCAL_W-1:0] local_address;
    logic    [  ROW_W-1:0] row_select;
    logic    [  ROW_W-1:0] read_row_r;
    padded_t               write_padded;
    padded_t               read_rows     [ROW_SLOTS];

    assign local_address = LOCAL_W'(i_address);
    assign write_padded  = padded_t'(i_write_data);

    if (ROWS > 1) begin : g_stacked
      assign row_select = ROW_W'(i_address >> LOCAL_W);
    end else begin : g_single
      assign row_select = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_enable && !i_write) begin
        read_row_r <= row_select;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic enable_here;

      assign enable_here = i_enable && row_select == ROW_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == MACRO_RAM_256X256) begin : g_ram_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (enable_here),
              .we_in  (i_write),
              .addr_in(local_address),
              .wd_in  (write_padded[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out (read_rows[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end else if (MACRO == MACRO_RAM_64X256) begin : g_ram_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (enable_here),
              .we_in  (i_write),
              .addr_in(local_address),
              .wd_in  (write_padded[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out (read_rows[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end else if (MACRO == MACRO_RAM_128X64) begin : g_ram_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (enable_here),
              .we_in  (i_write),
              .addr_in(local_address),
              .wd_in  (write_padded[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out (read_rows[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end else if (MACRO == MACRO_RAM_256X32) begin : g_ram_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (enable_here),
              .we_in  (i_write),
              .addr_in(local_address),
              .wd_in  (write_padded[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out (read_rows[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end else if (MACRO == MACRO_RAM_2048X39) begin : g_ram_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (enable_here),
              .we_in  (i_write),
              .addr_in(local_address),
              .wd_in  (write_padded[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out (read_rows[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end
      end
    end

    // Spare row slots repeat the last row. The row register can point past
    // the last row before the first read or after a read out of range, and the
    // read data must still be defined there. A copy keeps the row mux as it is
    // and adds only select logic, where zeros would gate every bit.
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_spare_row
      assign read_rows[row] = read_rows[ROWS-1];
    end

    assign o_read_data = WIDTH'(read_rows[read_row_r]);

  end else begin : g_array
    logic [WIDTH-1:0] storage_r[WORDS];
    logic [WIDTH-1:0] read_data_r;

    always_ff @(posedge i_clk) begin
      if (i_enable && i_write) begin
        storage_r[i_address] <= i_write_data;
      end
      if (i_enable && !i_write) begin
        read_data_r <= storage_r[i_address];
      end
    end

    assign o_read_data = read_data_r;
  end

`ifndef SYNTHESIS
  // Checks
  a_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable |-> 32'(i_address) < WORDS);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_enable
  ) && (i_enable -> !$isunknown(
      i_write
  )));
`endif

endmodule
