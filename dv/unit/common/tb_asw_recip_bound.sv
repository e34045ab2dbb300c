// Error bound of asw_recip at both ends of the mantissa range
module tb_asw_recip_bound;

  import asw_recip_pkg::LATENCY;
  import asw_recip_model_pkg::*;

  localparam int SPAN = 4096;
  localparam int WATCHDOG_CYCLES = 3 * SPAN;
  localparam string NAME = "asw_recip_bound";

  logic        clk;
  logic        rst_n;
  logic        in_valid;
  logic [23:0] mantissa;
  logic        out_valid;
  logic [24:0] out_reciprocal;
  logic [23:0] out_mantissa;

  always #5 clk = ~clk;

  asw_recip #(
      .USER_W(24)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_advance   (1'b1),
      .i_valid     (in_valid),
      .i_mantissa  (mantissa),
      .i_user      (mantissa),
      .o_valid     (out_valid),
      .o_reciprocal(out_reciprocal),
      .o_user      (out_mantissa)
  );

  int errors;
  int bound_misses;
  int checked;
  int cycle;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    mantissa = 24'h80_0000;
    errors = 0;
    bound_misses = 0;
    checked = 0;
    cycle = 0;
  end

  // Every result against the model and the stated bound
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && out_valid) begin
      checked <= checked + 1;
      if (wide_t'(out_reciprocal) != reciprocal(wide_t'(out_mantissa))) begin
        errors <= errors + 1;
        $display("ERROR M %h: R %h differs from the model", out_mantissa, out_reciprocal);
      end
      if (!within_bound(wide_t'(out_mantissa), wide_t'(out_reciprocal))) begin
        bound_misses <= bound_misses + 1;
        $display("ERROR M %h: R %h has a relative error above 1.00001 * 2^-23", out_mantissa,
                 out_reciprocal);
      end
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
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < SPAN / 2; i++) begin
      in_valid = 1'b1;
      mantissa = 24'h80_0000 + 24'(i);
      @(negedge clk);
    end
    for (int i = 0; i < SPAN / 2; i++) begin
      mantissa = 24'hFF_FFFF - 24'(i);
      @(negedge clk);
    end
    in_valid = 1'b0;
    repeat (LATENCY + 2) @(negedge clk);

    if (checked != SPAN) begin
      errors++;
      $display("ERROR %0d of %0d results checked", checked, SPAN);
    end
    if (errors == 0 && bound_misses == 0) begin
      $display("TEST PASSED: %s", NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "%0d model mismatches, %0d bound misses", errors, bound_misses);
    end
  end

endmodule
