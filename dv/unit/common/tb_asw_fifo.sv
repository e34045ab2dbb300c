// Unit test of asw_fifo and asw_fifo_ram against a queue model
module tb_asw_fifo #(
    parameter bit    USE_RAM = 1'b0,
    parameter int    WIDTH   = 16,
    parameter int    DEPTH   = 5,
    parameter int    SEED    = 11,
    parameter string NAME    = "asw_fifo"
);

  // The model and the stimulus are updated in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 40000;

  logic               clk;
  logic               rst_n;
  logic               flush;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  always #5 clk = ~clk;

  if (USE_RAM) begin : g_ram
    asw_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_flush    (flush),
        .i_in_valid (in_valid),
        .o_in_ready (in_ready),
        .i_in_data  (in_data),
        .o_out_valid(out_valid),
        .i_out_ready(out_ready),
        .o_out_data (out_data),
        .o_count    (count)
    );
  end else begin : g_flops
    asw_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_flush    (flush),
        .i_in_valid (in_valid),
        .o_in_ready (in_ready),
        .i_in_data  (in_data),
        .o_out_valid(out_valid),
        .i_out_ready(out_ready),
        .o_out_data (out_data),
        .o_count    (count)
    );
  end

  logic [WIDTH-1:0] model[$];
  int errors;
  int cycle;
  int pushes;
  int pops;
  int valid_percent;
  int ready_percent;
  bit accepted;
  int flush_per_mille;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    errors = 0;
    cycle = 0;
    pushes = 0;
    pops = 0;
    valid_percent = 70;
    ready_percent = 70;
    accepted = 1'b0;
    flush_per_mille = 3;
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Checks and model at the clock edge
  always @(posedge clk) begin
    cycle++;
    accepted = 1'b0;
    if (!rst_n) begin
      if (cycle > 1 && (in_ready || out_valid)) fail("handshake output high in reset");
      model.delete();
    end else begin
      if (32'(count) != model.size()) fail($sformatf("count %0d, model %0d", count, model.size()));
      // The RAM version shows a pushed word one or two cycles late, after its prefetch
      if (USE_RAM ? (out_valid && model.size() == 0) : (out_valid != (model.size() != 0)))
        fail("out_valid does not match the model");
      if (in_ready != (model.size() < DEPTH)) fail("in_ready does not match the model");
      if (out_valid && $isunknown(out_data)) fail("unknown data at a valid output");
      if (out_valid && out_ready) begin
        if (model.size() == 0) fail("pop from an empty model");
        else if (out_data != model[0]) fail($sformatf("data %h, expected %h", out_data, model[0]));
        if (model.size() != 0) void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        accepted = 1'b1;
        pushes++;
      end
      if (flush) model.delete();
    end
  end

  // Random stimulus between edges
  bit stimulus_seeded;

  initial stimulus_seeded = 1'b0;

  always @(negedge clk) begin
    if (!stimulus_seeded) begin
      void'($urandom(SEED + 1));
      stimulus_seeded = 1'b1;
    end
    if (!in_valid || accepted) begin
      in_valid = ($urandom_range(99) < valid_percent);
      in_data  = WIDTH'({$urandom, $urandom, $urandom});
    end
    out_ready = ($urandom_range(99) < ready_percent);
    flush = ($urandom_range(999) < flush_per_mille);
  end

  task automatic check_throughput();
    int start_pops;
    start_pops = pops;
    repeat (200) @(negedge clk);
    if (pops - start_pops < 199) fail($sformatf("%0d pops in 200 cycles", pops - start_pops));
  endtask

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

    // Traffic with changing fill levels
    for (int phase = 0; phase < 8; phase++) begin
      valid_percent = (phase % 2 == 0) ? 90 : 30;
      ready_percent = (phase % 2 == 0) ? 30 : 90;
      repeat (CYCLES / 10) @(negedge clk);
    end

    // Full throughput from empty and from half full
    flush_per_mille = 0;
    valid_percent   = 100;
    ready_percent   = 100;
    repeat (20) @(negedge clk);
    check_throughput();
    valid_percent = 100;
    ready_percent = 0;
    repeat (DEPTH / 2) @(negedge clk);
    valid_percent = 100;
    ready_percent = 100;
    check_throughput();
    flush_per_mille = 3;

    // Reset in mid-traffic, then traffic from the first cycle after it
    valid_percent   = 80;
    ready_percent   = 50;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 10) @(negedge clk);

    // Drain
    valid_percent = 0;
    ready_percent = 100;
    flush = 1'b0;
    repeat (20) @(negedge clk);

    if (pushes < CYCLES / 4 || pops < CYCLES / 4)
      fail($sformatf("too little traffic: %0d pushes", pushes));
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
