// Start bound of a scheduler unit while a deadline candidate waits
module asw_sched_progress_check
  import asw_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_release_valid,
    input logic               i_running,
    input logic               i_offer,
    input logic [NUM_CTX-1:0] i_candidates
);

  // Latest start after a release, in cycles, from the specification
  localparam int START_BOUND = 24;

  // Cycles since the release in which context c was a deadline candidate and no start was
  // offered. The count stops at the first cycle that breaks the wait.
  logic [NUM_CTX-1:0]      armed_r;
  logic [NUM_CTX-1:0][5:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
      wait_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_release_valid) begin
          armed_r[c] <= 1'b1;
          wait_r[c]  <= '0;
        end else if (armed_r[c] && i_candidates[c] && !i_offer && !i_running) begin
          if (wait_r[c] != '1) wait_r[c] <= wait_r[c] + 1'b1;
        end else begin
          armed_r[c] <= 1'b0;
          wait_r[c]  <= '0;
        end
      end
    end
  end

  logic bound_ok;

  always_comb begin
    bound_ok = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      bound_ok = bound_ok && wait_r[c] < 6'(START_BOUND);
    end
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_deadline_start : assert (bound_ok);
    end
  end
`else
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_bound
    a_deadline_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[c] < 6'(START_BOUND));
  end
`endif

endmodule
