// One-read one-write RAM wrapper. Arrays over 4,096 bits map to ASAP7
// fakeregfile macros when ASW_ASAP7_MACROS is defined, tiled side by side for
// width and stacked for depth. The macro is picked at elaboration for the
// least area including its placement halo. Otherwise the array is behavioural.
module asw_ram_1r1w #(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    // Reset only qualifies the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_read_enable,
    input  logic [ADDR_W-1:0] i_read_address,
    output logic [ WIDTH-1:0] o_read_data,
    input  logic              i_write_enable,
    input  logic [ADDR_W-1:0] i_write_address,
    input  logic [ WIDTH-1:0] i_write_data
);

  localparam int FLOP_LIMIT_BITS = 4096;

`ifdef ASW_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && WORDS * WIDTH > FLOP_LIMIT_BITS;

  // Candidate macros with words, bits, width and height in nm
  localparam int NUM_MACROS = 3;
  localparam longint HALO_NM = 2000;
  localparam int MACRO_RF_128X64 = 0;
  localparam int MACRO_RF_64X64 = 1;
  localparam int MACRO_RF_32X46 = 2;
  localparam longint MACRO_WORDS_TABLE[NUM_MACROS] = '{128, 64, 32};
  localparam longint MACRO_BITS_TABLE[NUM_MACROS] = '{64, 64, 46};
  localparam longint MACRO_X_TABLE[NUM_MACROS] = '{8360, 8360, 6080};
  localparam longint MACRO_Y_TABLE[NUM_MACROS] = '{33600, 28000, 16800};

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

    logic    [LOCAL_W-1:0] read_local;
    logic    [LOCAL_W-1:0] write_local;
    logic    [  ROW_W-1:0] read_row;
    logic    [  ROW_W-1:0] write_row;
    logic    [  ROW_W-1:0] read_row_r;
    padded_t               write_padded;
    padded_t               read_rows    [ROW_SLOTS];

    assign read_local   = LOCAL_W'(i_read_address);
    assign write_local  = LOCAL_W'(i_write_address);
    assign write_padded = padded_t'(i_write_data);

    if (ROWS > 1) begin : g_stacked
      assign read_row  = ROW_W'(i_read_address >> LOCAL_W);
      assign write_row = ROW_W'(i_write_address >> LOCAL_W);
    end else begin : g_single
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_read_enable) begin
        read_row_r <= read_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic read_here;
      logic write_here;

      assign read_here  = i_read_enable && read_row == ROW_W'(row);
      assign write_here = i_write_enable && write_row == ROW_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == MACRO_RF_128X64) begin : g_rf_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_here),
              .raddr_in (read_local),
              .rdata_out(read_rows[row][column*MACRO_BITS+:MACRO_BITS]),
              .wclk     (i_clk),
              .wen_in   (write_here),
              .waddr_in (write_local),
              .wdata_in (write_padded[column*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ('1)
          );
        end else if (MACRO == MACRO_RF_64X64) begin : g_rf_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_here),
              .raddr_in (read_local),
              .rdata_out(read_rows[row][column*MACRO_BITS+:MACRO_BITS]),
              .wclk     (i_clk),
              .wen_in   (write_here),
              .waddr_in (write_local),
              .wdata_in (write_padded[column*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ('1)
          );
        end else if (MACRO == MACRO_RF_32X46) begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_here),
              .raddr_in (read_local),
              .rdata_out(read_rows[row][column*MACRO_BITS+:MACRO_BITS]),
              .wclk     (i_clk),
              .wen_in   (write_here),
              .waddr_in (write_local),
              .wdata_in (write_padded[column*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ('1)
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
      if (i_write_enable) begin
        storage_r[i_write_address] <= i_write_data;
      end
      if (i_read_enable) begin
        read_data_r <= storage_r[i_read_address];
      end
    end

    assign o_read_data = read_data_r;
  end

`ifndef SYNTHESIS
  // Checks
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_enable && i_write_enable |-> i_read_address != i_write_address);

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_enable |-> 32'(i_read_address) < WORDS);

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_enable |-> 32'(i_write_address) < WORDS);
`endif

endmodule
