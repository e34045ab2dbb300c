// Unit test of asw_rr_arb against a rotating-priority model
module tb_asw_rr_arb;

  // The model and the stimulus are updated in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */

  localparam int N = 5;
  localparam int INDEX_W = $clog2(N);
  localparam int SEED = 14;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam string NAME = "asw_rr_arb";

  logic               clk;
  logic               rst_n;
  logic [      N-1:0] request;
  logic               advance;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;

  always #5 clk = ~clk;

  asw_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_request    (request),
      .i_advance    (advance),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  int errors;
  int cycle;
  int next_index;
  int grants[N];
  int request_percent;
  int advance_percent;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    request = '0;
    advance = 1'b0;
    errors = 0;
    cycle = 0;
    next_index = 0;
    request_percent = 50;
    advance_percent = 70;
    foreach (grants[i]) grants[i] = 0;
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic int expected_winner(logic [N-1:0] requests, int start);
    for (int offset = 0; offset < N; offset++) begin
      if (requests[(start+offset)%N]) return (start + offset) % N;
    end
    return -1;
  endfunction

  // Checks and model at the clock edge
  always @(posedge clk) begin
    int winner;
    cycle++;
    if (!rst_n) begin
      next_index = 0;
    end else begin
      winner = expected_winner(request, next_index);
      if (winner < 0) begin
        if (grant != '0) fail("grant without a request");
      end else begin
        if (grant != N'(1 << winner)) fail($sformatf("grant %b, expected %0d", grant, winner));
        if (32'(grant_index) != winner)
          fail($sformatf("index %0d, expected %0d", grant_index, winner));
        if (advance) begin
          next_index = (winner + 1) % N;
          grants[winner]++;
        end
      end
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
    for (int i = 0; i < N; i++) request[i] = ($urandom_range(99) < request_percent);
    advance = ($urandom_range(99) < advance_percent);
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
    repeat (CYCLES / 2) @(negedge clk);

    // Reset in mid-traffic
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 4) @(negedge clk);

    // Every requester gets an equal share when all request
    request_percent = 100;
    advance_percent = 100;
    @(negedge clk);
    foreach (grants[i]) grants[i] = 0;
    repeat (N * 100) @(negedge clk);
    foreach (grants[i]) begin
      if (grants[i] != 100)
        fail($sformatf("requester %0d got %0d of %0d grants", i, grants[i], N * 100));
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
