// Round-robin arbiter with a combinational one-hot grant
module asw_rr_arb #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_request,
    input  logic               i_advance,
    output logic [      N-1:0] o_grant,
    output logic [INDEX_W-1:0] o_grant_index
);

  // Requesters at or above priority_r win over those below it
  logic [      N-1:0] priority_mask_r;
  logic [      N-1:0] masked_request;
  logic [      N-1:0] search;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;

  assign masked_request = i_request & priority_mask_r;
  assign search = (masked_request != '0) ? masked_request : i_request;

  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (search[i]) begin
        grant = '0;
        grant[i] = 1'b1;
        grant_index = INDEX_W'(i);
      end
    end
  end

  // The requester after the winner gets the highest priority
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_mask_r <= '1;
    end else if (i_advance && i_request != '0) begin
      priority_mask_r <= ~((grant << 1) - 1'b1);
    end
  end

  assign o_grant       = grant;
  assign o_grant_index = grant_index;

`ifndef SYNTHESIS
  // Checks
  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request != '0 |-> o_grant != '0);

  a_index_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant != '0 |-> o_grant[o_grant_index]);
`endif

endmodule
