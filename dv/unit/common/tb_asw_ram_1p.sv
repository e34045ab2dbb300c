// Unit test of asw_ram_1p in flop and macro-sized configurations
module tb_asw_ram_1p;

  // The model and the stimulus are updated in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */

  localparam int CONFIGS = 3;
  localparam int WORDS_TABLE[CONFIGS] = '{64, 300, 32};
  localparam int WIDTH_TABLE[CONFIGS] = '{32, 100, 1024};
  localparam int MAX_WIDTH = 1024;
  localparam int SEED = 15;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam string NAME = "asw_ram_1p";

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;
  int   checked_reads;

  always #5 clk = ~clk;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    checked_reads = 0;
  end

  always @(posedge clk) cycle++;

  function automatic logic [MAX_WIDTH-1:0] random_word();
    logic [MAX_WIDTH-1:0] word;
    for (int i = 0; i < MAX_WIDTH / 32; i++) word[i*32+:32] = $urandom;
    return word;
  endfunction

  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    localparam int WORDS = WORDS_TABLE[config_index];
    localparam int WIDTH = WIDTH_TABLE[config_index];
    localparam int ADDR_W = $clog2(WORDS);

    logic              enable;
    logic              write;
    logic [ADDR_W-1:0] address;
    logic [ WIDTH-1:0] write_data;
    logic [ WIDTH-1:0] read_data;

    asw_ram_1p #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_enable    (enable),
        .i_write     (write),
        .i_address   (address),
        .i_write_data(write_data),
        .o_read_data (read_data)
    );

    logic [WIDTH-1:0] model[int];
    bit expect_read;
    bit expect_known;
    logic [WIDTH-1:0] expected;
    bit seeded;

    initial begin
      enable = 1'b0;
      write = 1'b0;
      address = '0;
      write_data = '0;
      expect_read = 1'b0;
      expect_known = 1'b0;
      expected = '0;
      seeded = 1'b0;
    end

    // Model and check at the clock edge
    always @(posedge clk) begin
      if (expect_read && expect_known) begin
        checked_reads++;
        if (read_data != expected) begin
          errors++;
          $display("ERROR cycle %0d: config %0d read %h, expected %h", cycle, config_index,
                   read_data, expected);
        end
      end
      expect_read  = enable && !write;
      expect_known = model.exists(int'(address));
      if (expect_read && expect_known) expected = model[int'(address)];
      if (enable && write) model[int'(address)] = write_data;
    end

    // Random accesses, writes first
    always @(negedge clk) begin
      if (!seeded) begin
        void'($urandom(SEED + config_index));
        seeded = 1'b1;
      end
      enable = ($urandom_range(99) < 80);
      write = (cycle < 2 * WORDS) || ($urandom_range(99) < 40);
      address = ADDR_W'($urandom_range(WORDS - 1));
      write_data = WIDTH'(random_word());
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    void'($urandom(SEED));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);

    if (checked_reads < CYCLES) begin
      errors++;
      $display("ERROR only %0d reads checked", checked_reads);
    end
    if (errors == 0) begin
      $display("TEST PASSED: %s", NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
