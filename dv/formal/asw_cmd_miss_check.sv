// Saturating miss counter of every context, from the controller's ports
module asw_cmd_miss_check
  import asw_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic [NUM_CTX-1:0]       i_ctx_reset,
    input logic                     i_miss_valid,
    input ctx_t                     i_miss_ctx,
    input logic [NUM_CTX-1:0][31:0] i_miss_count
);

  // Inputs and count of the cycle before
  // Set by the initial value, which this checker may use because it runs only in the proof
  logic                     past_valid_r = 1'b0;
  logic                     rst_n_r;
  logic [NUM_CTX-1:0]       ctx_reset_r;
  logic [NUM_CTX-1:0]       hit_r;
  logic [NUM_CTX-1:0][31:0] count_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    rst_n_r <= i_rst_n;
    ctx_reset_r <= i_ctx_reset;
    for (int c = 0; c < NUM_CTX; c++) begin
      hit_r[c] <= i_miss_valid && i_miss_ctx == CTX_W'(c);
    end
    count_r <= i_miss_count;
  end

  // Expected count after the cycle before
  logic [NUM_CTX-1:0] counting;
  logic [NUM_CTX-1:0] step_ok;
  logic [NUM_CTX-1:0] held_ok;
  logic [NUM_CTX-1:0] no_wrap_ok;
  logic [NUM_CTX-1:0] cleared_ok;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      counting[c] = rst_n_r && !ctx_reset_r[c];
      step_ok[c] = !counting[c] || i_miss_count[c] == (!hit_r[c] ? count_r[c] :
          count_r[c] == '1 ? count_r[c] : count_r[c] + 32'd1);
      held_ok[c] = !counting[c] || count_r[c] != '1 || i_miss_count[c] == '1;
      no_wrap_ok[c] = !counting[c] || !hit_r[c] || i_miss_count[c] != '0;
      cleared_ok[c] = counting[c] || i_miss_count[c] == '0;
    end
  end

  always @(posedge i_clk) begin
    if (past_valid_r) begin
      a_miss_step : assert (&step_ok);
      a_miss_held : assert (&held_ok);
      a_miss_no_wrap : assert (&no_wrap_ok);
      a_miss_cleared : assert (&cleared_ok);
    end
  end

endmodule
