// Held and stalled write lanes of the flow unit. A lane whose head burst has
// waited HOLD_CYCLES in a row stays held until it is empty, so the flag does
// not toggle with each burst that the engine lets out while the context is
// still short of its quota. A lane is stalled while its head burst waits
// because its context is not eligible.
module asw_flow_hold
  import asw_pkg::*;
#(
    parameter  int WRITE_LANES  = 2,
    parameter  int HOLD_CYCLES  = 512,
    localparam int HOLD_COUNT_W = $clog2(HOLD_CYCLES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [WRITE_LANES-1:0] i_lane_busy,
    input logic [WRITE_LANES-1:0] i_lane_empty,
    input ctx_t [WRITE_LANES-1:0] i_lane_ctx,
    input logic [WRITE_LANES-1:0] i_lane_req_valid,
    input logic [WRITE_LANES-1:0] i_lane_req_pop,
    input logic [    NUM_CTX-1:0] i_wr_eligible,

    output logic [NUM_CTX-1:0] o_ctx_held,
    output logic [NUM_CTX-1:0] o_ctx_stalled
);

  logic [WRITE_LANES-1:0][HOLD_COUNT_W-1:0] hold_count_r;
  logic [WRITE_LANES-1:0]                   held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_count_r <= '0;
      held_r <= '0;
    end else begin
      for (int l = 0; l < WRITE_LANES; l++) begin
        if (!i_lane_req_valid[l] || i_lane_req_pop[l]) begin
          hold_count_r[l] <= '0;
        end else if (hold_count_r[l] != HOLD_COUNT_W'(HOLD_CYCLES)) begin
          hold_count_r[l] <= hold_count_r[l] + 1'b1;
        end

        if (i_lane_empty[l]) begin
          held_r[l] <= 1'b0;
        end else if (hold_count_r[l] == HOLD_COUNT_W'(HOLD_CYCLES)) begin
          held_r[l] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_ctx_held = '0;
    o_ctx_stalled = '0;
    for (int l = 0; l < WRITE_LANES; l++) begin
      if (held_r[l] && !i_lane_empty[l]) o_ctx_held[i_lane_ctx[l]] = 1'b1;
      if (i_lane_req_valid[l] && !i_wr_eligible[i_lane_ctx[l]]) o_ctx_stalled[i_lane_ctx[l]] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  for (genvar l = 0; l < WRITE_LANES; l++) begin : g_held_assert
    a_held_after_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        held_r[l]
    ) |-> $past(
        hold_count_r[l]
    ) == HOLD_COUNT_W'(HOLD_CYCLES));

    a_held_lane_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_r[l] && !i_lane_empty[l] |-> i_lane_busy[l]);
  end
`endif

endmodule
