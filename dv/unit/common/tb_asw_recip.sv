// Unit test of asw_recip against the reference model, with a stalling pipeline
module tb_asw_recip;

  import asw_recip_pkg::LATENCY;
  import asw_recip_model_pkg::*;

  // The model and the stimulus are updated in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */

  localparam int USER_W = 20;
  localparam int SEED = 17;
  localparam int RANDOM_COUNT = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam string NAME = "asw_recip";

  logic              clk;
  logic              rst_n;
  logic              advance;
  logic              in_valid;
  logic [      23:0] mantissa;
  logic [USER_W-1:0] user;
  logic              out_valid;
  logic [      24:0] out_reciprocal;
  logic [USER_W-1:0] out_user;

  always #5 clk = ~clk;

  asw_recip #(
      .USER_W(USER_W)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_advance   (advance),
      .i_valid     (in_valid),
      .i_mantissa  (mantissa),
      .i_user      (user),
      .o_valid     (out_valid),
      .o_reciprocal(out_reciprocal),
      .o_user      (out_user)
  );

  int errors;
  int cycle;
  int checked;
  int advance_percent;
  logic [23:0] inputs[$];
  bit pipe_valid[LATENCY];
  logic [23:0] pipe_mantissa[LATENCY];
  logic [USER_W-1:0] pipe_user[LATENCY];
  logic [USER_W-1:0] next_user;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    advance = 1'b0;
    in_valid = 1'b0;
    mantissa = 24'h80_0000;
    user = '0;
    errors = 0;
    cycle = 0;
    checked = 0;
    advance_percent = 80;
    next_user = '0;
    foreach (pipe_valid[i]) pipe_valid[i] = 1'b0;
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Compare with the model pipeline, then advance it with the design
  always @(posedge clk) begin
    wide_t expected;
    cycle++;
    if (!rst_n) begin
      if (cycle > 1 && out_valid) fail("o_valid high in reset");
      foreach (pipe_valid[i]) pipe_valid[i] = 1'b0;
    end else begin
      if (out_valid != pipe_valid[LATENCY-1]) fail("o_valid out of step with the latency");
      if (out_valid && pipe_valid[LATENCY-1]) begin
        if (advance) checked++;
        expected = reciprocal(wide_t'(pipe_mantissa[LATENCY-1]));
        if (wide_t'(out_reciprocal) != expected || out_user != pipe_user[LATENCY-1]) begin
          fail($sformatf(
               "M %h: R %h user %h, expected %h user %h",
               pipe_mantissa[LATENCY-1],
               out_reciprocal,
               out_user,
               expected,
               pipe_user[LATENCY-1]
               ));
        end
        if (!within_bound(wide_t'(pipe_mantissa[LATENCY-1]), wide_t'(out_reciprocal))) begin
          fail($sformatf(
               "M %h: R %h outside the error bound", pipe_mantissa[LATENCY-1], out_reciprocal));
        end
      end
      if (advance) begin
        for (int stage = LATENCY - 1; stage > 0; stage--) begin
          pipe_valid[stage] = pipe_valid[stage-1];
          pipe_mantissa[stage] = pipe_mantissa[stage-1];
          pipe_user[stage] = pipe_user[stage-1];
        end
        pipe_valid[0] = in_valid;
        pipe_mantissa[0] = mantissa;
        pipe_user[0] = user;
        if (in_valid) void'(inputs.pop_front());
      end
    end
  end

  // Feed the input list with random gaps and stalls
  bit stimulus_seeded;

  initial stimulus_seeded = 1'b0;

  always @(negedge clk) begin
    if (!stimulus_seeded) begin
      void'($urandom(SEED + 1));
      stimulus_seeded = 1'b1;
    end
    advance = ($urandom_range(99) < advance_percent);
    in_valid = inputs.size() != 0 && ($urandom_range(99) < 90);
    mantissa = in_valid ? inputs[0] : 24'({1'b1, 23'($urandom)});
    user = next_user;
    next_user = next_user + 1'b1;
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
    int expected_count;
    void'($urandom(SEED));

    // Ends of the range and both sides of every seed table boundary
    inputs.push_back(24'h80_0000);
    inputs.push_back(24'hFF_FFFF);
    for (int i = 1; i < 256; i++) begin
      inputs.push_back(24'h80_0000 + 24'(i << 15));
      inputs.push_back(24'h80_0000 + 24'(i << 15) - 24'd1);
    end
    for (int i = 0; i < RANDOM_COUNT; i++) inputs.push_back({1'b1, 23'($urandom)});
    expected_count = inputs.size();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (inputs.size() == 0);
    advance_percent = 100;
    repeat (LATENCY + 2) @(negedge clk);
    if (checked != expected_count)
      fail($sformatf("%0d of %0d results checked", checked, expected_count));

    // Reset in mid-stream, then results from the first cycle after it
    advance_percent = 80;
    for (int i = 0; i < 200; i++) inputs.push_back({1'b1, 23'($urandom)});
    repeat (100) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (inputs.size() == 0);
    advance_percent = 100;
    repeat (LATENCY + 2) @(negedge clk);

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
